// Space of one output FIFO region

module ebc_packetizer_space #(
    parameter int unsigned SlotWidth = 8,
    parameter int unsigned SizeWidth = 4,
    parameter int unsigned FreeWidth = SizeWidth + 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [SizeWidth-1:0] size_i,
    input  logic                 full_i,
    input  logic                 alloc_i,
    input  logic [FreeWidth-1:0] free_i,
    output logic                 fits_o,
    output logic [SlotWidth-1:0] alloc_addr_o,
    output logic [SlotWidth-1:0] read_addr_o,
    output logic                 empty_o
);

  `include "ebc_assert.svh"

  localparam int unsigned Beats = 1 << SlotWidth;
  localparam int unsigned PointerWidth = SlotWidth + 1;

  typedef logic [PointerWidth-1:0] pointer_t;

  pointer_t alloc_ptr_q;
  pointer_t read_ptr_q;
  pointer_t used;

  // Reservations advance the write pointer, reads and skipped packets the read pointer
  assign used   = alloc_ptr_q - read_ptr_q;
  assign fits_o = !full_i && (pointer_t'(Beats) - used) >= pointer_t'(size_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (alloc_i) begin
        alloc_ptr_q <= alloc_ptr_q + pointer_t'(size_i);
      end
      read_ptr_q <= read_ptr_q + pointer_t'(free_i);
    end
  end

  assign alloc_addr_o = alloc_ptr_q[SlotWidth-1:0];
  assign read_addr_o  = read_ptr_q[SlotWidth-1:0];
  assign empty_o      = used == '0;

  `EBC_ASSERT_INIT(size_fits_a, SizeWidth <= PointerWidth && FreeWidth <= PointerWidth)
  `EBC_ASSERT(occupancy_bound_a, used <= pointer_t'(Beats), clk_i, rst_ni)
  `EBC_ASSERT_NEVER(alloc_unfit_a, alloc_i && !fits_o, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(free_past_alloc_a, pointer_t'(free_i) > used, clk_i, rst_ni)

endmodule
