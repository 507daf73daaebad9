// Shared wrapper testbench

module tb_common;

  import ebc_pkg::*;

  localparam int unsigned DataWidth = 37;
  localparam int unsigned Depth = 64;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned CodeWidth = ebc_secded_pkg::code_width(DataWidth);

  // Name the build that keeps the FIFO words in macro models
`ifdef EBC_MACROS
  localparam string Build = "common_macros";
`else
  localparam string Build = "common";
`endif

  logic clk;
  logic rst_n;
  logic wr_clk;
  logic rd_clk;
  logic wr_rst_n;
  logic rd_rst_n;
  int   failures;

  // RAM under test
  ecc_inject_t          inject;
  logic                 init_done;
  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [DataWidth-1:0] wdata;
  logic                 rvalid;
  logic [DataWidth-1:0] rdata;
  ecc_event_t           err;

  // FIFO under test
  logic        fifo_wr_valid;
  logic        fifo_wr_ready;
  logic [63:0] fifo_wr_data;
  logic [6:0]  fifo_wr_level;
  logic        fifo_rd_valid;
  logic        fifo_rd_ready;
  logic [63:0] fifo_rd_data;
  logic [6:0]  fifo_rd_level;

  initial clk = 1'b0;
  always #8 clk = ~clk;
  initial wr_clk = 1'b0;
  always #14 wr_clk = ~wr_clk;
  assign rd_clk = clk;

  ebc_ram_1p #(
    .DataWidth(DataWidth),
    .Depth    (Depth),
    .Group    (RamGain)
  ) u_ram (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .inject_i   (inject),
    .init_done_o(init_done),
    .req_i      (req),
    .we_i       (we),
    .addr_i     (addr),
    .wdata_i    (wdata),
    .rvalid_o   (rvalid),
    .rdata_o    (rdata),
    .err_o      (err)
  );

  ebc_fifo_async #(
    .Width(64),
    .Depth(64)
  ) u_fifo (
    .wr_clk_i  (wr_clk),
    .wr_rst_ni (wr_rst_n),
    .wr_valid_i(fifo_wr_valid),
    .wr_ready_o(fifo_wr_ready),
    .wr_data_i (fifo_wr_data),
    .wr_level_o(fifo_wr_level),
    .rd_clk_i  (rd_clk),
    .rd_rst_ni (rd_rst_n),
    .rd_valid_o(fifo_rd_valid),
    .rd_ready_i(fifo_rd_ready),
    .rd_data_o (fifo_rd_data),
    .rd_level_o(fifo_rd_level)
  );

  // Read one word and wait for its data
  task automatic ram_read(input int unsigned address, output logic [DataWidth-1:0] data,
                          output logic sec, output logic ded);
    @(negedge clk);
    req = 1'b1;
    we = 1'b0;
    addr = AddrWidth'(address);
    @(negedge clk);
    req = 1'b0;
    @(negedge clk);
    if (!rvalid) begin
      $error("read of %0d returned no valid", address);
      failures++;
    end
    data = rdata;
    sec = err.sec;
    ded = err.ded;
  endtask

  task automatic ram_write(input int unsigned address, input logic [DataWidth-1:0] data);
    @(negedge clk);
    req = 1'b1;
    we = 1'b1;
    addr = AddrWidth'(address);
    wdata = data;
    @(negedge clk);
    req = 1'b0;
    we = 1'b0;
  endtask

  // Check a read against its expectation
  task automatic expect_read(input string name, input int unsigned address,
                             input logic [DataWidth-1:0] expected, input logic expect_sec,
                             input logic expect_ded);
    logic [DataWidth-1:0] data;
    logic                 sec;
    logic                 ded;
    ram_read(address, data, sec, ded);
    if ((!expect_ded && data !== expected) || sec !== expect_sec || ded !== expect_ded) begin
      $error("%s: address %0d data %h sec %b ded %b, expected %h sec %b ded %b", name, address,
             data, sec, ded, expected, expect_sec, expect_ded);
      failures++;
    end
  endtask

  task automatic test_ram();
    logic [DataWidth-1:0] model[Depth];
    int                   start_failures;
    start_failures = failures;
    $display("ram: clear after reset");
    wait (init_done);
    for (int unsigned address = 0; address < Depth; address++) begin
      expect_read("clear", address, '0, 1'b0, 1'b0);
    end

    $display("ram: random writes and reads");
    for (int unsigned address = 0; address < Depth; address++) begin
      model[address] = DataWidth'({$urandom, $urandom});
      ram_write(address, model[address]);
    end
    for (int unsigned round = 0; round < 200; round++) begin
      int unsigned address;
      address = $urandom_range(Depth - 1);
      expect_read("random", address, model[address], 1'b0, 1'b0);
    end

    $display("ram: single-bit errors at every stored bit");
    for (int unsigned position = 0; position < CodeWidth; position++) begin
      int unsigned address;
      address = position % Depth;
      inject = '{enable: 1'b1, group: RamGain, double_bit: 1'b0, bit_a: 10'(position), bit_b: '0};
      ram_write(address, model[address]);
      inject = '0;
      expect_read("single", address, model[address], 1'b1, 1'b0);
    end

    $display("ram: double-bit errors");
    for (int unsigned round = 0; round < 100; round++) begin
      int unsigned address;
      int unsigned bit_a;
      int unsigned bit_b;
      address = $urandom_range(Depth - 1);
      bit_a = $urandom_range(CodeWidth - 1);
      bit_b = (bit_a + 1 + $urandom_range(CodeWidth - 2)) % CodeWidth;
      inject = '{enable: 1'b1, group: RamGain, double_bit: 1'b1, bit_a: 10'(bit_a),
                 bit_b: 10'(bit_b)};
      ram_write(address, model[address]);
      inject = '0;
      expect_read("double", address, model[address], 1'b0, 1'b1);
      ram_write(address, model[address]);
    end

    $display("ram: other group is not injected");
    inject = '{enable: 1'b1, group: RamHistory, double_bit: 1'b1, bit_a: 10'd3, bit_b: 10'd9};
    ram_write(5, model[5]);
    inject = '0;
    expect_read("group", 5, model[5], 1'b0, 1'b0);
    $display("TEST %s_ram %s", Build, failures == start_failures ? "PASS" : "FAIL");
  endtask

  task automatic test_fifo();
    logic [63:0] sent[$];
    int unsigned received;
    int unsigned start_failures;
    int unsigned max_level;
    start_failures = failures;
    max_level = 0;
    $display("fifo: 4,000 words with random stalls on both sides");
    fork
      begin
        for (int unsigned word = 0; word < 4000; word++) begin
          @(negedge wr_clk);
          while ($urandom_range(3) == 0) @(negedge wr_clk);
          fifo_wr_valid = 1'b1;
          fifo_wr_data = {$urandom, $urandom};
          sent.push_back(fifo_wr_data);
          @(posedge wr_clk);
          while (!fifo_wr_ready) @(posedge wr_clk);
          @(negedge wr_clk);
          fifo_wr_valid = 1'b0;
        end
      end
      begin
        received = 0;
        while (received < 4000) begin
          @(negedge rd_clk);
          // Starve the reader now and then so the FIFO fills
          if (received % 1000 < 300) begin
            fifo_rd_ready = ($urandom_range(19) == 0);
          end else begin
            fifo_rd_ready = ($urandom_range(4) != 0);
          end
          if (32'(fifo_rd_level) > max_level) max_level = 32'(fifo_rd_level);
          @(posedge rd_clk);
          if (fifo_rd_valid && fifo_rd_ready) begin
            if (sent.size() == 0 || fifo_rd_data !== sent[0]) begin
              $error("fifo: word %0d is %h", received, fifo_rd_data);
              failures++;
            end
            if (sent.size() != 0) void'(sent.pop_front());
            received++;
          end
        end
        fifo_rd_ready = 1'b0;
      end
    join
    $display("fifo: largest read-side level %0d", max_level);
    if (max_level != 64) begin
      $error("fifo: never filled");
      failures++;
    end
    $display("TEST %s_fifo %s", Build, failures == start_failures ? "PASS" : "FAIL");
  endtask

  initial begin
    failures = 0;
    inject = '0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    fifo_wr_valid = 1'b0;
    fifo_wr_data = '0;
    fifo_rd_ready = 1'b0;
    rst_n = 1'b0;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    repeat (5) @(negedge wr_clk);
    rst_n = 1'b1;
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    test_ram();
    test_fifo();
    if (failures != 0) begin
      $fatal(1, "tb_common: %0d failures", failures);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #50ms;
    $display("TEST %s_watchdog FAIL", Build);
    $fatal(1, "tb_common: watchdog");
  end

endmodule
