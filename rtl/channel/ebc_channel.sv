// Channel stage

module ebc_channel #(
    parameter int unsigned Stream   = 0,
    parameter int unsigned MaxLog2N = 13
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  ebc_pkg::timebase_t   time_i,
    input  ebc_pkg::stream_sw_t  sw_i,
    input  logic                 in_valid_i,
    input  ebc_pkg::bin18_t      in_i,
    input  ebc_pkg::tbl_req_t    tbl_req_i,
    output ebc_pkg::tbl_rsp_t    tbl_rsp_o,
    input  ebc_pkg::ecc_inject_t inject_i,
    output logic                 init_done_o,
    output ebc_pkg::ecc_event_t  ecc_o,
    output logic                 out_valid_o,
    output ebc_pkg::chan_t       out_o,
    output logic                 requant_sat_o,
    input  logic                 scrub_step_i = 1'b0
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned MaxLength = 1 << MaxLog2N;
  localparam int unsigned BankDepth = MaxLength * 7 / 8;
  localparam int unsigned GainDepth = 2 * BankDepth;
  localparam int unsigned GainAddrWidth = $clog2(GainDepth);
  localparam int unsigned ChannelWidth = 13;
  localparam int unsigned ChunkWidth = 5;
  localparam int unsigned ProductWidth = FftWidth + GainWidth;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam int unsigned RoundWidth = SumWidth + 1;
  localparam int unsigned Level8Width = RoundWidth - GainShift8;
  localparam int unsigned Level4Width = RoundWidth - GainShift4;

  // The count of a bin is rebuilt from T. Bins of frame f reach this stage
  // about InputLatency samples after count fN, plus their slot offset in the
  // frame. The reference sits CountMargin above the estimate, so the real
  // latency may differ from InputLatency by up to about 3,900 samples.
  localparam int unsigned InputLatency = ResamplerLatency + 2 * MaxLength;
  localparam int unsigned CountMargin = 4096;
  localparam count_t RefOffset = count_t'(CountMargin) - count_t'(InputLatency);

  localparam logic [ChannelWidth-1:0] LastInChunk = ChannelWidth'(ChunkChannels - 1);
  localparam logic [ChannelWidth-1:0] LastShortFrame = ChannelWidth'(ChunkChannels / 2 - 1);
  localparam logic signed [Level8Width-1:0] Limit8 = Level8Width'(127);
  localparam logic signed [Level4Width-1:0] Limit4 = Level4Width'(7);

  // Settings that the datapath reads
  typedef struct packed {
    logic        enable;
    log2n_t      log2n;
    out_fmt_e    out_fmt;
    logic        gain_bank;
    logic [15:0] epoch;
  } settings_t;

  // Channel marks carried down the pipeline
  typedef struct packed {
    index_t                  chunk_index;
    log2n_t                  log2n;
    out_fmt_e                fmt;
    logic [15:0]             epoch;
    logic                    chunk_first;
    logic                    chunk_last;
    logic [ChannelWidth-1:0] channel;
    frame_flags_t            flags;
    index_t                  frame_index;
  } marks_t;

  typedef struct packed {
    settings_t current;
    settings_t next;
  } settings_pair_t;

  typedef struct packed {
    logic signed [ProductWidth-1:0] im_re;
    logic signed [ProductWidth-1:0] re_im;
    logic signed [ProductWidth-1:0] im_im;
    logic signed [ProductWidth-1:0] re_re;
  } products_t;

  // RAM and table signals
  logic                            ram_init_done;
  logic                            ram_req;
  logic                            ram_we;
  logic        [GainAddrWidth-1:0] ram_addr;
  logic        [             31:0] ram_wdata;
  logic                            ram_rvalid;
  logic        [             31:0] ram_rdata;
  ecc_event_t                      ram_err;

  logic                            table_hit;
  logic                            table_accept;
  logic                            table_issue;
  logic                            table_busy_q;
  logic                            table_pending_q;
  logic                            table_write_q;
  logic                            table_in_range_q;
  logic        [GainAddrWidth-1:0] table_addr_q;
  logic        [             31:0] table_wdata_q;
  logic        [              1:0] table_read_q;
  tbl_rsp_t                        table_rsp_q;

  // Pipeline registers
  logic                            valid0_q;
  bin18_t                          bin0_q;
  logic        [   ChannelWidth:0] offset0_q;
  count_t                          time0_q;

  logic                            valid1_q;
  bin18_t                          bin1_q;
  count_t                          ref1_q;
  logic        [   ChunkWidth-1:0] chunk1_q;
  count_t                          frame_count1;

  logic                            valid2_q;
  bin18_t                          bin2_q;
  count_t                          count2_q;
  logic        [   ChunkWidth-1:0] chunk2_q;
  logic        [ ChannelWidth-1:0] base2_q;

  logic                            valid3_q;
  bin18_t                          bin3_q;
  logic        [   ChunkWidth-1:0] chunk3_q;
  logic                            first3_q;
  logic                            last3_q;
  logic        [GainAddrWidth-1:0] addr_low3_q;
  logic        [GainAddrWidth-1:0] addr_high3_q;

  logic                            valid4_q;
  bin18_t                          bin4_q;
  logic        [   ChunkWidth-1:0] chunk4_q;
  logic                            first4_q;
  logic                            last4_q;
  logic        [GainAddrWidth-1:0] addr_low4_q;
  logic        [GainAddrWidth-1:0] addr_high4_q;

  logic                            switched4;
  settings_t                       settings4;
  marks_t                          marks4;

  logic                            valid5_q;
  marks_t                          marks5_q;
  cplx18_t                         data5_q;
  logic        [GainAddrWidth-1:0] addr5_q;

  logic                            valid6_q;
  marks_t                          marks6_q;
  cplx18_t                         data6_q;

  logic                            valid7_q;
  marks_t                          marks7_q;
  cplx18_t                         data7_q;

  logic                            ecc_sticky_q;
  index_t                          ecc_frame_q;
  logic                            ecc_hit7;
  cplx16_t                         gain7;

  logic                            valid8_q;
  marks_t                          marks8_q;
  products_t                       products8_q;

  logic                            valid9_q;
  marks_t                          marks9_q;
  logic signed [     SumWidth-1:0] sum_re9_q;
  logic signed [     SumWidth-1:0] sum_im9_q;

  logic                            valid10_q;
  marks_t                          marks10_q;
  logic signed [   RoundWidth-1:0] round8_re10_q;
  logic signed [   RoundWidth-1:0] round8_im10_q;
  logic signed [   RoundWidth-1:0] round4_re10_q;
  logic signed [   RoundWidth-1:0] round4_im10_q;

  logic signed [  Level8Width-1:0] level8_re;
  logic signed [  Level8Width-1:0] level8_im;
  logic signed [  Level4Width-1:0] level4_re;
  logic signed [  Level4Width-1:0] level4_im;
  logic                            clip8_re;
  logic                            clip8_im;
  cplx8_t                          value8;
  cplx4_t                          value4;

  // Capture bins and the time reference
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid0_q <= 1'b0;
      bin0_q <= '0;
      offset0_q <= '0;
      time0_q <= '0;
    end else begin
      valid0_q <= in_valid_i;
      bin0_q <= in_i;
      offset0_q <= {1'b0, in_i.channel} + (ChannelWidth + 1)'(in_i.channel >> 3);
      time0_q <= time_i.count;
    end
  end

  // Add the reference offset and step back by the slot offset, about 8c/7
  //
  // The offset is added here and not at time_i, because the port budget leaves no room for a
  // 64-bit add behind the input.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      bin1_q   <= '0;
      ref1_q   <= '0;
      chunk1_q <= '0;
    end else begin
      valid1_q <= valid0_q;
      bin1_q   <= bin0_q;
      ref1_q   <= time0_q + RefOffset - count_t'(offset0_q);
      chunk1_q <= ChunkWidth'((15'(bin0_q.channel >> 6) * 15'd147) >> 10);
    end
  end

  // Rebuild the frame count, the last frame start at or below the reference
  assign frame_count1 = {
    ref1_q[CountWidth-1:IndexWidth] -
        (CountWidth - IndexWidth)'(bin1_q.frame_index > ref1_q[IndexWidth-1:0]),
    bin1_q.frame_index
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
      bin2_q   <= '0;
      count2_q <= '0;
      chunk2_q <= '0;
      base2_q  <= '0;
    end else begin
      valid2_q <= valid1_q;
      bin2_q   <= bin1_q;
      count2_q <= frame_count1;
      chunk2_q <= chunk1_q;
      base2_q  <= ChannelWidth'(chunk1_q) * ChannelWidth'(ChunkChannels);
    end
  end

  // Compare the frame count with the switch count
  settings_pair_t compare_pair;
  settings_pair_t pair4;
  logic           valid4_unused;

  assign compare_pair = '{
          current: '{
              sw_i.cur.enable,
              sw_i.cur.log2n,
              sw_i.cur.out_fmt,
              sw_i.cur.gain_bank,
              sw_i.cur.epoch
          },
          next: '{
              sw_i.next.enable,
              sw_i.next.log2n,
              sw_i.next.out_fmt,
              sw_i.next.gain_bank,
              sw_i.next.epoch
          }
      };

  ebc_count_cmp #(
      .PayloadWidth($bits(settings_pair_t))
  ) u_cmp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid2_q),
      .count_i   (count2_q),
      .pending_i (sw_i.pending),
      .at_i      (sw_i.at),
      .payload_i (compare_pair),
      .valid_o   (valid4_unused),
      .use_next_o(switched4),
      .payload_o (pair4)
  );

  // Mark the first and last channel of each chunk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
      bin3_q <= '0;
      chunk3_q <= '0;
      first3_q <= 1'b0;
      last3_q <= 1'b0;
      addr_low3_q <= '0;
      addr_high3_q <= '0;
    end else begin
      valid3_q <= valid2_q;
      bin3_q <= bin2_q;
      chunk3_q <= chunk2_q;
      first3_q <= bin2_q.channel == base2_q;
      last3_q <= bin2_q.channel == base2_q + LastInChunk;
      addr_low3_q <= GainAddrWidth'(bin2_q.channel);
      addr_high3_q <= GainAddrWidth'(bin2_q.channel) + GainAddrWidth'(BankDepth);
    end
  end

  // Carry the channel while the compare runs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
      bin4_q <= '0;
      chunk4_q <= '0;
      first4_q <= 1'b0;
      last4_q <= 1'b0;
      addr_low4_q <= '0;
      addr_high4_q <= '0;
    end else begin
      valid4_q <= valid3_q;
      bin4_q <= bin3_q;
      chunk4_q <= chunk3_q;
      first4_q <= first3_q;
      last4_q <= last3_q;
      addr_low4_q <= addr_low3_q;
      addr_high4_q <= addr_high3_q;
    end
  end

  // Pick the settings in force for the frame
  assign settings4 = switched4 ? pair4.next : pair4.current;

  // Mark chunks, two frames per chunk at N = 256
  always_comb begin
    marks4.log2n = settings4.log2n;
    marks4.fmt = settings4.out_fmt;
    marks4.epoch = settings4.epoch;
    marks4.channel = bin4_q.channel;
    marks4.flags = bin4_q.flags;
    marks4.frame_index = bin4_q.frame_index;
    if (settings4.log2n == log2n_t'(Log2NMin)) begin
      marks4.chunk_index = bin4_q.frame_index & ~index_t'(1 << Log2NMin);
      marks4.chunk_first = bin4_q.channel == '0 && !bin4_q.frame_index[Log2NMin];
      marks4.chunk_last  = bin4_q.channel == LastShortFrame && bin4_q.frame_index[Log2NMin];
    end else begin
      marks4.chunk_index = bin4_q.frame_index | (index_t'(chunk4_q) << $clog2(ChunkSamples));
      marks4.chunk_first = first4_q;
      marks4.chunk_last  = last4_q;
    end
  end

  // Drop bins of a stopped stream, select the gain address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q <= 1'b0;
      marks5_q <= '0;
      data5_q  <= '0;
      addr5_q  <= '0;
    end else begin
      valid5_q <= valid4_q && settings4.enable && ram_init_done;
      marks5_q <= marks4;
      data5_q  <= bin4_q.data;
      addr5_q  <= settings4.gain_bank ? addr_high4_q : addr_low4_q;
    end
  end

  // Wait for the gain read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid6_q <= 1'b0;
      marks6_q <= '0;
      data6_q  <= '0;
      valid7_q <= 1'b0;
      marks7_q <= '0;
      data7_q  <= '0;
    end else begin
      valid6_q <= valid5_q;
      marks6_q <= marks5_q;
      data6_q  <= data5_q;
      valid7_q <= valid6_q;
      marks7_q <= marks6_q;
      data7_q  <= data6_q;
    end
  end

  // A double-bit error flags the rest of its frame from the failing channel on
  assign ecc_hit7 = valid7_q && ram_err.ded;
  assign gain7 = ram_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_sticky_q <= 1'b0;
      ecc_frame_q  <= '0;
    end else if (valid7_q) begin
      if (ecc_hit7) begin
        ecc_sticky_q <= 1'b1;
        ecc_frame_q  <= marks7_q.frame_index;
      end else if (marks7_q.channel == '0) begin
        ecc_sticky_q <= 1'b0;
      end
    end
  end

  // Multiply the four partial products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid8_q <= 1'b0;
      marks8_q <= '0;
      products8_q <= '0;
    end else begin
      valid8_q <= valid7_q;
      marks8_q <= marks7_q;
      marks8_q.flags.ecc <= marks7_q.flags.ecc || ecc_hit7 ||
          (ecc_sticky_q && marks7_q.channel != '0 && ecc_frame_q == marks7_q.frame_index);
      products8_q.re_re <= ProductWidth'(data7_q.re) * ProductWidth'(gain7.re);
      products8_q.im_im <= ProductWidth'(data7_q.im) * ProductWidth'(gain7.im);
      products8_q.re_im <= ProductWidth'(data7_q.re) * ProductWidth'(gain7.im);
      products8_q.im_re <= ProductWidth'(data7_q.im) * ProductWidth'(gain7.re);
    end
  end

  // Sum the complex product
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid9_q  <= 1'b0;
      marks9_q  <= '0;
      sum_re9_q <= '0;
      sum_im9_q <= '0;
    end else begin
      valid9_q  <= valid8_q;
      marks9_q  <= marks8_q;
      sum_re9_q <= SumWidth'(products8_q.re_re) - SumWidth'(products8_q.im_im);
      sum_im9_q <= SumWidth'(products8_q.re_im) + SumWidth'(products8_q.im_re);
    end
  end

  // Add the rounding constants
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid10_q <= 1'b0;
      marks10_q <= '0;
      round8_re10_q <= '0;
      round8_im10_q <= '0;
      round4_re10_q <= '0;
      round4_im10_q <= '0;
    end else begin
      valid10_q <= valid9_q;
      marks10_q <= marks9_q;
      round8_re10_q <= RoundWidth'(sum_re9_q) + RoundWidth'(1 << (GainShift8 - 1));
      round8_im10_q <= RoundWidth'(sum_im9_q) + RoundWidth'(1 << (GainShift8 - 1));
      round4_re10_q <= RoundWidth'(sum_re9_q) + RoundWidth'(1 << (GainShift4 - 1));
      round4_im10_q <= RoundWidth'(sum_im9_q) + RoundWidth'(1 << (GainShift4 - 1));
    end
  end

  // Saturate symmetrically
  assign level8_re = Level8Width'(round8_re10_q >>> GainShift8);
  assign level8_im = Level8Width'(round8_im10_q >>> GainShift8);
  assign level4_re = Level4Width'(round4_re10_q >>> GainShift4);
  assign level4_im = Level4Width'(round4_im10_q >>> GainShift4);

  assign clip8_re  = level8_re > Limit8 || level8_re < -Limit8;
  assign clip8_im  = level8_im > Limit8 || level8_im < -Limit8;

  always_comb begin
    value8.re = level8_re > Limit8 ? 8'sd127 : level8_re < -Limit8 ? -8'sd127 : 8'(level8_re);
    value8.im = level8_im > Limit8 ? 8'sd127 : level8_im < -Limit8 ? -8'sd127 : 8'(level8_im);
    value4.re = level4_re > Limit4 ? 4'sd7 : level4_re < -Limit4 ? -4'sd7 : 4'(level4_re);
    value4.im = level4_im > Limit4 ? 4'sd7 : level4_im < -Limit4 ? -4'sd7 : 4'(level4_im);
  end

  // Register the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_o <= '0;
      requant_sat_o <= 1'b0;
    end else begin
      out_valid_o <= valid10_q;
      out_o.chunk_index <= marks10_q.chunk_index;
      out_o.log2n <= marks10_q.log2n;
      out_o.fmt <= marks10_q.fmt;
      out_o.epoch <= marks10_q.epoch;
      out_o.chunk_first <= marks10_q.chunk_first;
      out_o.chunk_last <= marks10_q.chunk_last;
      out_o.channel <= marks10_q.channel;
      out_o.flags <= marks10_q.flags;
      out_o.saturated <= clip8_re || clip8_im;
      out_o.c8 <= value8;
      out_o.c4 <= value4;
      requant_sat_o <= valid10_q && (clip8_re || clip8_im);
    end
  end

  // Accept a gain table request for this stream
  assign table_hit = tbl_req_i.req && tbl_req_i.table_id == TblGain && tbl_req_i.streams[Stream];
  assign table_accept = table_hit && !table_busy_q && !table_rsp_q.ack && ram_init_done;

  // Use a cycle without a datapath read
  assign table_issue = table_pending_q && !valid5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_busy_q <= 1'b0;
      table_pending_q <= 1'b0;
      table_write_q <= 1'b0;
      table_in_range_q <= 1'b0;
      table_addr_q <= '0;
      table_wdata_q <= '0;
    end else begin
      if (table_accept) begin
        table_busy_q <= 1'b1;
        table_pending_q <= 1'b1;
        table_write_q <= tbl_req_i.write;
        table_in_range_q <= 32'(tbl_req_i.index) < BankDepth;
        table_addr_q <= GainAddrWidth'(tbl_req_i.index) +
            (tbl_req_i.bank ? GainAddrWidth'(BankDepth) : '0);
        table_wdata_q <= tbl_req_i.wdata;
      end else if (table_issue) begin
        table_pending_q <= 1'b0;
      end
      if (table_rsp_q.ack) begin
        table_busy_q <= 1'b0;
      end
    end
  end

  // Answer writes and out-of-range requests at once, reads after the RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_read_q <= '0;
      table_rsp_q  <= '0;
    end else begin
      table_read_q <= {table_read_q[0], table_issue && !table_write_q && table_in_range_q};
      table_rsp_q  <= '0;
      if (table_issue && (table_write_q || !table_in_range_q)) begin
        table_rsp_q.ack <= 1'b1;
      end else if (table_read_q[1]) begin
        table_rsp_q.ack   <= 1'b1;
        table_rsp_q.ded   <= ram_err.ded;
        table_rsp_q.rdata <= ram_rdata;
      end
    end
  end

  assign tbl_rsp_o = table_rsp_q;

  // Share the RAM port between datapath and table
  assign ram_req = valid5_q || (table_issue && table_in_range_q);
  assign ram_we = !valid5_q && table_write_q;
  assign ram_addr = valid5_q ? addr5_q : table_addr_q;
  assign ram_wdata = table_wdata_q;

  ebc_ram_1p #(
      .DataWidth(32),
      .Depth    (GainDepth),
      .Group    (RamGain),
      .Scrub    (1'b1)
  ) u_gain (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inject_i    (inject_i),
      .init_done_o (ram_init_done),
      .req_i       (ram_req),
      .we_i        (ram_we),
      .addr_i      (ram_addr),
      .wdata_i     (ram_wdata),
      .rvalid_o    (ram_rvalid),
      .rdata_o     (ram_rdata),
      .err_o       (ram_err),
      .scrub_step_i(scrub_step_i)
  );

  assign init_done_o = ram_init_done;
  assign ecc_o = ram_err;

  // Fields this stage does not read
  logic unused_fields;
  assign unused_fields = ^{
    time_i.locked,
    time_i.slot,
    sw_i.cur,
    sw_i.next,
    tbl_req_i.streams,
    marks10_q.frame_index,
    valid4_unused
  };

  `EBC_ASSERT_INIT(bank_fits_index_a, BankDepth <= (1 << ChannelWidth))
  `EBC_ASSERT_KNOWN(out_valid_known_a, out_valid_o, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(ack_known_a, tbl_rsp_o.ack, clk_i, rst_ni)
  `EBC_ASSERT(ack_one_cycle_a, tbl_rsp_o.ack |=> !tbl_rsp_o.ack, clk_i, rst_ni)
  `EBC_ASSERT(idle_response_zero_a, !tbl_rsp_o.ack |-> tbl_rsp_o == '0, clk_i, rst_ni)
  `EBC_ASSERT(gain_read_returns_a, valid7_q |-> ram_rvalid, clk_i, rst_ni)
  `EBC_ASSERT(table_read_returns_a, table_read_q[1] |-> ram_rvalid, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(ram_shared_a, valid7_q && table_read_q[1], clk_i, rst_ni)
  `EBC_ASSERT_NEVER(kept_channel_range_a, in_valid_i && 32'(in_i.channel) >= BankDepth, clk_i,
                    rst_ni)

endmodule
