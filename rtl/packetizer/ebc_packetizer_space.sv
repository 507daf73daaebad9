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
  pointer_t room_q;
  pointer_t used;

  // Reservations advance the write pointer, reads and skipped packets the read pointer
  //
  // The free room is kept in its own register, so that the fit test is one compare. Taken
  // from the two pointers, it was the packetizer's slowest path.
  assign used   = alloc_ptr_q - read_ptr_q;
  assign fits_o = !full_i && room_q >= pointer_t'(size_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      read_ptr_q  <= '0;
      room_q      <= pointer_t'(Beats);
    end else begin
      if (alloc_i) begin
        alloc_ptr_q <= alloc_ptr_q + pointer_t'(size_i);
      end
      read_ptr_q <= read_ptr_q + pointer_t'(free_i);
      room_q <= room_q + pointer_t'(free_i) - (alloc_i ? pointer_t'(size_i) : '0);
    end
  end

  assign alloc_addr_o = alloc_ptr_q[SlotWidth-1:0];
  assign read_addr_o  = read_ptr_q[SlotWidth-1:0];
  assign empty_o      = room_q == pointer_t'(Beats);

  `EBC_ASSERT_INIT(size_fits_a, SizeWidth <= PointerWidth && FreeWidth <= PointerWidth)
  `EBC_ASSERT(room_matches_a, room_q == pointer_t'(Beats) - used, clk_i, rst_ni)
  `EBC_ASSERT(occupancy_bound_a, used <= pointer_t'(Beats), clk_i, rst_ni)
  `EBC_ASSERT_NEVER(alloc_unfit_a, alloc_i && !fits_o, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(free_past_alloc_a, pointer_t'(free_i) > used, clk_i, rst_ni)

endmodule
