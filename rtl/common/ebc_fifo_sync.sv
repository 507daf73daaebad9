// Synchronous FIFO

module ebc_fifo_sync #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 8,
    localparam int unsigned LevelWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  wr_valid_i,
    output logic                  wr_ready_o,
    input  logic [     Width-1:0] wr_data_i,
    output logic                  rd_valid_o,
    input  logic                  rd_ready_i,
    output logic [     Width-1:0] rd_data_o,
    output logic [LevelWidth-1:0] level_o
);

  `include "ebc_assert.svh"

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic [     Width-1:0] mem_q    [Depth];
  logic [  PtrWidth-1:0] wr_ptr_q;
  logic [  PtrWidth-1:0] rd_ptr_q;
  logic [LevelWidth-1:0] level_q;
  logic                  wr_fire;
  logic                  rd_fire;

  assign wr_ready_o = level_q != LevelWidth'(Depth);
  assign rd_valid_o = level_q != '0;
  assign wr_fire = wr_valid_i && wr_ready_o;
  assign rd_fire = rd_valid_o && rd_ready_i;
  assign rd_data_o = mem_q[rd_ptr_q];
  assign level_o = level_q;

  // Advance a pointer around the ring
  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (wr_fire) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (rd_fire) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      level_q <= level_q + LevelWidth'(wr_fire) - LevelWidth'(rd_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_fire) begin
      mem_q[wr_ptr_q] <= wr_data_i;
    end
  end

  `EBC_ASSERT_INIT(storage_is_flops_a, Width * Depth <= 4096)
  `EBC_ASSERT(no_overflow_a, !(wr_valid_i && !wr_ready_o), clk_i, rst_ni)
  `EBC_ASSERT(no_underflow_a, !(rd_ready_i && !rd_valid_o), clk_i, rst_ni)
  `EBC_ASSERT(level_bound_a, level_q <= LevelWidth'(Depth), clk_i, rst_ni)

endmodule
