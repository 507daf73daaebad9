// Ring engine row path and output

module ebc_ring_rows #(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned JobDepth   = 8
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  ebc_pkg::ecc_inject_t                             inject_i,
    output logic                                             init_done_o,
    output ebc_pkg::ecc_event_t                              ecc_o,
    input  logic                                             job_valid_i,
    input  ebc_ring_pkg::ring_job_t                          job_i,
    output logic                    [$clog2(JobDepth+1)-1:0] job_space_o,
    output logic                                             rx_rd_en_o,
    output ebc_ring_pkg::slot_t                              rx_rd_slot_o,
    output ebc_ring_pkg::row_t                               rx_rd_row_o,
    input  logic                                             rx_rd_valid_i,
    input  ebc_pkg::beam_row_t                               rx_rd_row_i,
    input  logic                                             rx_rd_ded_i,
    output logic                                             rows_release_o,
    output ebc_ring_pkg::slot_t                              rows_release_slot_o,
    output ebc_pkg::skew_rd_req_t                            skew_req_o,
    input  ebc_pkg::skew_rd_rsp_t                            skew_rsp_i,
    output ebc_pkg::ring_flit_t                              tx_o,
    output logic                                             tx_ram_error_o,
    output ebc_pkg::tail_flit_t                              tail_o,
    output ebc_pkg::beam_events_t   [        NumStreams-1:0] events_o,
    output logic                                             link_blank_o,
    output logic                                             link_tag_miss_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;
  import ebc_ring_pkg::*;

  localparam int unsigned SlotWidth = $bits(slot_t);
  localparam int unsigned StreamIdWidth = $bits(stream_id_t);
  localparam int unsigned RowBits = $bits(beam_row_t);
  localparam int unsigned UnitShift = $clog2(ChunkSamples);

  localparam int unsigned PtrWidth = $clog2(JobDepth);
  localparam int unsigned SpaceWidth = $clog2(JobDepth + 1);
  // Keep three banks, because a bank is held for about 80 cycles from its
  // first row to its last read, and two would fall behind a full link
  localparam int unsigned Banks = 3;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned StageDepth = Banks * RingPayloadFlits;
  localparam int unsigned ReadDelay = 2;

  typedef logic [PtrWidth:0] ptr_t;
  typedef logic [BankWidth-1:0] bank_t;

  // Queued decision without the header's CRC word and 320 reserved bits,
  // which are zero in every job. The header sits in the low bits of a job.
  localparam int unsigned HeaderBits = $bits(ring_hdr_t);
  localparam int unsigned HeaderKeptBits = HeaderBits - 32 - 320;
  localparam int unsigned JobBits = $bits(ring_job_t);
  localparam int unsigned JobKeptBits = JobBits - HeaderBits + HeaderKeptBits;

  typedef logic [JobKeptBits-1:0] job_kept_t;

  function automatic job_kept_t keep_job(ring_job_t job);
    logic [JobBits-1:0] bits;
    logic               unused_bits;
    bits = job;
    unused_bits = ^bits[HeaderBits-1:HeaderKeptBits];
    return {bits[JobBits-1:HeaderBits], bits[HeaderKeptBits-1:0]};
  endfunction

  function automatic ring_job_t full_job(job_kept_t kept);
    logic [JobBits-1:0] bits;
    bits = '0;
    bits[JobBits-1:HeaderBits] = kept[JobKeptBits-1:HeaderKeptBits];
    bits[HeaderKeptBits-1:0] = kept[HeaderKeptBits-1:0];
    return ring_job_t'(bits);
  endfunction

  // One row on its way to the beam lanes
  typedef struct packed {
    logic                     valid;
    logic                     first;
    logic                     last;
    bank_t                    bank;
    row_t                     row;
    logic                     local_rows;
    logic                     up_rows;
    logic [SlotWidth-1:0]     slot;
    logic [StreamIdWidth-1:0] stream;
    log2n_t                   log2n;
    logic [7:0]               chunk;
    logic [31:0]              phase;
    logic [31:0]              step;
  } row_meta_t;

  // One row leaving the beam lanes
  typedef struct packed {
    logic                     valid;
    logic                     last;
    bank_t                    bank;
    row_t                     row;
    logic [StreamIdWidth-1:0] stream;
  } sum_meta_t;

  job_kept_t                      jobs_q         [ JobDepth];
  bank_t                          job_bank_q     [ JobDepth];
  ptr_t                           wr_q;
  ptr_t                           issue_q;
  ptr_t                           out_q;
  ring_job_t                      issue_job;
  ring_job_t                      out_job;

  // Row issue
  logic                           issuing_q;
  ring_job_t                      cur_q;
  bank_t                          cur_bank_q;
  row_t                           row_q;
  bank_t                          bank_sel_q;
  logic       [        Banks-1:0] bank_busy_q;
  logic       [        Banks-1:0] bank_done_q;
  logic       [        Banks-1:0] bank_ecc_q;
  logic       [        Banks-1:0] bank_sat_q;
  logic                           start_rows;
  logic                           pass_header;
  row_meta_t                      issue_meta;
  row_meta_t  [              4:1] meta_q;
  lane_in_t                       lane_in_q;
  logic                           lane_valid_q;
  logic                           lane_first_q;
  sum_meta_t                      lane_meta_q;
  sum_meta_t  [BeamLaneLatency:1] sum_meta_q;
  logic                           sum_valid;
  beam_row_t                      sum_row;
  logic                           sum_sat;
  logic                           row_blank;
  logic                           link_blank;
  logic                           link_tag_miss;
  logic                           row_ecc;

  // Output
  logic                           out_busy_q;
  bank_t                          out_bank_q;
  logic                           out_tail_q;
  out_fmt_e                       out_fmt_q;
  row_t                           out_row_q;
  logic                           out_ready;
  logic                           start_out;
  logic                           read_stage;
  logic       [      ReadDelay:1] hdr_valid_q;
  logic       [    FlitWidth-1:0] hdr_data_q     [ReadDelay];
  logic       [      ReadDelay:1] hdr_tail_q;
  out_fmt_e   [      ReadDelay:1] hdr_fmt_q;
  logic       [      ReadDelay:1] read_valid_q;
  logic       [      ReadDelay:1] read_tail_q;
  out_fmt_e   [      ReadDelay:1] read_fmt_q;
  ring_hdr_t                      out_fields;
  logic                           stage_rd_valid;
  logic       [      RowBits-1:0] stage_rd_data;
  logic                           stage_ready;
  ecc_event_t                     stage_err;
  logic                           emit_valid;
  logic                           emit_sop;
  logic                           emit_tail;
  logic                           emit_ram_error;
  out_fmt_e                       emit_fmt;
  logic       [    FlitWidth-1:0] emit_data;
  logic       [    FlitWidth-1:0] tail_data;

  // Queue the decisions
  always_ff @(posedge clk_i) begin
    if (job_valid_i) begin
      jobs_q[wr_q[PtrWidth-1:0]] <= keep_job(job_i);
    end
  end

  assign job_space_o = SpaceWidth'(JobDepth) - SpaceWidth'(wr_q - out_q);
  assign issue_job = full_job(jobs_q[issue_q[PtrWidth-1:0]]);
  assign out_job = full_job(jobs_q[out_q[PtrWidth-1:0]]);

  // Start the rows of the next decision once its bank is free
  assign pass_header = !issuing_q && issue_q != wr_q && !issue_job.rows;
  assign start_rows = !issuing_q && issue_q != wr_q && issue_job.rows && !bank_busy_q[bank_sel_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      issue_q <= '0;
      issuing_q <= 1'b0;
      row_q <= '0;
      bank_sel_q <= '0;
      cur_bank_q <= '0;
    end else begin
      if (job_valid_i) begin
        wr_q <= wr_q + 1'b1;
      end
      if (pass_header || start_rows) begin
        issue_q <= issue_q + 1'b1;
      end
      if (start_rows) begin
        issuing_q <= 1'b1;
        row_q <= '0;
        bank_sel_q <= 32'(bank_sel_q) == Banks - 1 ? '0 : bank_sel_q + 1'b1;
        cur_bank_q <= bank_sel_q;
      end else if (issuing_q) begin
        row_q <= row_q + 1'b1;
        if (row_q == row_t'(RingPayloadFlits - 1)) begin
          issuing_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_rows) begin
      cur_q <= issue_job;
      job_bank_q[issue_q[PtrWidth-1:0]] <= bank_sel_q;
    end
  end

  // Read the skew row now and the upstream row two cycles later
  always_comb begin
    issue_meta = '0;
    issue_meta.valid = issuing_q;
    issue_meta.first = row_q == '0;
    issue_meta.last = row_q == row_t'(RingPayloadFlits - 1);
    issue_meta.bank = cur_bank_q;
    issue_meta.row = row_q;
    issue_meta.local_rows = cur_q.local_rows;
    issue_meta.up_rows = cur_q.up_rows;
    issue_meta.slot = cur_q.slot;
    issue_meta.stream = cur_q.stream;
    issue_meta.log2n = cur_q.log2n;
    issue_meta.chunk = cur_q.fields.chunk;
    issue_meta.phase = cur_q.phase;
    issue_meta.step = cur_q.step;
  end

  assign skew_req_o.valid  = issuing_q && cur_q.local_rows;
  assign skew_req_o.stream = cur_q.stream;
  assign skew_req_o.count  = {cur_q.fields.timestamp[CountWidth-1:UnitShift], row_q, 4'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else begin
      meta_q <= {meta_q[3:1], issue_meta};
    end
  end

  // Give the receive queue each read one cycle ahead, so that it can
  // register the address per bank
  assign rx_rd_en_o = meta_q[ReadDelay-1].valid && meta_q[ReadDelay-1].up_rows;
  assign rx_rd_slot_o = meta_q[ReadDelay-1].slot;
  assign rx_rd_row_o = meta_q[ReadDelay-1].row;

  // Free the receive slot with its last read. A new packet can only take the
  // slot later and writes its rows after this read, so no row is lost.
  assign rows_release_o = meta_q[ReadDelay].valid && meta_q[ReadDelay].up_rows &&
      meta_q[ReadDelay].last;
  assign rows_release_slot_o = meta_q[ReadDelay].slot;

  // Join the local and upstream rows
  assign row_blank = meta_q[4].valid && meta_q[4].local_rows && !skew_rsp_i.ok;
  assign row_ecc = row_blank || (meta_q[4].valid && meta_q[4].up_rows && rx_rd_ded_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= 1'b0;
      lane_first_q <= 1'b0;
      lane_meta_q  <= '0;
    end else begin
      lane_valid_q <= meta_q[4].valid;
      lane_first_q <= meta_q[4].first;
      lane_meta_q <= '{
          valid: meta_q[4].valid,
          last: meta_q[4].last,
          bank: meta_q[4].bank,
          row: meta_q[4].row,
          stream: meta_q[4].stream
      };
    end
  end

  always_ff @(posedge clk_i) begin
    lane_in_q.stream <= meta_q[4].stream;
    lane_in_q.log2n <= meta_q[4].log2n;
    lane_in_q.chunk <= meta_q[4].chunk;
    lane_in_q.row <= meta_q[4].row;
    lane_in_q.phase <= meta_q[4].phase;
    lane_in_q.step <= meta_q[4].step;
    lane_in_q.local_ok <= meta_q[4].local_rows && skew_rsp_i.ok;
    lane_in_q.local_row <= skew_rsp_i.row;
    lane_in_q.up_valid <= meta_q[4].up_rows;
    lane_in_q.up_row <= rx_rd_row_i;
  end

  ebc_beam_lanes u_lanes (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lane_valid_q),
      .first_i(lane_first_q),
      .in_i   (lane_in_q),
      .valid_o(sum_valid),
      .sum_o  (sum_row),
      .sat_o  (sum_sat)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_meta_q <= '0;
    end else begin
      sum_meta_q <= {sum_meta_q[BeamLaneLatency-1:1], lane_meta_q};
    end
  end

  // Count row events per stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      for (int stream = 0; stream < NumStreams; stream++) begin
        events_o[stream].blank <= row_blank && 32'(meta_q[4].stream) == stream;
        events_o[stream].tag_miss <= row_blank && skew_rsp_i.tag_miss &&
            32'(meta_q[4].stream) == stream;
        events_o[stream].beam_sat <= sum_valid && sum_sat &&
            32'(sum_meta_q[BeamLaneLatency].stream) == stream;
      end
    end
  end

  // Merge the stream events of the link ahead of a flop too, so that the
  // ring passes them to its port without a gate
  always_comb begin
    link_blank = 1'b0;
    link_tag_miss = 1'b0;
    for (int stream = 0; stream < NumStreams; stream++) begin
      link_blank = link_blank || (row_blank && 32'(meta_q[4].stream) == stream);
      link_tag_miss = link_tag_miss ||
          (row_blank && skew_rsp_i.tag_miss && 32'(meta_q[4].stream) == stream);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_blank_o <= 1'b0;
      link_tag_miss_o <= 1'b0;
    end else begin
      link_blank_o <= link_blank;
      link_tag_miss_o <= link_tag_miss;
    end
  end

  // Track the staging banks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_busy_q <= '0;
      bank_done_q <= '0;
      bank_ecc_q  <= '0;
      bank_sat_q  <= '0;
    end else begin
      if (start_rows) begin
        bank_busy_q[bank_sel_q] <= 1'b1;
        bank_ecc_q[bank_sel_q]  <= 1'b0;
        bank_sat_q[bank_sel_q]  <= 1'b0;
      end
      if (row_ecc) begin
        bank_ecc_q[meta_q[4].bank] <= 1'b1;
      end
      if (sum_valid && sum_sat) begin
        bank_sat_q[sum_meta_q[BeamLaneLatency].bank] <= 1'b1;
      end
      if (sum_valid && sum_meta_q[BeamLaneLatency].last) begin
        bank_done_q[sum_meta_q[BeamLaneLatency].bank] <= 1'b1;
      end
      if (read_stage && out_row_q == row_t'(RingPayloadFlits - 1)) begin
        bank_busy_q[out_bank_q] <= 1'b0;
        bank_done_q[out_bank_q] <= 1'b0;
      end
    end
  end

  ebc_ram_1r1w #(
      .DataWidth(RowBits),
      .Depth    (StageDepth),
      .Group    (RamTxQueue)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inject_i   (inject_i),
      .init_done_o(stage_ready),
      .wr_en_i    (sum_valid),
      .wr_addr_i  ({sum_meta_q[BeamLaneLatency].bank, sum_meta_q[BeamLaneLatency].row}),
      .wr_data_i  (sum_row),
      .rd_en_i    (read_stage),
      .rd_addr_i  ({out_bank_q, out_row_q}),
      .rd_valid_o (stage_rd_valid),
      .rd_data_o  (stage_rd_data),
      .err_o      (stage_err)
  );

  assign init_done_o = stage_ready;
  assign ecc_o = stage_err;

  // Send decisions in order, a header first
  assign out_ready = out_q != issue_q &&
      (!out_job.rows || bank_done_q[job_bank_q[out_q[PtrWidth-1:0]]]);
  assign start_out = !out_busy_q && out_ready;
  assign read_stage = out_busy_q;

  always_comb begin
    out_fields = out_job.fields;
    if (out_job.rows) begin
      out_fields.flags[RingFlagRamError] = out_job.fields.flags[RingFlagRamError] ||
          bank_ecc_q[job_bank_q[out_q[PtrWidth-1:0]]];
      out_fields.flags[RingFlagSaturated] = out_job.fields.flags[RingFlagSaturated] ||
          bank_sat_q[job_bank_q[out_q[PtrWidth-1:0]]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      out_busy_q <= 1'b0;
      out_bank_q <= '0;
      out_row_q <= '0;
      out_tail_q <= 1'b0;
      out_fmt_q <= FmtC8;
    end else begin
      if (start_out) begin
        out_q <= out_q + 1'b1;
        out_busy_q <= out_job.rows;
        out_bank_q <= job_bank_q[out_q[PtrWidth-1:0]];
        out_row_q <= '0;
        out_tail_q <= out_job.tail;
        out_fmt_q <= out_job.fmt;
      end else if (out_busy_q) begin
        out_row_q <= out_row_q + 1'b1;
        if (out_row_q == row_t'(RingPayloadFlits - 1)) begin
          out_busy_q <= 1'b0;
        end
      end
    end
  end

  // Delay the header by the staging read latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q <= '0;
      hdr_tail_q <= '0;
      hdr_fmt_q <= '0;
      read_valid_q <= '0;
      read_tail_q <= '0;
      read_fmt_q <= '0;
    end else begin
      hdr_valid_q <= {hdr_valid_q[ReadDelay-1:1], start_out};
      hdr_tail_q <= {hdr_tail_q[ReadDelay-1:1], out_job.tail};
      hdr_fmt_q <= {hdr_fmt_q[ReadDelay-1:1], out_job.fmt};
      read_valid_q <= {read_valid_q[ReadDelay-1:1], read_stage};
      read_tail_q <= {read_tail_q[ReadDelay-1:1], out_tail_q};
      read_fmt_q <= {read_fmt_q[ReadDelay-1:1], out_fmt_q};
    end
  end

  always_ff @(posedge clk_i) begin
    hdr_data_q[0] <= header_fields(out_fields);
    hdr_data_q[1] <= hdr_data_q[0];
  end

  always_comb begin
    emit_valid = hdr_valid_q[ReadDelay] || read_valid_q[ReadDelay];
    emit_sop = hdr_valid_q[ReadDelay];
    emit_tail = hdr_valid_q[ReadDelay] ? hdr_tail_q[ReadDelay] : read_tail_q[ReadDelay];
    emit_fmt = hdr_valid_q[ReadDelay] ? hdr_fmt_q[ReadDelay] : read_fmt_q[ReadDelay];
    emit_ram_error = read_valid_q[ReadDelay] && stage_err.ded;
    emit_data = '0;
    if (hdr_valid_q[ReadDelay]) begin
      emit_data = hdr_data_q[ReadDelay-1];
    end else if (!emit_ram_error) begin
      emit_data[RowBits-1:0] = stage_rd_data;
    end
    tail_data = emit_data;
    tail_data[TailRowLostBit] = emit_ram_error;
  end

  // Register the flit toward the link or the tail output. A staging row with a
  // double-bit error goes out as zeros after its header has been written, so
  // the transmit queue or the beam packetizer sets the RAM error flag later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_o <= '0;
      tx_ram_error_o <= 1'b0;
      tail_o <= '0;
    end else begin
      tx_o.valid <= emit_valid && !emit_tail;
      tx_ram_error_o <= emit_ram_error && !emit_tail;
      tx_o.sop <= emit_sop && !emit_tail;
      tx_o.data <= emit_tail ? '0 : emit_data;
      tail_o.valid <= emit_valid && emit_tail;
      tail_o.sop <= emit_sop && emit_tail;
      tail_o.fmt <= emit_tail ? emit_fmt : FmtC8;
      tail_o.data <= emit_tail ? tail_data : '0;
    end
  end

  // Job fields that the output or the row issue does not read
  logic unused_job;
  assign unused_job = ^{
    skew_rsp_i.ded,
    cur_q.tail,
    cur_q.rows,
    cur_q.fmt,
    cur_q.fields,
    out_job.local_rows,
    out_job.up_rows,
    out_job.slot,
    out_job.stream,
    out_job.log2n,
    out_job.phase,
    out_job.step
  };

  `EBC_ASSERT_INIT(depth_power_of_two_a, JobDepth == (1 << PtrWidth))
  `EBC_ASSERT_NEVER(job_overflow_a, job_valid_i && job_space_o == '0, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(job_bits_lost_a, job_valid_i && full_job(keep_job(job_i)) != job_i, clk_i,
                    rst_ni)
  `EBC_ASSERT_NEVER(lanes_misaligned_a, sum_valid != sum_meta_q[BeamLaneLatency].valid, clk_i,
                    rst_ni)
  `EBC_ASSERT_NEVER(upstream_row_missing_a, meta_q[4].valid && meta_q[4].up_rows && !rx_rd_valid_i,
                    clk_i, rst_ni)
  `EBC_ASSERT_NEVER(skew_row_missing_a,
                    meta_q[4].valid && meta_q[4].local_rows && !skew_rsp_i.valid, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(read_before_done_a, read_stage && !bank_done_q[out_bank_q], clk_i, rst_ni)
  `EBC_ASSERT_NEVER(flit_overlap_a, hdr_valid_q[ReadDelay] && read_valid_q[ReadDelay], clk_i,
                    rst_ni)
  `EBC_ASSERT_NEVER(stage_read_lost_a, read_valid_q[ReadDelay] && !stage_rd_valid, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(tx_valid_known_a, tx_o.valid, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(tail_valid_known_a, tail_o.valid, clk_i, rst_ni)

endmodule
