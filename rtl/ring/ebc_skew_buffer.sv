// Skew buffer of the local channels

module ebc_skew_buffer #(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned MaxLog2N   = 13,
    parameter int unsigned SkewRows   = 1024
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  ebc_pkg::timebase_t                              time_i,
    input  logic                    [       NumStreams-1:0] chan_valid_i,
    input  ebc_pkg::chan_t          [       NumStreams-1:0] chan_i,
    input  ebc_pkg::ecc_inject_t                            inject_i,
    output logic                                            init_done_o,
    input  ebc_pkg::skew_stat_req_t [ebc_pkg::NumLinks-1:0] stat_req_i,
    input  logic                    [ebc_pkg::NumLinks-1:0] stat_valid_i,
    output ebc_pkg::skew_stat_rsp_t [ebc_pkg::NumLinks-1:0] stat_rsp_o,
    input  ebc_pkg::skew_rd_req_t   [ebc_pkg::NumLinks-1:0] rd_req_i,
    output ebc_pkg::skew_rd_rsp_t   [ebc_pkg::NumLinks-1:0] rd_rsp_o,
    output ebc_pkg::ecc_event_t                             ecc_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned MaxLength = 1 << MaxLog2N;
  localparam int unsigned RowWidth = $clog2(SkewRows);
  localparam int unsigned RowLsb = $clog2(RowSamples);
  localparam int unsigned TagLsb = RowWidth + RowLsb;
  localparam int unsigned TagWidth = CountWidth - TagLsb;
  localparam int unsigned ChunkLsb = $clog2(ChunkSamples);
  localparam int unsigned SlotWidth = TagLsb - ChunkLsb;
  localparam int unsigned SkewChunks = 1 << SlotWidth;
  localparam int unsigned Depth = NumStreams * SkewRows;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned StreamWidth = NumStreams > 1 ? $clog2(NumStreams) : 1;
  localparam int unsigned RowsWidth = $clog2(ChunkRows + 1);
  localparam int unsigned LaneWidth = $clog2(RowChannels);
  localparam int unsigned RamLatency = 2;

  // The channel stage sends a chunk's first channel about InputLatency samples
  // after the chunk's count, so the reference sits CountMargin above that.
  localparam int unsigned InputLatency = ResamplerLatency + 2 * MaxLength;
  localparam int unsigned CountMargin = 4096;
  localparam count_t RefOffset = count_t'(CountMargin) - count_t'(InputLatency);
  localparam int unsigned Half = CountWidth / 2;

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [AddrWidth-1:0] addr_t;

  typedef struct packed {
    tag_t         tag;
    frame_flags_t flags;
    local_row_t   row;
  } word_t;

  typedef struct packed {
    tag_t                 tag;
    logic [RowsWidth-1:0] rows;
    frame_flags_t         flags;
  } record_t;

  localparam int unsigned WordWidth = $bits(word_t);

  logic                    ram_done     [  NumLinks];
  logic                    ram_ready;
  logic   [        Half:0] ref_low_q;
  logic   [      Half-1:0] ref_high_q;
  count_t                  ref_q;

  // Finished rows waiting for the write port
  logic   [NumStreams-1:0] hold_valid_q;
  word_t                   hold_word_q  [NumStreams];
  logic   [  RowWidth-1:0] hold_addr_q  [NumStreams];
  logic   [           4:0] hold_row_q   [NumStreams];

  // Add the reference offset in two halves. The extra cycle moves the
  // reference by at most one count, well inside CountMargin.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_low_q <= '0;
      ref_high_q <= '0;
      ref_q <= '0;
    end else begin
      ref_low_q <= {1'b0, time_i.count[Half-1:0]} + {1'b0, RefOffset[Half-1:0]};
      ref_high_q <= time_i.count[CountWidth-1:Half];
      ref_q <= {
        ref_high_q + RefOffset[CountWidth-1:Half] + Half'(ref_low_q[Half]), ref_low_q[Half-1:0]
      };
    end
  end

  // Gather rows of 14 channels per stream
  logic [NumStreams-1:0] hold_grant;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    chan_t                        channel;
    logic                         active_q;
    logic                         rebuild_q;
    logic                         rebuild_high_q;
    logic         [       Half:0] rebuild_low_q;
    index_t                       back_q;
    count_t                       ref_capture_q;
    count_t                       timestamp_q;
    logic         [LaneWidth-1:0] lane_q;
    logic         [          5:0] row_q;
    local_row_t                   row_data_q;
    frame_flags_t                 row_flags_q;
    logic                         take;
    logic                         row_done;

    assign channel  = chan_i[s];
    assign take     = chan_valid_i[s] && (channel.chunk_first || active_q);
    assign row_done = take && (channel.chunk_first ? 1'b0 : 32'(lane_q) == RowChannels - 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q <= 1'b0;
        rebuild_q <= 1'b0;
        rebuild_high_q <= 1'b0;
        rebuild_low_q <= '0;
        back_q <= '0;
        ref_capture_q <= '0;
        timestamp_q <= '0;
        lane_q <= '0;
        row_q <= '0;
        row_flags_q <= '0;
        hold_valid_q[s] <= 1'b0;
        hold_addr_q[s] <= '0;
        hold_row_q[s] <= '0;
      end else begin
        // Rebuild the chunk count in three steps, the subtraction in halves
        rebuild_q <= 1'b0;
        rebuild_high_q <= rebuild_q;
        if (chan_valid_i[s] && channel.chunk_first) begin
          rebuild_q <= 1'b1;
          back_q <= ref_q[IndexWidth-1:0] - channel.chunk_index;
          ref_capture_q <= ref_q;
        end
        if (rebuild_q) begin
          rebuild_low_q <= {1'b0, ref_capture_q[Half-1:0]} - {1'b0, Half'(back_q)};
        end
        if (rebuild_high_q) begin
          timestamp_q <= {
            ref_capture_q[CountWidth-1:Half] - Half'(rebuild_low_q[Half]), rebuild_low_q[Half-1:0]
          };
        end

        // Count lanes and rows
        if (take) begin
          if (channel.chunk_first) begin
            active_q <= 1'b1;
            lane_q <= LaneWidth'(1);
            row_q <= '0;
            row_flags_q <= channel.flags;
          end else if (32'(lane_q) == RowChannels - 1) begin
            lane_q <= '0;
            row_q <= row_q + 1'b1;
            row_flags_q <= '0;
            if (32'(row_q) == ChunkRows - 1) begin
              active_q <= 1'b0;
            end
          end else begin
            lane_q <= lane_q + 1'b1;
            row_flags_q <= row_flags_q | channel.flags;
          end
        end

        // Park a finished row
        if (row_done && ram_ready) begin
          hold_valid_q[s] <= 1'b1;
          hold_addr_q[s]  <= {timestamp_q[TagLsb-1:ChunkLsb], row_q[4:0]};
          hold_row_q[s]   <= row_q[4:0];
        end else if (hold_grant[s]) begin
          hold_valid_q[s] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (take) begin
        row_data_q[channel.chunk_first?'0 : lane_q] <= channel.c8;
      end
      if (row_done && ram_ready) begin
        hold_word_q[s].tag   <= timestamp_q[CountWidth-1:TagLsb];
        hold_word_q[s].flags <= row_flags_q | channel.flags;
        for (int unsigned lane = 0; lane < RowChannels - 1; lane++) begin
          hold_word_q[s].row[lane] <= row_data_q[lane];
        end
        hold_word_q[s].row[RowChannels-1] <= channel.c8;
      end
    end

    logic unused_channel;
    assign unused_channel = ^{channel.log2n, channel.fmt, channel.epoch, channel.chunk_last,
                              channel.channel, channel.saturated, channel.c4,
                              timestamp_q[ChunkLsb-1:0], row_q[5]};

    `EBC_ASSERT_NEVER(hold_overrun_a, row_done && ram_ready && hold_valid_q[s] && !hold_grant[s],
                      clk_i, rst_ni)
    `EBC_ASSERT_NEVER(row_before_count_a, row_done && (rebuild_q || rebuild_high_q), clk_i, rst_ni)
  end

  // Write the lowest waiting stream to both copies
  logic                    write_any;
  logic  [StreamWidth-1:0] write_stream;
  logic                    write_en_q;
  addr_t                   write_addr_q;
  word_t                   write_word_q;

  ebc_first_set #(
      .Width(NumStreams)
  ) u_write_pick (
      .bits_i (hold_valid_q),
      .any_o  (write_any),
      .index_o(write_stream)
  );

  always_comb begin
    hold_grant = '0;
    if (write_any) begin
      hold_grant[write_stream] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_en_q   <= 1'b0;
      write_addr_q <= '0;
    end else begin
      write_en_q   <= write_any;
      write_addr_q <= addr_t'(32'(write_stream) * SkewRows + 32'(hold_addr_q[write_stream]));
    end
  end

  always_ff @(posedge clk_i) begin
    write_word_q <= hold_word_q[write_stream];
  end

  // Record the rows of every chunk in the buffer
  record_t records_q[NumStreams][SkewChunks];
  record_t record_next;
  slot_t record_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        for (int unsigned slot = 0; slot < SkewChunks; slot++) begin
          records_q[s][slot] <= '0;
        end
      end
    end else if (write_any) begin
      records_q[write_stream][record_slot] <= record_next;
    end
  end

  // Extend the record of the row being written
  always_comb begin
    record_t       current;
    tag_t          tag;
    logic    [4:0] row;
    record_slot = hold_addr_q[write_stream][RowWidth-1:RowWidth-SlotWidth];
    tag = hold_word_q[write_stream].tag;
    row = hold_row_q[write_stream];
    current = records_q[write_stream][record_slot];
    if (row == '0) begin
      record_next = '{tag: tag, rows: RowsWidth'(1), flags: hold_word_q[write_stream].flags};
    end else if (current.tag == tag && current.rows == RowsWidth'(row)) begin
      record_next = '{
          tag: tag,
          rows: current.rows + 1'b1,
          flags: current.flags | hold_word_q[write_stream].flags
      };
    end else begin
      record_next = '{tag: tag, rows: '0, flags: '0};
    end
  end

  // Look up a chunk record, complete after both steps
  for (genvar e = 0; e < NumLinks; e++) begin : g_stat
    record_t        record1_q;
    tag_t           tag1_q;
    skew_stat_rsp_t rsp_q;
    slot_t          slot;

    assign slot = stat_req_i[e].timestamp[TagLsb-1:ChunkLsb];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        record1_q <= '0;
        tag1_q <= '0;
        rsp_q <= '0;
      end else begin
        if (32'(stat_req_i[e].stream) < NumStreams) begin
          record1_q <= records_q[StreamWidth'(stat_req_i[e].stream)][slot];
        end else begin
          record1_q <= '0;
        end
        tag1_q <= stat_req_i[e].timestamp[CountWidth-1:TagLsb];
        rsp_q.complete <= record1_q.tag == tag1_q && 32'(record1_q.rows) == ChunkRows;
        rsp_q.flags <= record1_q.tag == tag1_q ? record1_q.flags : '0;
      end
    end

    assign stat_rsp_o[e] = rsp_q;

    logic unused_stat;
    assign unused_stat = ^{stat_valid_i[e], stat_req_i[e].timestamp[ChunkLsb-1:0]};
  end

  // One copy per engine, read one row per cycle
  ecc_event_t [NumLinks-1:0] ram_err;

  for (genvar e = 0; e < NumLinks; e++) begin : g_copy
    addr_t                       read_addr;
    tag_t                        tag_q       [1:RamLatency+1];
    logic       [RamLatency+1:1] valid_q;
    logic                        ram_valid;
    logic       [ WordWidth-1:0] ram_data;
    word_t                       word;
    logic                        rsp_valid_q;
    logic                        rsp_ok_q;
    logic                        rsp_ded_q;
    logic                        rsp_miss_q;
    local_row_t                  row_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
        for (int unsigned stage = 1; stage <= RamLatency + 1; stage++) begin
          tag_q[stage] <= '0;
        end
      end else begin
        valid_q  <= {valid_q[RamLatency:1], rd_req_i[e].valid};
        tag_q[1] <= rd_req_i[e].count[CountWidth-1:TagLsb];
        for (int unsigned stage = 2; stage <= RamLatency + 1; stage++) begin
          tag_q[stage] <= tag_q[stage-1];
        end
      end
    end

    // Give the RAM each read one cycle ahead and let it register both ports
    // per bank, because one register cannot drive the address pins of all
    // its tiles
    assign read_addr = addr_t'(32'(rd_req_i[e].stream) * SkewRows +
                               32'(rd_req_i[e].count[TagLsb-1:RowLsb]));

    ebc_ram_1r1w #(
        .DataWidth    (WordWidth),
        .Depth        (Depth),
        .Group        (RamSkew),
        .RegisterWrite(1'b1),
        .ReadAhead    (1'b1)
    ) u_ram (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .inject_i   (inject_i),
        .init_done_o(ram_done[e]),
        .wr_en_i    (write_en_q),
        .wr_addr_i  (write_addr_q),
        .wr_data_i  (write_word_q),
        .rd_en_i    (rd_req_i[e].valid && ram_ready),
        .rd_addr_i  (read_addr),
        .rd_valid_o (ram_valid),
        .rd_data_o  (ram_data),
        .err_o      (ram_err[e])
    );

    assign word = word_t'(ram_data);

    // Check the tag of the returned row
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_valid_q <= 1'b0;
        rsp_ok_q <= 1'b0;
        rsp_ded_q <= 1'b0;
        rsp_miss_q <= 1'b0;
      end else begin
        rsp_valid_q <= valid_q[RamLatency+1];
        rsp_ok_q <= ram_valid && !ram_err[e].ded && word.tag == tag_q[RamLatency+1];
        rsp_ded_q <= ram_valid && ram_err[e].ded;
        rsp_miss_q <= valid_q[RamLatency+1] && !(ram_valid && ram_err[e].ded) &&
            !(ram_valid && word.tag == tag_q[RamLatency+1]);
      end
    end

    always_ff @(posedge clk_i) begin
      row_q <= word.row;
    end

    assign rd_rsp_o[e] = '{
            valid: rsp_valid_q,
            ok: rsp_ok_q,
            ded: rsp_ded_q,
            tag_miss: rsp_miss_q,
            row: row_q
        };

    logic unused_read;
    assign unused_read = ^{rd_req_i[e].count[RowLsb-1:0], word.flags};

    `EBC_ASSERT(read_in_step_a, !ram_valid || valid_q[RamLatency+1], clk_i, rst_ni)
  end

  assign ram_ready = ram_done[0] && ram_done[1];

  logic unused_time;
  assign unused_time = ^{time_i.locked, time_i.slot};
  assign init_done_o = ram_ready;

  // Merge the errors of both copies, tagged with the engine's output link
  ebc_ecc_merge #(
      .NumSources(NumLinks)
  ) u_ecc_merge (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(ram_err),
      .event_o (ecc_o)
  );

  `EBC_ASSERT_INIT(rows_pow2_a, (1 << RowWidth) == SkewRows && SkewRows >= 2 * ChunkRows)
  `EBC_ASSERT_INIT(streams_in_range_a, NumStreams >= 1 && NumStreams <= MaxStreams)
  `EBC_ASSERT_NEVER(write_before_init_a, write_en_q && !ram_ready, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(rsp_valid_known_a, {rd_rsp_o[0].valid, rd_rsp_o[1].valid}, clk_i, rst_ni)

endmodule
