// Receive queue entry store

module ebc_ring_rx_entries #(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned Entries    = ebc_ring_pkg::RxHeaderEntries,
    parameter int unsigned Width      = ebc_ring_pkg::RxPieceBits
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  write_i,
    input  logic                      [Width-1:0] data_i,
    input  ebc_ring_pkg::rx_flow_t                head_flow_i,
    input  ebc_ring_pkg::pick_state_t             pick_state_i,
    input  ebc_ring_pkg::pick_space_t             job_space_i,
    input  logic                                  locked_i,
    input  logic                                  rewind_i,
    input  logic                                  pop_i,
    output logic                                  head_valid_o,
    output logic                      [Width-1:0] head_o,
    output ebc_ring_pkg::entry_t                  head_entry_o,
    output ebc_ring_pkg::entry_t                  oldest_entry_o
);

  `include "ebc_assert.svh"

  import ebc_ring_pkg::*;

  localparam int unsigned EntryBits = $clog2(Entries);

  typedef logic [EntryBits:0] pointer_t;
  typedef logic [Width-1:0] word_t;

  word_t    entries_q[Entries];
  pointer_t wr_q;
  pointer_t rd_q;
  pointer_t peek_q;
  logic     pick;

  // Keep the entries in flops, because the engine reads the entry at the
  // pick pointer in the cycle after it moves the pointer, and a rewind sends
  // it back to the oldest entry, so a RAM read could not be started early
  // enough.
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      entries_q[wr_q[EntryBits-1:0]] <= data_i;
    end
  end

  // Take the engine's pick decision from its flops and the head's flow. The
  // rewind is the engine's squash, which it forms from flops alone.
  assign pick = ring_pick(
      head_valid_o,
      pick_flow(
          8'(head_flow_i.skip), head_flow_i.beam, 8'(head_flow_i.stream), '0, NumStreams
      ),
      pick_state_i,
      job_space_i,
      locked_i,
      rewind_i
  );

  // Pop the oldest, and pick ahead of it until the engine rewinds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q   <= '0;
      rd_q   <= '0;
      peek_q <= '0;
    end else begin
      if (write_i) begin
        wr_q <= wr_q + 1'b1;
      end
      if (pop_i) begin
        rd_q <= rd_q + 1'b1;
      end
      if (rewind_i) begin
        peek_q <= rd_q + pointer_t'(pop_i);
      end else if (pick) begin
        peek_q <= peek_q + 1'b1;
      end
    end
  end

  assign head_valid_o = peek_q != wr_q;
  assign head_o = entries_q[peek_q[EntryBits-1:0]];
  assign head_entry_o = entry_t'(peek_q[EntryBits-1:0]);
  assign oldest_entry_o = entry_t'(rd_q[EntryBits-1:0]);

  `EBC_ASSERT_INIT(sizes_a, Entries == (1 << EntryBits) && Entries <= RxHeaderEntries)
  `EBC_ASSERT_NEVER(pop_empty_a, pop_i && rd_q == wr_q, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(pick_empty_a, pick && !head_valid_o, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(pop_past_pick_a, pop_i && rd_q == peek_q && !rewind_i, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(queue_overflow_a, write_i && (wr_q - rd_q) == pointer_t'(Entries), clk_i,
                    rst_ni)
  `EBC_ASSERT_KNOWN(pop_known_a, pop_i, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(pick_known_a, {pick, rewind_i}, clk_i, rst_ni)

  // Queue order of the formal harness, checked in simulation
`ifndef SYNTHESIS
  word_t written_q[$];
  logic order_match;

  // Mirror every written entry and drop it when it is popped
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q.delete();
    end else begin
      if (pop_i && written_q.size() != 0) begin
        void'(written_q.pop_front());
      end
      if (write_i) begin
        written_q.push_back(data_i);
      end
    end
  end

  always_comb begin
    int unsigned ahead;
    ahead = int'(EntryBits'(peek_q - rd_q));
    order_match = ahead < written_q.size() && head_o == written_q[ahead];
  end
`endif

  `EBC_ASSERT(head_order_a, !head_valid_o || order_match, clk_i, rst_ni)

endmodule
