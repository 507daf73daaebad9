// Abstract one-read one-write RAM

// Keeps the word of one free address and returns zero for every other address,
// with the read timing of the real wrapper. The clear after reset ends in the
// cycle after inject_i.enable is first set, so the harness drives the inject
// port with a free value. A read issued while inject_i.double_bit is set
// reports a double-bit error and returns a free word instead of the stored
// one. No single-bit error is reported. With ReadAhead the read is given one
// cycle early, as in the real wrapper. RegisterWrite changes nothing at the
// ports.
module ebc_ram_1r1w #(
    parameter int unsigned DataWidth = 32,
    parameter int unsigned Depth = 1024,
    parameter ebc_pkg::ram_group_e Group = ebc_pkg::RamWindow,
    parameter bit RegisterWrite = 1'b0,
    parameter bit ReadAhead = 1'b0,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  ebc_pkg::ecc_inject_t                 inject_i,
    output logic                                 init_done_o,
    input  logic                                 wr_en_i,
    input  logic                 [AddrWidth-1:0] wr_addr_i,
    input  logic                 [DataWidth-1:0] wr_data_i,
    input  logic                                 rd_en_i,
    input  logic                 [AddrWidth-1:0] rd_addr_i,
    output logic                                 rd_valid_o,
    output logic                 [DataWidth-1:0] rd_data_o,
    output ebc_pkg::ecc_event_t                  err_o
);

  logic [AddrWidth-1:0] kept_addr;
  logic [DataWidth-1:0] kept_q;
  logic                 init_q;
  logic                 read_q        [2];
  logic                 hit_q         [2];
  logic [DataWidth-1:0] read_data_q   [2];
  logic                 ded_q         [2];
  logic [DataWidth-1:0] bad_word;
  logic                 read_request;
  logic [AddrWidth-1:0] read_addr;
  logic                 unused_option;

  assign unused_option = RegisterWrite;

  // Hold a read given ahead until its cycle
  if (ReadAhead) begin : g_read_ahead
    logic                 rd_en_q;
    logic [AddrWidth-1:0] rd_addr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_en_q   <= 1'b0;
        rd_addr_q <= '0;
      end else begin
        rd_en_q   <= rd_en_i;
        rd_addr_q <= rd_addr_i;
      end
    end

    assign read_request = rd_en_q;
    assign read_addr = rd_addr_q;
  end else begin : g_read_port
    assign read_request = rd_en_i;
    assign read_addr = rd_addr_i;
  end

  // Hold the kept address and the word of a failed read from the free initial state
  always_ff @(posedge clk_i) kept_addr <= kept_addr;
  always_ff @(posedge clk_i) bad_word <= bad_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      read_q[0] <= 1'b0;
      read_q[1] <= 1'b0;
      hit_q[0] <= 1'b0;
      hit_q[1] <= 1'b0;
      ded_q[0] <= 1'b0;
      ded_q[1] <= 1'b0;
    end else begin
      if (inject_i.enable) begin
        init_q <= 1'b0;
      end
      read_q[0] <= read_request && !init_q;
      read_q[1] <= read_q[0];
      hit_q[0]  <= read_addr == kept_addr;
      hit_q[1]  <= hit_q[0];
      ded_q[0]  <= read_request && !init_q && inject_i.double_bit;
      ded_q[1]  <= ded_q[0];
    end
  end

  // Read the old word on a write to the same address
  always_ff @(posedge clk_i) begin
    if (init_q) begin
      kept_q <= '0;
    end else if (wr_en_i && wr_addr_i == kept_addr) begin
      kept_q <= wr_data_i;
    end
    read_data_q[0] <= kept_q;
    read_data_q[1] <= read_data_q[0];
  end

  assign init_done_o = !init_q;
  assign rd_valid_o  = read_q[1];
  assign rd_data_o   = ded_q[1] ? bad_word : hit_q[1] ? read_data_q[1] : '0;

  always_comb begin
    err_o = '0;
    err_o.ded = read_q[1] && ded_q[1];
  end

endmodule
