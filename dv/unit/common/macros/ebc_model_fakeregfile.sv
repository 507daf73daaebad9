// One-read one-write fakeregfile model

// The flow's own Verilog of this macro has one port. This model follows the
// Liberty pins instead: a write on wclk under a per-bit mask (1 writes the bit)
// and a read on rclk. A read of the word written on the same edge returns the
// old word. Read data is unknown after a cycle without a read.
module ebc_model_fakeregfile #(
    parameter string Name = "fakeregfile",
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    Width-1:0] wdata_in,
    input  logic [    Width-1:0] wmask_in,
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [    Width-1:0] rdata_out
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  // Flag an address past the last word
  always @(posedge wclk) begin
    if (wen_in && 32'(waddr_in) >= Depth) begin
      $error("%s %m: write address %0d past %0d words", Name, waddr_in, Depth);
    end
  end

  always @(posedge rclk) begin
    if (ren_in && 32'(raddr_in) >= Depth) begin
      $error("%s %m: read address %0d past %0d words", Name, raddr_in, Depth);
    end
  end

endmodule
