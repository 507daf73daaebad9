// Resampler window and feed queue

module ebc_resampler_window #(
    parameter  int unsigned FeedDepth  = 8,
    localparam int unsigned PtrWidth   = 16,
    localparam int unsigned LevelWidth = $clog2(FeedDepth + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  ebc_pkg::ecc_inject_t                  inject_i,
    output logic                                  init_done_o,
    input  logic                                  wr_valid_i,
    input  logic                                  wr_locked_i,
    input  logic                 [  PtrWidth-1:0] wr_index_i,
    input  ebc_pkg::cplx8_t                       wr_sample_i,
    input  logic                                  wr_fill_i,
    input  logic                                  flush_i,
    input  logic                 [  PtrWidth-1:0] flush_next_i,
    input  logic                 [           1:0] want_i,
    output logic                 [LevelWidth-1:0] level_o,
    output ebc_pkg::cplx8_t      [           1:0] head_sample_o,
    output logic                 [           1:0] head_fill_o,
    output ebc_pkg::ecc_event_t                   ecc_o
);

  `include "ebc_assert.svh"

  localparam int unsigned WordCount = ebc_pkg::WindowSamples / 2;
  localparam int unsigned AddrWidth = $clog2(WordCount);
  localparam int unsigned HalfWidth = $bits(ebc_pkg::cplx8_t) + 1;
  localparam int unsigned WordWidth = 2 * HalfWidth;
  localparam int unsigned SlotWidth = $clog2(FeedDepth);

  typedef struct packed {
    logic                    fill;
    ebc_pkg::cplx8_t sample;
  } half_t;

  typedef struct packed {
    half_t odd;
    half_t even;
  } word_t;

  // Pair buffer and write request
  half_t                                even_q;
  logic                [  PtrWidth-1:0] even_index_q;
  logic                                 wr_req_q;
  logic                [ AddrWidth-1:0] wr_addr_q;
  word_t                                wr_word_q;
  logic                [  PtrWidth-1:0] wr_end_q;
  logic                [  PtrWidth-1:0] written_end_q;

  // Reader
  logic                [  PtrWidth-1:0] read_next_q;
  logic                                 fetch1_q;
  logic                                 fetch1_odd_q;
  logic                                 fetch2_q;
  logic                                 fetch2_odd_q;
  logic                [  PtrWidth-1:0] read_gap;
  logic                                 readable;
  logic                [  LevelWidth:0] committed;
  logic                                 issue;

  // Feed queue
  half_t                                queue_q       [FeedDepth];
  logic                [ SlotWidth-1:0] queue_rd_q;
  logic                [ SlotWidth-1:0] queue_wr_q;
  logic                [LevelWidth-1:0] level_q;
  logic                                 write;
  logic                [           1:0] pop;
  logic                [           1:0] push_count;

  // RAM port
  logic                                 ram_init_done;
  logic                                 ram_req;
  logic                                 ram_we;
  logic                [ AddrWidth-1:0] ram_addr;
  logic                                 ram_rvalid;
  word_t                                ram_rdata;
  word_t                                read_word;
  ebc_pkg::ecc_event_t                  ram_err;

  // Write in the slots of a locked time base
  assign write = wr_valid_i && wr_locked_i;

  // Collect a pair and queue its write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_q <= '0;
      even_index_q <= '0;
      wr_req_q <= 1'b0;
      wr_addr_q <= '0;
      wr_word_q <= '0;
      wr_end_q <= '0;
    end else begin
      wr_req_q <= 1'b0;
      if (write && !wr_index_i[0]) begin
        even_q <= '{fill: wr_fill_i, sample : wr_sample_i};
        even_index_q <= wr_index_i;
      end
      if (write && wr_index_i[0]) begin
        wr_req_q <= 1'b1;
        wr_addr_q <= wr_index_i[AddrWidth:1];
        wr_word_q.odd <= '{fill: wr_fill_i, sample : wr_sample_i};
        wr_end_q <= wr_index_i + 1'b1;

        // Store a missing even half as a filled zero, as after a lock on an odd count
        if (even_index_q == wr_index_i - 1'b1) begin
          wr_word_q.even <= even_q;
        end else begin
          wr_word_q.even <= '{fill: 1'b1, sample : '0};
        end
      end
    end
  end

  // Track the end of the written samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_end_q <= '0;
    end else if (wr_req_q) begin
      written_end_q <= wr_end_q;
    end
  end

  // Read a word once both its samples are written and the queue has room
  assign read_gap = written_end_q - {read_next_q[PtrWidth-1:1], 1'b0};
  assign readable = !read_gap[PtrWidth-1] && (read_gap != '0);
  assign committed = (LevelWidth + 1)'(level_q) + (LevelWidth + 1)'(fetch1_q) +
      (LevelWidth + 1)'(fetch1_q && !fetch1_odd_q) + (LevelWidth + 1)'(fetch2_q) +
      (LevelWidth + 1)'(fetch2_q && !fetch2_odd_q);

  // Let a read go out in a flush cycle and drop it on return, to keep the flush
  // off the RAM request path
  assign issue = ram_init_done && !wr_req_q && readable && (32'(committed) + 2 <= FeedDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_next_q <= '0;
      fetch1_q <= 1'b0;
      fetch1_odd_q <= 1'b0;
      fetch2_q <= 1'b0;
      fetch2_odd_q <= 1'b0;
    end else if (flush_i) begin
      read_next_q <= flush_next_i;
      fetch1_q <= 1'b0;
      fetch2_q <= 1'b0;
    end else begin
      fetch1_q <= issue;
      fetch1_odd_q <= read_next_q[0];
      fetch2_q <= fetch1_q;
      fetch2_odd_q <= fetch1_odd_q;
      if (issue) begin
        read_next_q <= {read_next_q[PtrWidth-1:1] + 1'b1, 1'b0};
      end
    end
  end

  // Share the one port, writes first
  assign ram_req  = wr_req_q || issue;
  assign ram_we   = wr_req_q;
  assign ram_addr = wr_req_q ? wr_addr_q : read_next_q[AddrWidth:1];

  ebc_ram_1p #(
      .DataWidth(WordWidth),
      .Depth    (WordCount),
      .Group    (ebc_pkg::RamWindow)
  ) u_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inject_i   (inject_i),
      .init_done_o(ram_init_done),
      .req_i      (ram_req),
      .we_i       (ram_we),
      .addr_i     (ram_addr),
      .wdata_i    (wr_word_q),
      .rvalid_o   (ram_rvalid),
      .rdata_o    (ram_rdata),
      .err_o      (ram_err)
  );

  assign init_done_o = ram_init_done;
  assign ecc_o = ram_err;

  // Turn a double-bit error into two filled zeros
  always_comb begin
    read_word = ram_rdata;
    if (ram_err.ded) begin
      read_word.odd  = '{fill: 1'b1, sample : '0};
      read_word.even = '{fill: 1'b1, sample : '0};
    end
  end

  assign push_count = fetch2_q ? (fetch2_odd_q ? 2'd1 : 2'd2) : 2'd0;

  // Pop what the tap line wants and the queue holds. The resampler takes the
  // same decision from level_o, so that no path runs from want_i to an output.
  assign pop = ebc_pkg::feed_pop(want_i, 32'(level_q));

  // Queue the returned samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < FeedDepth; slot++) begin
        queue_q[slot] <= '0;
      end
      queue_rd_q <= '0;
      queue_wr_q <= '0;
      level_q <= '0;
    end else if (flush_i) begin
      queue_rd_q <= '0;
      queue_wr_q <= '0;
      level_q <= '0;
    end else begin
      if (fetch2_q && fetch2_odd_q) begin
        queue_q[queue_wr_q] <= read_word.odd;
      end else if (fetch2_q) begin
        queue_q[queue_wr_q] <= read_word.even;
        queue_q[queue_wr_q+1'b1] <= read_word.odd;
      end
      queue_wr_q <= queue_wr_q + SlotWidth'(push_count);
      queue_rd_q <= queue_rd_q + SlotWidth'(pop);
      level_q <= level_q + LevelWidth'(push_count) - LevelWidth'(pop);
    end
  end

  assign level_o = level_q;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      head_sample_o[lane] = queue_q[queue_rd_q+SlotWidth'(lane)].sample;
      head_fill_o[lane]   = queue_q[queue_rd_q+SlotWidth'(lane)].fill;
    end
  end

  `EBC_ASSERT_INIT(feed_depth_pow2_a, (FeedDepth & (FeedDepth - 1)) == 0 && FeedDepth >= 4)
  `EBC_ASSERT_NEVER(write_before_init_a, write && !ram_init_done, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(pop_underflow_a, 32'(pop) > 32'(level_q), clk_i, rst_ni)
  `EBC_ASSERT_NEVER(pop_during_flush_a, flush_i && want_i != '0, clk_i, rst_ni)
  `EBC_ASSERT(queue_bound_a, 32'(level_q) <= FeedDepth, clk_i, rst_ni)
  `EBC_ASSERT(read_returns_a, fetch2_q |-> ram_rvalid, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(want_known_a, want_i, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(flush_known_a, flush_i, clk_i, rst_ni)

endmodule
