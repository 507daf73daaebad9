// Beam packet assembly of one engine

module ebc_packetizer_beam #(
    parameter int unsigned QueueDepth = 6,
    parameter int unsigned AdmitLevel = 3
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        enable_i,
    input  logic                        ready_i,
    input  logic                [ 15:0] node_id_i,
    input  ebc_pkg::tail_flit_t         flit_i,
    output logic                        entry_valid_o,
    output logic                        entry_header_o,
    output logic                        entry_close_o,
    output logic                        entry_last_o,
    output logic                        entry_ram_error_o,
    output ebc_pkg::out_fmt_e           entry_fmt_o,
    output logic                [  3:0] entry_beat_o,
    output logic                [511:0] entry_data_o,
    input  logic                        entry_pop_i,
    output logic                        refused_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned RowWidth8 = RowChannels * 16;
  localparam int unsigned RowWidth4 = RowChannels * 8;
  localparam int unsigned PositionWidth = $clog2(OutWidth);
  localparam int unsigned MergeWidth = OutWidth + RowWidth8;
  localparam int unsigned LevelWidth = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic                header;
    logic                close;
    logic                last;
    logic                ram_error;
    out_fmt_e            fmt;
    logic [3:0]          beat;
    logic [OutWidth-1:0] data;
  } entry_t;

  // Round half up and saturate one part of a partial sum
  function automatic logic signed [BeamWidth:0] requantize(logic signed [BeamWidth-1:0] value,
                                                           int unsigned shift, int unsigned width);
    logic signed [BeamWidth:0] rounded;
    logic signed [BeamWidth:0] limit;
    rounded = ((BeamWidth + 1)'(value) + ((BeamWidth + 1)'(1) <<< (shift - 1))) >>> shift;
    limit   = ((BeamWidth + 1)'(1) <<< (width - 1)) - 1'b1;
    if (rounded > limit) begin
      return limit;
    end
    if (rounded < -limit) begin
      return -limit;
    end
    return rounded;
  endfunction

  function automatic logic [15:0] to_c8(cplx18_t value);
    return {8'(requantize(value.im, BeamOutShift8, 8)), 8'(requantize(value.re, BeamOutShift8, 8))};
  endfunction

  function automatic logic [7:0] to_c4(cplx18_t value);
    return {4'(requantize(value.im, BeamOutShift4, 4)), 4'(requantize(value.re, BeamOutShift4, 4))};
  endfunction

  // Stage 1: register the flit
  logic                    valid1_q;
  logic                    sop1_q;
  out_fmt_e                fmt1_q;
  logic     [OutWidth-1:0] data1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      sop1_q   <= 1'b0;
      fmt1_q   <= FmtC8;
    end else begin
      valid1_q <= flit_i.valid;
      sop1_q   <= flit_i.sop;
      fmt1_q   <= flit_i.fmt;
    end
  end

  always_ff @(posedge clk_i) begin
    data1_q <= flit_i.data;
  end

  // Stage 2: build the header or requantize the row
  ring_hdr_t                 ring_header;
  out_hdr_t                  header_word;
  beam_row_t                 row_in;
  logic      [RowWidth8-1:0] row_c8;
  logic      [RowWidth4-1:0] row_c4;
  logic                      valid2_q;
  logic                      header2_q;
  logic                      skip2_q;
  logic                      lost2_q;
  out_fmt_e                  fmt2_q;
  out_fmt_e                  packet_fmt_q;
  logic      [ OutWidth-1:0] word2_q;

  assign ring_header = ring_hdr_t'(data1_q);
  assign row_in = beam_row_t'(data1_q[$bits(beam_row_t)-1:0]);

  always_comb begin
    header_word = '0;
    header_word.kind = PktBeam;
    header_word.format = 4'(fmt1_q);
    header_word.stream = ring_header.stream;
    header_word.beam = ring_header.beam;
    header_word.log2n = ring_header.log2n;
    header_word.timestamp = ring_header.timestamp;
    header_word.epoch = ring_header.beam_epoch;
    header_word.node = node_id_i;
    header_word.chunk = ring_header.chunk;
    header_word.flags = ring_header.flags;
    header_word.contributors = ring_header.contributors;
    header_word.payload_beats = fmt1_q == FmtC8 ? 8'(AntennaBeatsC8) : 8'(AntennaBeatsC4);
    if (ring_header.kind == 8'(RingSkip)) begin
      header_word.payload_beats = '0;
    end
    header_word.reserved[15:0] = ring_header.stream_epoch;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < RowChannels; lane++) begin
      row_c8[16*lane+:16] = to_c8(row_in[lane]);
      row_c4[8*lane+:8]   = to_c4(row_in[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
      header2_q <= 1'b0;
      skip2_q <= 1'b0;
      lost2_q <= 1'b0;
      fmt2_q <= FmtC8;
      packet_fmt_q <= FmtC8;
    end else begin
      valid2_q  <= valid1_q;
      header2_q <= sop1_q;
      skip2_q   <= ring_header.kind == 8'(RingSkip);
      lost2_q   <= valid1_q && !sop1_q && data1_q[TailRowLostBit];
      if (valid1_q && sop1_q) begin
        packet_fmt_q <= fmt1_q;
        fmt2_q <= fmt1_q;
      end else begin
        fmt2_q <= packet_fmt_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sop1_q) begin
      word2_q <= header_word;
    end else if (packet_fmt_q == FmtC8) begin
      word2_q <= OutWidth'(row_c8);
    end else begin
      word2_q <= OutWidth'(row_c4);
    end
  end

  // Stage 3: place rows into beats and queue the entries
  logic                         open_q;
  logic                         close_pending_q;
  logic                         lost_q;
  out_fmt_e                     fmt3_q;
  logic     [              4:0] row_q;
  logic     [PositionWidth-1:0] position_q;
  logic     [              3:0] beat_q;
  logic     [     OutWidth-1:0] assembly_q;
  logic     [   MergeWidth-1:0] merged;
  logic     [PositionWidth-1:0] row_bits;
  logic     [  PositionWidth:0] position_next;
  logic                         beat_done;
  logic                         take_header;
  logic                         take_row;
  logic                         cut;
  logic                         refuse;
  logic                         push;
  logic                         push_close;
  entry_t                       push_entry;
  logic                         queue_ready;
  logic     [   LevelWidth-1:0] queue_level;
  entry_t                       head;

  assign row_bits = fmt3_q == FmtC8 ? PositionWidth'(RowWidth8) : PositionWidth'(RowWidth4);
  assign position_next = (PositionWidth + 1)'(position_q) + (PositionWidth + 1)'(row_bits);
  assign beat_done = position_next[PositionWidth];
  assign merged = MergeWidth'(assembly_q) | (MergeWidth'(word2_q[RowWidth8-1:0]) << position_q);

  assign take_header = valid2_q && header2_q;
  assign take_row = valid2_q && !header2_q && open_q;
  assign cut = take_header && open_q;
  // Admit a skip header while the queue has an entry free, because it brings
  // no beats behind it
  assign refuse = take_header && (cut || close_pending_q || !enable_i || !ready_i ||
      (skip2_q ? !queue_ready : 32'(queue_level) > AdmitLevel));

  always_comb begin
    push = 1'b0;
    push_close = 1'b0;
    push_entry = '0;
    push_entry.fmt = fmt3_q;
    if (take_header && !refuse) begin
      push = 1'b1;
      push_entry.header = 1'b1;
      push_entry.last = skip2_q;
      push_entry.fmt = fmt2_q;
      push_entry.data = word2_q;
    end else if (take_row && beat_done) begin
      push = queue_ready;
      push_entry.last = row_q == 5'(ChunkRows - 1);
      push_entry.ram_error = lost_q || lost2_q;
      push_entry.beat = beat_q;
      push_entry.data = merged[OutWidth-1:0];
    end else if (close_pending_q && queue_ready) begin
      push = 1'b1;
      push_close = 1'b1;
      push_entry.close = 1'b1;
      push_entry.last = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      close_pending_q <= 1'b0;
      lost_q <= 1'b0;
      fmt3_q <= FmtC8;
      row_q <= '0;
      position_q <= '0;
      beat_q <= '0;
    end else begin
      if (push_close) begin
        close_pending_q <= 1'b0;
      end

      // Open a packet, or drop it whole
      if (take_header) begin
        if (cut) begin
          close_pending_q <= 1'b1;
        end
        open_q <= !refuse && !skip2_q;
        lost_q <= 1'b0;
        fmt3_q <= fmt2_q;
        row_q <= '0;
        position_q <= '0;
        beat_q <= '0;
      end

      // Place a row, and void the packet when a beat finds the queue full
      if (take_row) begin
        row_q <= row_q + 1'b1;
        lost_q <= lost_q || lost2_q;
        position_q <= position_next[PositionWidth-1:0];
        if (beat_done) begin
          beat_q <= beat_q + 1'b1;
          if (!queue_ready) begin
            open_q <= 1'b0;
            close_pending_q <= 1'b1;
          end
        end
        if (row_q == 5'(ChunkRows - 1)) begin
          open_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_header) begin
      assembly_q <= '0;
    end else if (take_row) begin
      assembly_q <= beat_done ? OutWidth'(merged[MergeWidth-1:OutWidth]) : merged[OutWidth-1:0];
    end
  end

  ebc_fifo_sync #(
      .Width($bits(entry_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (1'b0),
      .wr_valid_i(push),
      .wr_ready_o(queue_ready),
      .wr_data_i (push_entry),
      .rd_valid_o(entry_valid_o),
      .rd_ready_i(entry_pop_i),
      .rd_data_o (head),
      .level_o   (queue_level)
  );

  assign entry_header_o = head.header;
  assign entry_close_o = head.close;
  assign entry_last_o = head.last;
  assign entry_ram_error_o = head.ram_error;
  assign entry_fmt_o = head.fmt;
  assign entry_beat_o = head.beat;
  assign entry_data_o = head.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_o <= 1'b0;
    end else begin
      refused_o <= refuse;
    end
  end

  logic unused_header;
  assign unused_header = ^{ring_header.crc, ring_header.reserved, ring_header.hops,
                           data1_q[OutWidth-1:$bits(
      beam_row_t
  )]};

  `EBC_ASSERT_INIT(queue_fits_a, AdmitLevel < QueueDepth)
  `EBC_ASSERT_NEVER(header_push_blocked_a, take_header && !refuse && !queue_ready, clk_i, rst_ni)

endmodule
