// One-port fakeram model

// The PDK gives this macro only as LEF and Liberty. The model reads on every
// enabled cycle without a write and returns unknown data after a write or an
// idle cycle, so that a design relying on held read data fails in simulation.
module ebc_model_fakeram #(
    parameter string Name = "fakeram",
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  // Flag an address past the last word
  always @(posedge clk) begin
    if (ce_in && 32'(addr_in) >= Depth) begin
      $error("%s %m: address %0d past %0d words", Name, addr_in, Depth);
    end
  end

endmodule
