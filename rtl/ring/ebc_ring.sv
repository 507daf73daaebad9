// Ring transport and beam engines

module ebc_ring #(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned MaxLog2N   = 13,
    parameter int unsigned SkewRows   = 1024
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  ebc_pkg::timebase_t                            time_i,
    input  ebc_pkg::stream_sw_t   [       NumStreams-1:0] stream_sw_i,
    input  ebc_pkg::beam_sw_t     [ebc_pkg::NumBeams-1:0] beam_sw_i,
    input  ebc_pkg::ring_cfg_t                            cfg_i,
    input  logic                                          relock_i,
    input  logic                  [       NumStreams-1:0] chan_valid_i,
    input  ebc_pkg::chan_t        [       NumStreams-1:0] chan_i,
    input  ebc_pkg::ecc_inject_t                          inject_i,
    output logic                                          init_done_o,
    input  logic                                          node_ready_i,
    output ebc_pkg::ecc_event_t                           ecc_skew_o,
    output ebc_pkg::ecc_event_t                           ecc_queue_o,
    input  ebc_pkg::ring_flit_t   [ebc_pkg::NumLinks-1:0] link_i,
    output ebc_pkg::ring_flit_t   [ebc_pkg::NumLinks-1:0] link_o,
    output ebc_pkg::tail_flit_t   [ebc_pkg::NumLinks-1:0] tail_o,
    output ebc_pkg::link_events_t [ebc_pkg::NumLinks-1:0] link_events_o,
    output ebc_pkg::beam_events_t [       NumStreams-1:0] beam_events_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;
  import ebc_ring_pkg::*;


  localparam int unsigned JobDepth = 8;
  localparam int unsigned RxDepth = rx_queue_depth(MaxLog2N, SkewRows);
  localparam int unsigned SpaceWidth = $clog2(JobDepth + 1);
  localparam int unsigned EngineRams = QueueRams * NumLinks;
  localparam int unsigned PendingWidth = 8;
  localparam int unsigned EventKinds = 3;
  localparam int unsigned RxWords = RxDepth * RingPayloadFlits;
  localparam int unsigned SkewWords = NumStreams * SkewRows;

  logic                                                                 skew_ready;
  skew_stat_req_t [  NumLinks-1:0]                                      stat_req;
  logic           [  NumLinks-1:0]                                      stat_valid;
  skew_stat_rsp_t [  NumLinks-1:0]                                      stat_rsp;
  skew_rd_req_t   [  NumLinks-1:0]                                      rd_req;
  skew_rd_rsp_t   [  NumLinks-1:0]                                      rd_rsp;

  logic           [  NumLinks-1:0]                                      rx_ready;
  logic           [  NumLinks-1:0]                                      rows_ready;
  logic           [  NumLinks-1:0]                                      tx_ready;
  logic           [  NumLinks-1:0]                                      tx_flit;
  ecc_event_t     [EngineRams-1:0]                                      queue_err;
  ecc_event_t     [EngineRams-1:0]                                      queue_named;
  logic                                                                 queue_addr_wide;
  ecc_event_t     [  NumLinks-1:0]                                      engine_err;
  logic           [  NumLinks-1:0]                                      rx_drop_crc;
  logic           [  NumLinks-1:0]                                      rx_drop_full;
  logic           [  NumLinks-1:0][NumDropCauses-1:0]                   engine_drop;
  logic           [  NumLinks-1:0]                                      engine_generated;
  logic           [  NumLinks-1:0]                                      engine_skip;
  beam_events_t   [  NumLinks-1:0][   NumStreams-1:0]                   engine_events;
  logic           [  NumLinks-1:0]                                      engine_blank;
  logic           [  NumLinks-1:0]                                      engine_tag_miss;
  logic                                                                 engine_rx_cause;
  logic                                                                 init_done_all;
  logic           [NumStreams-1:0][   EventKinds-1:0][PendingWidth-1:0] pending_q;
  logic           [NumStreams-1:0][   EventKinds-1:0][PendingWidth-1:0] pending_d;
  logic           [NumStreams-1:0][   EventKinds-1:0][PendingWidth-1:0] total;
  logic           [NumStreams-1:0][   EventKinds-1:0][    NumLinks-1:0] hits;
  beam_events_t   [NumStreams-1:0]                                      events_d;
  logic                                                                 backlog_full;

  ebc_skew_buffer #(
      .NumStreams(NumStreams),
      .MaxLog2N  (MaxLog2N),
      .SkewRows  (SkewRows)
  ) u_skew (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .time_i      (time_i),
      .chan_valid_i(chan_valid_i),
      .chan_i      (chan_i),
      .inject_i    (inject_i),
      .init_done_o (skew_ready),
      .stat_req_i  (stat_req),
      .stat_valid_i(stat_valid),
      .stat_rsp_o  (stat_rsp),
      .rd_req_i    (rd_req),
      .rd_rsp_o    (rd_rsp),
      .ecc_o       (ecc_skew_o)
  );

  // Engine 0 runs eastward from the west input, engine 1 westward from the east input
  for (genvar engine = 0; engine < NumLinks; engine++) begin : g_engine
    localparam int unsigned Input = NumLinks - 1 - engine;
    localparam ring_dir_e EngineDir = engine == 0 ? DirEast : DirWest;

    logic                         arrive;
    ring_hdr_t                    arrive_fields;
    logic                         head_valid;
    ring_hdr_t                    head;
    count_t                       head_arrival;
    logic                         head_locked;
    slot_t                        head_slot;
    unit_t                        head_unit_next;
    entry_t                       head_entry;
    entry_t                       oldest_entry;
    pick_state_t                  pick_state;
    logic                         rewind;
    logic                         pop;
    logic                         release_head;
    slot_t                        release_slot;
    logic                         rows_release;
    slot_t                        rows_release_slot;
    logic                         rx_rd_en;
    slot_t                        rx_rd_slot;
    row_t                         rx_rd_row;
    logic                         rx_rd_valid;
    beam_row_t                    rx_rd_data;
    logic                         rx_rd_ded;
    logic        [SpaceWidth-1:0] job_space;
    logic                         job_valid;
    ring_job_t                    job;
    ring_flit_t                   tx_write;
    logic                         tx_ram_error;

    ebc_ring_rx #(
        .NumStreams(NumStreams),
        .Slots     (RxDepth),
        .Entries   (RxDepth)
    ) u_rx (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .inject_i           (inject_i),
        .init_done_o        (rx_ready[engine]),
        .node_ready_i       (node_ready_i),
        .count_i            (time_i.count),
        .locked_i           (time_i.locked),
        .relock_i           (relock_i),
        .link_i             (link_i[Input]),
        .arrive_o           (arrive),
        .arrive_fields_o    (arrive_fields),
        .head_valid_o       (head_valid),
        .head_o             (head),
        .head_arrival_o     (head_arrival),
        .head_locked_o      (head_locked),
        .head_slot_o        (head_slot),
        .head_unit_next_o   (head_unit_next),
        .head_entry_o       (head_entry),
        .oldest_entry_o     (oldest_entry),
        .pick_state_i       (pick_state),
        .job_space_i        (pick_space_t'(job_space)),
        .rewind_i           (rewind),
        .pop_i              (pop),
        .release_i          (release_head),
        .release_slot_i     (release_slot),
        .rows_release_i     (rows_release),
        .rows_release_slot_i(rows_release_slot),
        .rd_en_i            (rx_rd_en),
        .rd_slot_i          (rx_rd_slot),
        .rd_row_i           (rx_rd_row),
        .rd_valid_o         (rx_rd_valid),
        .rd_row_o           (rx_rd_data),
        .rd_ded_o           (rx_rd_ded),
        .drop_crc_o         (rx_drop_crc[Input]),
        .drop_full_o        (rx_drop_full[Input]),
        .ecc_o              (queue_err[QueueRams*engine+QueueReceive])
    );

    ebc_ring_engine #(
        .NumStreams(NumStreams),
        .MaxLog2N  (MaxLog2N),
        .SkewRows  (SkewRows),
        .Dir       (EngineDir),
        .JobDepth  (JobDepth)
    ) u_engine (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .time_i          (time_i),
        .relock_i        (relock_i),
        .stream_sw_i     (stream_sw_i),
        .beam_sw_i       (beam_sw_i),
        .cfg_i           (cfg_i),
        .arrive_i        (arrive),
        .arrive_fields_i (arrive_fields),
        .head_valid_i    (head_valid),
        .head_i          (head),
        .head_arrival_i  (head_arrival),
        .head_locked_i   (head_locked),
        .head_slot_i     (head_slot),
        .head_unit_next_i(head_unit_next),
        .head_entry_i    (head_entry),
        .oldest_entry_i  (oldest_entry),
        .pick_state_o    (pick_state),
        .rewind_o        (rewind),
        .pop_o           (pop),
        .release_o       (release_head),
        .release_slot_o  (release_slot),
        .stat_req_o      (stat_req[engine]),
        .stat_valid_o    (stat_valid[engine]),
        .stat_rsp_i      (stat_rsp[engine]),
        .job_space_i     (job_space),
        .job_valid_o     (job_valid),
        .job_o           (job),
        .drop_o          (engine_drop[Input]),
        .generated_o     (engine_generated[engine]),
        .skip_o          (engine_skip[engine])
    );

    ebc_ring_rows #(
        .NumStreams(NumStreams),
        .JobDepth  (JobDepth)
    ) u_rows (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .inject_i           (inject_i),
        .init_done_o        (rows_ready[engine]),
        .ecc_o              (queue_err[QueueRams*engine+QueueStaging]),
        .job_valid_i        (job_valid),
        .job_i              (job),
        .job_space_o        (job_space),
        .rx_rd_en_o         (rx_rd_en),
        .rx_rd_slot_o       (rx_rd_slot),
        .rx_rd_row_o        (rx_rd_row),
        .rx_rd_valid_i      (rx_rd_valid),
        .rx_rd_row_i        (rx_rd_data),
        .rx_rd_ded_i        (rx_rd_ded),
        .rows_release_o     (rows_release),
        .rows_release_slot_o(rows_release_slot),
        .skew_req_o         (rd_req[engine]),
        .skew_rsp_i         (rd_rsp[engine]),
        .tx_o               (tx_write),
        .tx_ram_error_o     (tx_ram_error),
        .tail_o             (tail_o[engine]),
        .events_o           (engine_events[engine]),
        .link_blank_o       (engine_blank[engine]),
        .link_tag_miss_o    (engine_tag_miss[engine])
    );

    // Check every entry store picks as the engine does
`ifndef SYNTHESIS
    logic [RxEntryPieces:0] rx_pick;

    for (genvar piece = 0; piece < RxEntryPieces; piece++) begin : g_pick
      assign rx_pick[piece] = u_rx.g_piece[piece].u_entries.pick;
    end
    assign rx_pick[RxEntryPieces] = u_rx.u_arrival.u_entries.pick;
`endif

    `EBC_ASSERT(pick_agree_a, rx_pick == {(RxEntryPieces + 1) {u_engine.pick_rx}}, clk_i, rst_ni)

    ebc_ring_tx #(
        .Depth(TxQueueFlits)
    ) u_tx (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .inject_i      (inject_i),
        .init_done_o   (tx_ready[engine]),
        .wr_i          (tx_write),
        .wr_ram_error_i(tx_ram_error),
        .link_o        (link_o[engine]),
        .tx_flit_o     (tx_flit[engine]),
        .ecc_o         (queue_err[QueueRams*engine+QueueTransmit])
    );
  end

  // Take the ready flag of the deepest RAM alone, the receive queue's or the
  // skew buffer's. Every RAM of the ring clears one word a cycle from the same
  // reset, so that flag rises with the last of them, and the port needs no
  // gate. The staging and transmit RAMs are shallower than both.
  assign init_done_all = skew_ready && (&rx_ready) && (&rows_ready) && (&tx_ready);
  assign init_done_o   = SkewWords > RxWords ? skew_ready : rx_ready[0];

  // Name the RAM in the upper address bits
  always_comb begin
    queue_addr_wide = 1'b0;
    for (int ram = 0; ram < EngineRams; ram++) begin
      queue_named[ram] = queue_err[ram];
      queue_named[ram].addr = {
        (20 - QueueWordBits)'(ram % QueueRams), queue_err[ram].addr[QueueWordBits-1:0]
      };
      queue_addr_wide = queue_addr_wide || queue_err[ram].addr[19:QueueWordBits] != '0;
    end
  end

  // Merge the queue RAM errors of each engine, then tag them with the engine's
  // output link
  for (genvar engine = 0; engine < NumLinks; engine++) begin : g_queue_merge
    ebc_ecc_merge #(
        .NumSources(QueueRams)
    ) u_ecc_merge (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .events_i(queue_named[QueueRams*engine+:QueueRams]),
        .event_o (engine_err[engine])
    );
  end

  ebc_ecc_merge #(
      .NumSources(NumLinks)
  ) u_ecc_merge (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(engine_err),
      .event_o (ecc_queue_o)
  );

  // Count drops by input and sent packets by output. The receive queue alone
  // drops for CRC and overflow and the engine alone for the other causes, so
  // each cause is a wire from one of them, with no gate at the port.
  always_comb begin
    engine_rx_cause = 1'b0;
    for (int link = 0; link < NumLinks; link++) begin
      engine_rx_cause = engine_rx_cause || engine_drop[link][DropCrc] ||
          engine_drop[link][DropOverflow];
      link_events_o[link].drop = engine_drop[link];
      link_events_o[link].drop[DropCrc] = rx_drop_crc[link];
      link_events_o[link].drop[DropOverflow] = rx_drop_full[link];
      link_events_o[link].skip_sent = engine_skip[link];
      link_events_o[link].generated = engine_generated[link];
      link_events_o[link].tx_flit = tx_flit[link];
      link_events_o[link].blank = engine_blank[link];
      link_events_o[link].tag_miss = engine_tag_miss[link];
    end
  end

  // Both engines can hit one stream in a cycle, so hold the second pulse back
  always_comb begin
    backlog_full = 1'b0;
    for (int stream = 0; stream < NumStreams; stream++) begin
      for (int kind = 0; kind < EventKinds; kind++) begin
        hits[stream][kind] = '0;
        for (int link = 0; link < NumLinks; link++) begin
          hits[stream][kind][link] = kind == 0 ? engine_events[link][stream].blank :
              kind == 1 ? engine_events[link][stream].tag_miss :
              engine_events[link][stream].beam_sat;
        end
        total[stream][kind] = pending_q[stream][kind] + PendingWidth'(hits[stream][kind][0]) +
            PendingWidth'(hits[stream][kind][1]);
        pending_d[stream][kind] = total[stream][kind] - PendingWidth'(total[stream][kind] != '0);
        backlog_full = backlog_full || pending_q[stream][kind] == '1;
      end
      events_d[stream].blank = total[stream][0] != '0;
      events_d[stream].tag_miss = total[stream][1] != '0;
      events_d[stream].beam_sat = total[stream][2] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      beam_events_o <= '0;
    end else begin
      pending_q <= pending_d;
      beam_events_o <= events_d;
    end
  end

  `EBC_ASSERT_INIT(two_links_a, NumLinks == 2)
  `EBC_ASSERT_NEVER(event_backlog_a, backlog_full, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(queue_addr_wide_a, queue_addr_wide, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(engine_rx_cause_a, engine_rx_cause, clk_i, rst_ni)
  `EBC_ASSERT(init_done_last_a, init_done_o == init_done_all, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(link_valid_known_a, {link_o[0].valid, link_o[1].valid}, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(tail_valid_known_a, {tail_o[0].valid, tail_o[1].valid}, clk_i, rst_ni)

endmodule
