// Receive queue arrival counts and data slots

module ebc_ring_rx_arrival #(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned Slots      = ebc_ring_pkg::RxDataSlots,
    parameter int unsigned Entries    = ebc_ring_pkg::RxHeaderEntries
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  ebc_pkg::count_t                               count_i,
    input  logic                                          locked_i,
    input  logic                                          relock_i,
    input  logic                                          write_i,
    input  logic                      [$clog2(Slots)-1:0] slot_i,
    input  ebc_ring_pkg::rx_flow_t                        head_flow_i,
    input  ebc_ring_pkg::pick_state_t                     pick_state_i,
    input  ebc_ring_pkg::pick_space_t                     job_space_i,
    input  logic                                          rewind_i,
    input  logic                                          pop_i,
    output logic                                          head_valid_o,
    output ebc_pkg::count_t                               head_arrival_o,
    output logic                                          head_locked_o,
    output ebc_ring_pkg::slot_t                           head_slot_o,
    output ebc_ring_pkg::entry_t                          head_entry_o,
    output ebc_ring_pkg::entry_t                          oldest_entry_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;
  import ebc_ring_pkg::*;

  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned HighCountBits = CountWidth - ArrivalBits;

  typedef struct packed {
    logic                locked;
    arrival_t            arrival;
    logic [SlotBits-1:0] slot;
  } arrival_entry_t;

  arrival_entry_t                     written;
  arrival_entry_t                     head;
  count_t                             count_q;
  logic           [HighCountBits-1:0] count_high_less_q;

  // Keep the low bits of T and the lock state at each accepted packet
  assign written = '{
          locked: locked_i && !relock_i,
          arrival: count_i[ArrivalBits-1:0],
          slot: slot_i
      };

  ebc_ring_rx_entries #(
      .NumStreams(NumStreams),
      .Entries   (Entries),
      .Width     ($bits(arrival_entry_t))
  ) u_entries (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (write_i),
      .data_i        (written),
      .head_flow_i   (head_flow_i),
      .pick_state_i  (pick_state_i),
      .job_space_i   (job_space_i),
      .locked_i      (locked_i),
      .rewind_i      (rewind_i),
      .pop_i         (pop_i),
      .head_valid_o  (head_valid_o),
      .head_o        (head),
      .head_entry_o  (head_entry_o),
      .oldest_entry_o(oldest_entry_o)
  );

  // Keep T and its upper bits less one, to restore an arrival count from its
  // low bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      count_high_less_q <= '0;
    end else begin
      count_q <= count_i;
      count_high_less_q <= count_i[CountWidth-1:ArrivalBits] - 1'b1;
    end
  end

  assign head_arrival_o = {
    head.arrival > count_q[ArrivalBits-1:0] ? count_high_less_q : count_q[CountWidth-1:ArrivalBits],
    head.arrival
  };
  assign head_locked_o = head.locked;
  assign head_slot_o = slot_t'(head.slot);

  `EBC_ASSERT_INIT(sizes_a, Slots == (1 << SlotBits) && Slots <= RxDataSlots)

  // Note a jump of T while packets wait, which voids the age check until the
  // queue has emptied
`ifndef SYNTHESIS
  logic     jumped_q;
  arrival_t oldest_arrival;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jumped_q <= 1'b0;
    end else if (!locked_i || relock_i) begin
      jumped_q <= 1'b1;
    end else if (u_entries.rd_q == u_entries.wr_q) begin
      jumped_q <= 1'b0;
    end
  end

  assign oldest_arrival = u_entries.entries_q[oldest_entry_o[$clog2(
      Entries
  )-1:0]][SlotBits+:ArrivalBits];
`endif

  `EBC_ASSERT_NEVER(
      arrival_age_a,
      u_entries.rd_q != u_entries.wr_q && !jumped_q && count_i[ArrivalBits-1:0] - oldest_arrival >= arrival_t'(1 << (ArrivalBits - 1)),
      clk_i, rst_ni)

endmodule
