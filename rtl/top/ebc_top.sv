// Eburonia-BC node top level

module ebc_top #(
    parameter int unsigned NumStreams         = 4,
    parameter int unsigned MaxLog2N           = 13,
    parameter int unsigned SkewRows           = 1024,
    parameter bit          BeamEnable         = 1'b1,
    parameter bit          SpectrometerEnable = 1'b1
) (
    input logic clk_core_i,
    input logic rst_core_ni,
    input logic clk_ingest_i,
    input logic rst_ingest_ni,

    input  logic        s_axis_tvalid_i,
    output logic        s_axis_tready_o,
    input  logic [63:0] s_axis_tdata_i,
    input  logic [63:0] s_axis_tuser_i,
    input  logic        s_axis_tlast_i,

    output logic         m_axis_tvalid_o,
    input  logic         m_axis_tready_i,
    output logic [511:0] m_axis_tdata_o,
    output logic         m_axis_tlast_o,

    input  logic         ring_east_valid_i,
    input  logic         ring_east_sop_i,
    input  logic [511:0] ring_east_data_i,
    input  logic         ring_west_valid_i,
    input  logic         ring_west_sop_i,
    input  logic [511:0] ring_west_data_i,
    output logic         ring_east_valid_o,
    output logic         ring_east_sop_o,
    output logic [511:0] ring_east_data_o,
    output logic         ring_west_valid_o,
    output logic         ring_west_sop_o,
    output logic [511:0] ring_west_data_o,

    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [15:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,
    output logic        irq_o
);

  import ebc_pkg::*;

  // RAM groups 0 to 6 have one RAM set per stream
  localparam int unsigned StreamRamGroups = 7;

  `include "ebc_assert.svh"

  logic                                 rst_core_n;
  logic                                 rst_ingest_n;
  timebase_t                            time_base;
  ingest_slot_t                         slot;
  ingest_cfg_t                          ingest_cfg;
  ingest_status_t                       ingest_status;
  stream_sw_t     [     NumStreams-1:0] stream_sw;
  beam_sw_t       [       NumBeams-1:0] beam_sw;
  model_step_t    [     NumStreams-1:0] model_step;
  logic           [               15:0] node_id;
  tbl_req_t                             tbl_req;
  tbl_rsp_t       [     NumStreams-1:0] stream_tbl_rsp;
  tbl_rsp_t                             tbl_rsp;
  ecc_inject_t                          inject;
  logic           [                3:0] scrub_rate;
  logic           [     NumStreams-1:0] scrub_step;
  logic           [     NumStreams-1:0] stream_init_done;
  logic                                 packetizer_init_done;
  logic                                 ram_ready;
  logic           [     NumStreams-1:0] chan_valid;
  chan_t          [     NumStreams-1:0] chan;
  logic           [     NumStreams-1:0] clamp;
  logic           [     NumStreams-1:0] jump;
  logic           [     NumStreams-1:0] overflow;
  logic           [     NumStreams-1:0] requant_sat;
  logic           [     NumStreams-1:0] out_drop;
  stream_events_t [     NumStreams-1:0] stream_events;
  ecc_event_t     [     NumStreams-1:0] ecc_window;
  ecc_event_t     [     NumStreams-1:0] ecc_res_coef;
  ecc_event_t     [     NumStreams-1:0] ecc_history;
  ecc_event_t     [     NumStreams-1:0] ecc_prototype;
  ecc_event_t     [     NumStreams-1:0] ecc_fft_delay;
  ecc_event_t     [     NumStreams-1:0] ecc_reorder;
  ecc_event_t     [     NumStreams-1:0] ecc_gain;
  ecc_event_t                           ecc_out_fifo;
  ecc_event_t     [   NumRamGroups-1:0] ecc_group;
  ecc_event_t     [     NumStreams-1:0] ecc_stream_groups    [StreamRamGroups];
  ecc_event_t     [StreamRamGroups-1:0] ecc_merged;
  ring_cfg_t                            ring_cfg;
  link_events_t   [       NumLinks-1:0] link_events;
  beam_events_t   [     NumStreams-1:0] beam_events;
  logic           [       NumLinks-1:0] beam_drop;
  tail_flit_t     [       NumLinks-1:0] tail_flits;
  logic                                 ring_init_done;
  ecc_event_t                           ecc_skew;
  ecc_event_t                           ecc_queue;
  logic           [     NumStreams-1:0] spec_valid;
  spec_out_t      [     NumStreams-1:0] spec_out;
  logic           [     NumStreams-1:0] spec_dump;
  logic           [     NumStreams-1:0] spec_drop;
  logic                                 spec_init_done;
  ecc_event_t                           ecc_spectrum;

  // Synchronize reset release
  ebc_sync_reset u_sync_core_reset (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .rst_no(rst_core_n)
  );

  ebc_sync_reset u_sync_ingest_reset (
      .clk_i (clk_ingest_i),
      .rst_ni(rst_ingest_ni),
      .rst_no(rst_ingest_n)
  );

  ebc_ingest #(
      .NumStreams(NumStreams)
  ) u_ingest (
      .clk_ingest_i   (clk_ingest_i),
      .rst_ingest_ni  (rst_ingest_n),
      .clk_core_i     (clk_core_i),
      .rst_core_ni    (rst_core_n),
      .ram_ready_i    (ram_ready),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .cfg_i          (ingest_cfg),
      .time_o         (time_base),
      .slot_o         (slot),
      .status_o       (ingest_status)
  );

  ebc_control #(
      .NumStreams        (NumStreams),
      .MaxLog2N          (MaxLog2N),
      .SkewRows          (SkewRows),
      .BeamEnable        (BeamEnable),
      .SpectrometerEnable(SpectrometerEnable)
  ) u_control (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o),
      .time_i         (time_base),
      .ram_ready_i    (ram_ready),
      .ingest_cfg_o   (ingest_cfg),
      .ingest_status_i(ingest_status),
      .stream_sw_o    (stream_sw),
      .beam_sw_o      (beam_sw),
      .node_id_o      (node_id),
      .tbl_req_o      (tbl_req),
      .tbl_rsp_i      (tbl_rsp),
      .stream_events_i(stream_events),
      .ecc_i          (ecc_group),
      .inject_o       (inject),
      .scrub_rate_o   (scrub_rate),
      .ring_cfg_o     (ring_cfg),
      .link_events_i  (link_events),
      .beam_events_i  (beam_events),
      .beam_drop_i    (beam_drop)
  );

  ebc_model_eval #(
      .NumStreams(NumStreams)
  ) u_model_eval (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_n),
      .time_i(time_base),
      .sw_i  (stream_sw),
      .step_o(model_step)
  );

  ebc_scrub #(
      .NumStreams(NumStreams)
  ) u_scrub (
      .clk_i  (clk_core_i),
      .rst_ni (rst_core_n),
      .rate_i (scrub_rate),
      .ready_i(ram_ready),
      .step_o (scrub_step)
  );

  // Build one datapath per stream
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream
    ebc_stream #(
        .Stream  (stream),
        .MaxLog2N(MaxLog2N)
    ) u_stream (
        .clk_i          (clk_core_i),
        .rst_ni         (rst_core_n),
        .time_i         (time_base),
        .sample_i       (slot.samples[stream]),
        .fill_i         (slot.fill),
        .sw_i           (stream_sw[stream]),
        .step_i         (model_step[stream]),
        .tbl_req_i      (tbl_req),
        .tbl_rsp_o      (stream_tbl_rsp[stream]),
        .inject_i       (inject),
        .scrub_step_i   (scrub_step[stream]),
        .init_done_o    (stream_init_done[stream]),
        .ecc_window_o   (ecc_window[stream]),
        .ecc_res_coef_o (ecc_res_coef[stream]),
        .ecc_history_o  (ecc_history[stream]),
        .ecc_prototype_o(ecc_prototype[stream]),
        .ecc_fft_delay_o(ecc_fft_delay[stream]),
        .ecc_reorder_o  (ecc_reorder[stream]),
        .ecc_gain_o     (ecc_gain[stream]),
        .chan_valid_o   (chan_valid[stream]),
        .chan_o         (chan[stream]),
        .clamp_o        (clamp[stream]),
        .jump_o         (jump[stream]),
        .overflow_o     (overflow[stream]),
        .requant_sat_o  (requant_sat[stream])
    );
  end

  ebc_packetizer #(
      .NumStreams        (NumStreams),
      .MaxLog2N          (MaxLog2N),
      .SkewRows          (SkewRows),
      .SpectrometerEnable(SpectrometerEnable)
  ) u_packetizer (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .time_i         (time_base),
      .node_id_i      (node_id),
      .chan_valid_i   (chan_valid),
      .chan_i         (chan),
      .tail_i         (tail_flits),
      .spec_valid_i   (spec_valid),
      .spec_i         (spec_out),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .inject_i       (inject),
      .init_done_o    (packetizer_init_done),
      .ecc_o          (ecc_out_fifo),
      .drop_o         (out_drop),
      .beam_drop_o    (beam_drop),
      .spec_drop_o    (spec_drop)
  );

  // Spectrometer, left out of the correlator build
  if (SpectrometerEnable) begin : g_spectrometer
    ebc_spectrometer #(
        .NumStreams(NumStreams),
        .MaxLog2N  (MaxLog2N)
    ) u_spectrometer (
        .clk_i       (clk_core_i),
        .rst_ni      (rst_core_n),
        .time_i      (time_base),
        .sw_i        (stream_sw),
        .chan_valid_i(chan_valid),
        .chan_i      (chan),
        .inject_i    (inject),
        .init_done_o (spec_init_done),
        .ecc_o       (ecc_spectrum),
        .out_valid_o (spec_valid),
        .out_o       (spec_out),
        .dump_o      (spec_dump)
    );
  end else begin : g_no_spectrometer
    assign spec_init_done = 1'b1;
    assign ecc_spectrum = '0;
    assign spec_valid = '0;
    assign spec_out = '0;
    assign spec_dump = '0;
  end

  assign ram_ready = (&stream_init_done) && packetizer_init_done && ring_init_done &&
      spec_init_done;

  // Merge table responses of the streams
  always_comb begin
    tbl_rsp = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      tbl_rsp = tbl_rsp | stream_tbl_rsp[stream];
    end
  end

  // Collect per-stream events
  always_comb begin
    stream_events = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      stream_events[stream].clamp = clamp[stream];
      stream_events[stream].jump = jump[stream];
      stream_events[stream].fft_overflow = overflow[stream];
      stream_events[stream].requant_sat = requant_sat[stream];
      stream_events[stream].out_drop = out_drop[stream];
      stream_events[stream].spec_dump = spec_dump[stream];
      stream_events[stream].spec_drop = spec_drop[stream];
    end
  end

  // Merge RAM errors of the streams by group, keeping events that meet in one cycle
  assign ecc_stream_groups[int'(RamWindow)] = ecc_window;
  assign ecc_stream_groups[int'(RamResCoef)] = ecc_res_coef;
  assign ecc_stream_groups[int'(RamHistory)] = ecc_history;
  assign ecc_stream_groups[int'(RamPrototype)] = ecc_prototype;
  assign ecc_stream_groups[int'(RamFftDelay)] = ecc_fft_delay;
  assign ecc_stream_groups[int'(RamReorder)] = ecc_reorder;
  assign ecc_stream_groups[int'(RamGain)] = ecc_gain;

  for (genvar group = 0; group < StreamRamGroups; group++) begin : g_ecc_merge
    ebc_ecc_merge #(
        .NumSources(NumStreams)
    ) u_merge (
        .clk_i   (clk_core_i),
        .rst_ni  (rst_core_n),
        .events_i(ecc_stream_groups[group]),
        .event_o (ecc_merged[group])
    );
  end

  always_comb begin
    ecc_group = '0;
    for (int unsigned group = 0; group < StreamRamGroups; group++) begin
      ecc_group[group] = ecc_merged[group];
    end
    ecc_group[RamOutFifo] = ecc_out_fifo;
    ecc_group[RamSkew] = ecc_skew;
    ecc_group[RamTxQueue] = ecc_queue;
    ecc_group[RamSpectrum] = ecc_spectrum;
  end

  // Ring transport and beams, left out of the correlator build
  if (BeamEnable) begin : g_ring
    ring_flit_t [NumLinks-1:0] link_in;
    ring_flit_t [NumLinks-1:0] link_out;

    assign link_in[0] = '{valid: ring_east_valid_i, sop: ring_east_sop_i, data: ring_east_data_i};
    assign link_in[1] = '{valid: ring_west_valid_i, sop: ring_west_sop_i, data: ring_west_data_i};

    ebc_ring #(
        .NumStreams(NumStreams),
        .MaxLog2N  (MaxLog2N),
        .SkewRows  (SkewRows)
    ) u_ring (
        .clk_i        (clk_core_i),
        .rst_ni       (rst_core_n),
        .time_i       (time_base),
        .stream_sw_i  (stream_sw),
        .beam_sw_i    (beam_sw),
        .cfg_i        (ring_cfg),
        .relock_i     (ingest_cfg.relock),
        .chan_valid_i (chan_valid),
        .chan_i       (chan),
        .inject_i     (inject),
        .init_done_o  (ring_init_done),
        .node_ready_i (ram_ready),
        .ecc_skew_o   (ecc_skew),
        .ecc_queue_o  (ecc_queue),
        .link_i       (link_in),
        .link_o       (link_out),
        .tail_o       (tail_flits),
        .link_events_o(link_events),
        .beam_events_o(beam_events)
    );

    assign ring_east_valid_o = link_out[0].valid;
    assign ring_east_sop_o   = link_out[0].sop;
    assign ring_east_data_o  = link_out[0].data;
    assign ring_west_valid_o = link_out[1].valid;
    assign ring_west_sop_o   = link_out[1].sop;
    assign ring_west_data_o  = link_out[1].data;
  end else begin : g_no_ring
    assign ring_init_done = 1'b1;
    assign ecc_skew = '0;
    assign ecc_queue = '0;
    assign link_events = '0;
    assign beam_events = '0;
    assign tail_flits = '0;
    assign ring_east_valid_o = 1'b0;
    assign ring_east_sop_o = 1'b0;
    assign ring_east_data_o = '0;
    assign ring_west_valid_o = 1'b0;
    assign ring_west_sop_o = 1'b0;
    assign ring_west_data_o = '0;

    // The correlator build ignores the ring inputs and the beam settings
    logic unused_ring;
    assign unused_ring = ^{ring_east_valid_i, ring_east_sop_i, ring_east_data_i, ring_west_valid_i,
                           ring_west_sop_i, ring_west_data_i, beam_sw, ring_cfg, SkewRows[0]};

    `EBC_ASSERT(ring_idle_a, !ring_east_valid_o && !ring_west_valid_o, clk_core_i, rst_core_n)
  end

  `EBC_ASSERT_INIT(streams_in_range_a, NumStreams >= 1 && NumStreams <= MaxStreams)
  `EBC_ASSERT_INIT(length_in_range_a, MaxLog2N >= Log2NMin && MaxLog2N <= Log2NLimit)
  `EBC_ASSERT_KNOWN(ring_valid_known_a, {ring_east_valid_o, ring_west_valid_o}, clk_core_i,
                    rst_core_n)
  `EBC_ASSERT(ring_sop_valid_a,
              (!ring_east_sop_o || ring_east_valid_o) && (!ring_west_sop_o || ring_west_valid_o),
              clk_core_i, rst_core_n)
  `EBC_ASSERT_NEVER(ring_before_ready_a, !ram_ready && (ring_east_valid_o || ring_west_valid_o),
                    clk_core_i, rst_core_n)
  `EBC_ASSERT_KNOWN(tready_known_a, s_axis_tready_o, clk_ingest_i, rst_ingest_n)
  `EBC_ASSERT_KNOWN(tvalid_known_a, m_axis_tvalid_o, clk_core_i, rst_core_n)
  `EBC_ASSERT_KNOWN(irq_known_a, irq_o, clk_core_i, rst_core_n)
  `EBC_ASSERT_HANDSHAKE(out_hold_a, m_axis_tvalid_o, m_axis_tready_i, {
                        m_axis_tdata_o, m_axis_tlast_o}, clk_core_i, rst_core_n)

endmodule
