// Channel stage unit test

module tb_channel;

  import ebc_pkg::*;

  localparam int unsigned MaxLog2N = 10;
  localparam int unsigned MaxLength = 1 << MaxLog2N;
  localparam int unsigned BankDepth = MaxLength * 7 / 8;
  localparam int unsigned Stream = 2;
  localparam int unsigned GainCodeWidth = ebc_secded_pkg::code_width(32);

  // Bins reach the stage this many samples after their frame count. It is
  // set off the stage's own estimate on purpose, as a real FFT would be.
  localparam longint InputLatency = longint'(ResamplerLatency) + 2 * longint'(MaxLength);
  localparam longint FeedLatency = InputLatency + 61;

  // The stage must rebuild the frame count for any real latency this far from
  // InputLatency on either side, because its reference adds a 4,096-sample margin
  localparam longint LatencyWindow = 3900;

  // Reference model written from the channel stage equations
  class channel_model;
    logic       [31:0] gain        [2] [BankDepth];
    bit                corrupt     [2] [BankDepth];
    stream_sw_t        sw;
    chan_t             expected    [$];
    bit                data_known  [$];
    int                saturations;
    longint            ecc_frame;
    int                ecc_from;

    function new();
      ecc_frame = -1;
      ecc_from = 0;
      saturations = 0;
    endfunction

    function automatic longint round_half_up(longint value, int shift);
      return (value + (longint'(1) <<< (shift - 1))) >>> shift;
    endfunction

    function automatic longint clip(longint value, int width, ref bit clipped);
      longint limit;
      limit = (longint'(1) <<< (width - 1)) - 1;
      if (value > limit) begin
        clipped = 1;
        return limit;
      end
      if (value < -limit) begin
        clipped = 1;
        return -limit;
      end
      return value;
    endfunction

    function automatic stream_cfg_t settings_at(longint count);
      if (sw.pending && longint'(sw.at) <= count) begin
        return sw.next;
      end
      return sw.cur;
    endfunction

    // Predict the output of one bin of the frame that starts at frame_count
    function void feed(longint frame_count, int channel, frame_flags_t flags, cplx18_t x);
      stream_cfg_t        cfg;
      chan_t              out;
      int                 length;
      int                 bank;
      logic        [31:0] word;
      longint             g_re;
      longint             g_im;
      longint             z_re;
      longint             z_im;
      bit                 clip8;
      bit                 unused_clip;
      longint             chunk_count;

      cfg = settings_at(frame_count);
      if (!cfg.enable) begin
        return;
      end
      length = 1 << cfg.log2n;
      bank = int'(cfg.gain_bank);
      word = gain[bank][channel];
      g_re = longint'($signed(word[15:0]));
      g_im = longint'($signed(word[31:16]));
      z_re = longint'(x.re) * g_re - longint'(x.im) * g_im;
      z_im = longint'(x.re) * g_im + longint'(x.im) * g_re;

      clip8 = 0;
      unused_clip = 0;
      out.c8.re = 8'(clip(round_half_up(z_re, 18), 8, clip8));
      out.c8.im = 8'(clip(round_half_up(z_im, 18), 8, clip8));
      out.c4.re = 4'(clip(round_half_up(z_re, 22), 4, unused_clip));
      out.c4.im = 4'(clip(round_half_up(z_im, 22), 4, unused_clip));
      out.saturated = clip8;

      // Chunk marks
      if (length == 256) begin
        chunk_count = frame_count - (frame_count % 512);
        out.chunk_first = channel == 0 && (frame_count % 512) == 0;
        out.chunk_last = channel == 223 && (frame_count % 512) != 0;
      end else begin
        chunk_count = frame_count + 512 * (channel / 448);
        out.chunk_first = (channel % 448) == 0;
        out.chunk_last = (channel % 448) == 447;
      end
      out.chunk_index = index_t'(chunk_count % 8192);
      out.log2n = cfg.log2n;
      out.fmt = cfg.out_fmt;
      out.epoch = cfg.epoch;
      out.channel = 13'(channel);

      // A failed gain read flags the rest of its frame
      out.flags = flags;
      if (corrupt[bank][channel] && ecc_frame != frame_count) begin
        ecc_frame = frame_count;
        ecc_from  = channel;
      end
      if (ecc_frame == frame_count && channel >= ecc_from) begin
        out.flags.ecc = 1'b1;
      end

      if (clip8) begin
        saturations++;
      end
      expected.push_back(out);
      data_known.push_back(!corrupt[bank][channel]);
    endfunction
  endclass

  logic         clk;
  logic         rst_n;
  timebase_t    time_base;
  stream_sw_t   sw;
  logic         in_valid;
  bin18_t       in_bin;
  tbl_req_t     tbl_req;
  tbl_rsp_t     tbl_rsp;
  ecc_inject_t  inject;
  logic         init_done;
  ecc_event_t   ecc;
  logic         out_valid;
  chan_t        out;
  logic         requant_sat;

  channel_model model;
  int           phase;
  count_t       count;
  bit           feeding;
  longint       frame_start;
  int           frame_log2n;
  frame_flags_t frame_flags;
  int           bin_scale;
  int           gain_scale_max;
  int           errors;
  int           case_errors;
  longint       feed_latency;
  int           outputs;
  int           epoch_outputs [int];
  int           sat_pulses;
  int           sec_events;
  int           ded_events;
  int           forced_channel;
  cplx18_t      forced_value;
  bit           force_bin;

  initial clk = 1'b0;
  always #8 clk = ~clk;

  ebc_channel #(
      .Stream  (Stream),
      .MaxLog2N(MaxLog2N)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .time_i       (time_base),
      .sw_i         (sw),
      .in_valid_i   (in_valid),
      .in_i         (in_bin),
      .tbl_req_i    (tbl_req),
      .tbl_rsp_o    (tbl_rsp),
      .inject_i     (inject),
      .init_done_o  (init_done),
      .ecc_o        (ecc),
      .out_valid_o  (out_valid),
      .out_o        (out),
      .requant_sat_o(requant_sat)
  );

  // Advance the time base in cycles 0, 2, 4 and 6 of every seven
  initial begin
    phase = 0;
    count = 64'h0000_0312_0400_0000 + 64'($urandom_range(8191, 0));
  end

  always @(posedge clk) begin
    phase <= phase == 6 ? 0 : phase + 1;
    if (phase % 2 == 0) begin
      count <= count + 1;
    end
  end

  assign time_base = '{locked: 1'b1, slot: phase % 2 == 0, count: count};

  function automatic cplx18_t random_bin(int scale);
    cplx18_t value;
    int      limit;
    limit = (1 << scale) - 1;
    value.re = 18'($signed($urandom_range(2 * limit, 0)) - limit);
    value.im = 18'($signed($urandom_range(2 * limit, 0)) - limit);
    return value;
  endfunction

  function automatic int length_at(longint count);
    stream_cfg_t cfg;
    cfg = model.settings_at(count);
    return int'(cfg.log2n);
  endfunction

  // Feed kept channels like the FFT, seven of every eight slots
  always @(posedge clk) begin
    longint offset;
    int     channel;
    in_valid <= 1'b0;
    if (time_base.slot && feeding) begin
      offset = longint'(time_base.count) - feed_latency - frame_start;
      if (offset >= (longint'(1) << frame_log2n)) begin
        frame_start = frame_start + (longint'(1) << frame_log2n);
        frame_log2n = length_at(frame_start);
        frame_flags = frame_flags_t'($urandom_range(15, 0));
        offset = longint'(time_base.count) - feed_latency - frame_start;
      end
      if (offset >= 0 && offset % 8 != 7) begin
        channel = 7 * int'(offset / 8) + int'(offset % 8);
        in_valid <= 1'b1;
        in_bin.frame_index <= index_t'(frame_start % 8192);
        in_bin.channel <= 13'(channel);
        in_bin.flags <= frame_flags;
        if (force_bin && channel == forced_channel) begin
          in_bin.data <= forced_value;
          model.feed(frame_start, channel, frame_flags, forced_value);
        end else begin
          cplx18_t value;
          value = random_bin($urandom_range(bin_scale, 4));
          in_bin.data <= value;
          model.feed(frame_start, channel, frame_flags, value);
        end
      end
    end
  end

  // Compare every output with the model
  always @(posedge clk) begin
    if (!rst_n && (out_valid || requant_sat || tbl_rsp.ack)) begin
      $display("  output during reset");
      case_errors++;
    end
    if (rst_n && out_valid) begin
      chan_t want;
      bit    known;
      chan_t got;
      outputs++;
      if (epoch_outputs.exists(int'(out.epoch))) begin
        epoch_outputs[int'(out.epoch)]++;
      end else begin
        epoch_outputs[int'(out.epoch)] = 1;
      end
      if (model.expected.size() == 0) begin
        if (case_errors < 5) begin
          $display("  unexpected output channel %0d chunk %0d", out.channel, out.chunk_index);
        end
        case_errors++;
      end else begin
        want  = model.expected.pop_front();
        known = model.data_known.pop_front();
        got   = out;
        if (requant_sat && known) begin
          sat_pulses++;
        end
        if (!known) begin
          got.c8 = want.c8;
          got.c4 = want.c4;
          got.saturated = want.saturated;
        end
        if (got !== want) begin
          if (case_errors < 5) begin
            $display("  mismatch at channel %0d: got %h want %h", out.channel, got, want);
          end
          case_errors++;
        end
      end
    end
    if (rst_n && requant_sat && !out_valid) begin
      $display("  saturation pulse without an output");
      case_errors++;
    end
    if (rst_n && ecc.sec) begin
      sec_events++;
    end
    if (rst_n && ecc.ded) begin
      ded_events++;
    end
  end

  // One gain table access, held until acknowledged
  task automatic table_access(input bit write, input bit bank, input int index,
                              input logic [31:0] wdata, output logic [31:0] rdata, output bit ded);
    int       waited;
    tbl_req_t request;
    request = '{
        req: 1'b1,
        write: write,
        table_id: TblGain,
        streams: 4'(1 << Stream),
        bank: bank,
        index: 16'(index),
        wdata: wdata
    };
    tbl_req <= request;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!tbl_rsp.ack && waited < 200);
    if (!tbl_rsp.ack) begin
      $display("  table access timed out");
      case_errors++;
    end
    rdata = tbl_rsp.rdata;
    ded   = tbl_rsp.ded;
    tbl_req <= '0;
    @(posedge clk);
  endtask

  task automatic write_gain(bit bank, int index, logic [31:0] value);
    logic [31:0] unused_rdata;
    bit          unused_ded;
    table_access(1'b1, bank, index, value, unused_rdata, unused_ded);
    model.gain[bank][index] = value;
  endtask

  function automatic logic [31:0] random_gain(int max_scale);
    int          scale;
    int          limit;
    logic [15:0] re;
    logic [15:0] im;
    scale = $urandom_range(max_scale, 1);
    limit = (1 << scale) - 1;
    re = 16'($signed($urandom_range(2 * limit, 0)) - limit);
    im = 16'($signed($urandom_range(2 * limit, 0)) - limit);
    return {im, re};
  endfunction

  task automatic load_bank(bit bank, int max_scale);
    for (int index = 0; index < BankDepth; index++) begin
      write_gain(bank, index, random_gain(max_scale));
    end
  endtask

  // Start feeding at the next frame boundary of the given length
  task automatic feed_frames(int log2n, int frames);
    longint now;
    longint length;
    longint first;
    length = longint'(1) << log2n;
    now = longint'(time_base.count) - feed_latency;
    first = now - (now % length) + length;
    frame_start = first;
    frame_log2n = log2n;
    frame_flags = frame_flags_t'($urandom_range(15, 0));
    feeding = 1'b1;
    wait (longint'(time_base.count) - feed_latency >= first + frames * length);
    @(posedge clk);
    feeding = 1'b0;
    repeat (40) @(posedge clk);
  endtask

  function automatic longint next_boundary(int frames_ahead);
    longint now;
    now = longint'(time_base.count) - feed_latency;
    return now - (now % 8192) + 8192 * frames_ahead;
  endfunction

  task automatic begin_case();
    case_errors = 0;
    outputs = 0;
    epoch_outputs.delete();
    sat_pulses = 0;
    sec_events = 0;
    ded_events = 0;
    model.saturations = 0;
    model.expected.delete();
    model.data_known.delete();
  endtask

  task automatic end_case(string name, bit extra_ok = 1'b1);
    if (model.expected.size() != 0) begin
      $display("  %0d expected outputs never appeared", model.expected.size());
      case_errors++;
    end
    if (sat_pulses != model.saturations) begin
      $display("  %0d saturation pulses, model predicts %0d", sat_pulses, model.saturations);
      case_errors++;
    end
    if (!extra_ok) begin
      case_errors++;
    end
    $display("  %0d outputs, %0d saturated", outputs, sat_pulses);
    if (case_errors == 0) begin
      $display("TEST channel_%s PASS", name);
    end else begin
      $display("TEST channel_%s FAIL", name);
      errors++;
    end
  endtask

  function automatic stream_cfg_t base_cfg(bit enable, int log2n, out_fmt_e fmt, bit bank,
                                           int epoch);
    stream_cfg_t cfg;
    cfg = '0;
    cfg.enable = enable;
    cfg.log2n = log2n_t'(log2n);
    cfg.out_fmt = fmt;
    cfg.gain_bank = bank;
    cfg.epoch = 16'(epoch);
    cfg.fft_scale = 13'h1555;
    return cfg;
  endfunction

  task automatic set_settings(stream_cfg_t cur, bit pending = 1'b0, longint at = 0,
                              stream_cfg_t next = '0);
    sw.cur = cur;
    sw.next = next;
    sw.pending = pending;
    sw.at = count_t'(at);
    model.sw = sw;
  endtask

  // Test cases
  task automatic case_table();
    logic [31:0] rdata;
    bit          ded;
    int          wrong;
    int          waited;
    begin_case();
    $display("case table: write both banks, read back");
    load_bank(1'b0, 15);
    load_bank(1'b1, 15);
    wrong = 0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < BankDepth; index++) begin
        table_access(1'b0, bank[0], index, '0, rdata, ded);
        if (rdata !== model.gain[bank][index] || ded) begin
          wrong++;
        end
      end
    end
    $display("  %0d read-back mismatches", wrong);

    // Out of range index answers zero
    table_access(1'b0, 1'b0, BankDepth, '0, rdata, ded);
    if (rdata !== '0) begin
      wrong++;
    end

    // Requests for another table or another stream get no answer
    tbl_req <= '{
        req: 1'b1,
        write: 1'b0,
        table_id: TblPrototype,
        streams: 4'(1 << Stream),
        bank: 1'b0,
        index: 16'd3,
        wdata: '0
    };
    waited = 0;
    repeat (20) begin
      @(posedge clk);
      waited += int'(tbl_rsp.ack);
    end
    tbl_req.table_id <= TblGain;
    tbl_req.streams  <= 4'b1111 ^ 4'(1 << Stream);
    repeat (20) begin
      @(posedge clk);
      waited += int'(tbl_rsp.ack);
    end
    tbl_req <= '0;
    if (waited != 0) begin
      $display("  %0d answers to foreign requests", waited);
    end
    end_case("table", wrong == 0 && waited == 0);
  endtask

  task automatic case_random(string name, int log2n, out_fmt_e fmt, bit bank, int frames);
    logic [31:0] rdata;
    bit          ded;
    int          wrong;
    begin_case();
    $display("case %s: N = %0d, %s, bank %0d", name, 1 << log2n, fmt == FmtC8 ? "8+8" : "4+4",
             bank);
    set_settings(base_cfg(1'b1, log2n, fmt, bank, 16'h1234 + log2n));
    bin_scale = 17;
    wrong = 0;

    // Read the other bank over the bus while bins flow
    fork
      feed_frames(log2n, frames);
      begin
        repeat (200) @(posedge clk);
        for (int index = 0; index < 300; index++) begin
          table_access(1'b0, !bank, index, '0, rdata, ded);
          if (rdata !== model.gain[!bank][index]) begin
            wrong++;
          end
        end
      end
    join
    end_case(name, wrong == 0);
  endtask

  task automatic case_saturation(out_fmt_e fmt);
    cplx18_t edge_bins[$];
    begin_case();
    $display("case saturation %s: rounding and clipping edges", fmt == FmtC8 ? "8+8" : "4+4");
    set_settings(base_cfg(1'b1, MaxLog2N, fmt, 1'b0, 77));

    // Unity gain (256) on the first channels, then extremes
    for (int index = 0; index < 64; index++) begin
      write_gain(1'b0, index, 32'h0000_0100);
    end
    write_gain(1'b0, 64, 32'h7fff_7fff);
    write_gain(1'b0, 65, 32'h8001_8001);
    write_gain(1'b0, 66, 32'h8001_7fff);
    write_gain(1'b0, 67, 32'h0100_0000);

    // Values just on and around the rounding and clipping points
    edge_bins = '{
        '{re: 18'sd130560, im: -18'sd130560},
        '{re: 18'sd130559, im: -18'sd130561},
        '{re: 18'sd122880, im: -18'sd122880},
        '{re: 18'sd122879, im: -18'sd122881},
        '{re: 18'sd131071, im: -18'sd131071},
        '{re: -18'sd131072, im: -18'sd131072},
        '{re: 18'sd512, im: -18'sd512},
        '{re: 18'sd511, im: -18'sd513},
        '{re: 18'sd0, im: 18'sd0},
        '{re: 18'sd1535, im: -18'sd1536}
    };
    for (int frame = 0; frame < 3; frame++) begin
      for (int pick = 0; pick < edge_bins.size(); pick++) begin
        force_bin = 1'b1;
        forced_value = edge_bins[pick];
        forced_channel = pick * 6 + frame;
        bin_scale = 17;
        feed_frames(MaxLog2N, 1);
      end
    end
    force_bin = 1'b0;
    for (int frame = 0; frame < 2; frame++) begin
      for (int pick = 0; pick < edge_bins.size(); pick++) begin
        force_bin = 1'b1;
        forced_value = edge_bins[pick];
        forced_channel = 64 + pick % 4;
        feed_frames(MaxLog2N, 1);
      end
    end
    force_bin = 1'b0;
    end_case(fmt == FmtC8 ? "saturation_c8" : "saturation_c4", model.saturations > 0);
  endtask

  task automatic case_lengths();
    longint change;
    begin_case();
    $display("case lengths: N = 1024, then 256, then 512, chunk marks and order");
    bin_scale = 12;
    change = next_boundary(2);
    set_settings(base_cfg(1'b1, 10, FmtC8, 1'b0, 5), 1'b1, change, base_cfg(1'b1, 8, FmtC4, 1'b0, 6
                 ));
    frame_start = 0;
    begin
      longint now;
      now = longint'(time_base.count) - feed_latency;
      frame_start = now - (now % 1024) + 1024;
      frame_log2n = length_at(frame_start);
      feeding = 1'b1;
      wait (longint'(time_base.count) - feed_latency >= change + 8192);
    end
    feeding = 1'b0;
    repeat (40) @(posedge clk);
    set_settings(base_cfg(1'b1, 9, FmtC8, 1'b1, 7));
    feed_frames(9, 4);
    end_case("lengths");
  endtask

  task automatic case_length_banks();
    longint first;
    longint second;
    begin_case();
    $display("case length_banks: N = 1024 to 256 and back, gain bank and format switch with it");
    bin_scale = 14;
    load_bank(1'b0, 12);
    load_bank(1'b1, 12);

    // Switch to 256 points, bank 1 and 4+4
    first = next_boundary(2);
    set_settings(base_cfg(1'b1, 10, FmtC8, 1'b0, 21), 1'b1, first, base_cfg(1'b1, 8, FmtC4, 1'b1, 22
                 ));
    begin
      longint now;
      now = longint'(time_base.count) - feed_latency;
      frame_start = now - (now % 1024) + 1024;
      frame_log2n = length_at(frame_start);
      feeding = 1'b1;
      wait (longint'(time_base.count) - feed_latency >= first + 4096);
    end

    // Land it, then switch back to 1,024 points, bank 0 and 8+8
    second = first + 8192;
    set_settings(base_cfg(1'b1, 8, FmtC4, 1'b1, 22), 1'b1, second, base_cfg(1'b1, 10, FmtC8, 1'b0, 23
                 ));
    wait (longint'(time_base.count) - feed_latency >= second + 4096);
    feeding = 1'b0;
    repeat (40) @(posedge clk);
    $display("  %0d, %0d and %0d outputs in epochs 21, 22 and 23", epoch_outputs[21],
             epoch_outputs[22], epoch_outputs[23]);
    end_case("length_banks", epoch_outputs[21] >= 896 && epoch_outputs[22] == 8192 / 256 * 224 &&
             epoch_outputs[23] >= 4 * 896);
  endtask

  task automatic case_start_stop();
    longint start;
    longint stop;
    int     first_channel;
    begin_case();
    $display("case start_stop: stream starts and stops at armed counts");
    bin_scale = 14;
    start = next_boundary(2);
    set_settings(base_cfg(1'b0, 10, FmtC8, 1'b0, 8), 1'b1, start, base_cfg(1'b1, 10, FmtC8, 1'b0, 9
                 ));
    frame_start = 0;
    begin
      longint now;
      now = longint'(time_base.count) - feed_latency;
      frame_start = now - (now % 1024) + 1024;
      frame_log2n = 10;
      feeding = 1'b1;
      wait (longint'(time_base.count) - feed_latency >= start + 4096);
      stop = start + 8192;
      set_settings(base_cfg(1'b1, 10, FmtC8, 1'b0, 9), 1'b1, stop, base_cfg(
                   1'b0, 10, FmtC8, 1'b0, 10));
      wait (longint'(time_base.count) - feed_latency >= stop + 4096);
    end
    feeding = 1'b0;
    repeat (40) @(posedge clk);
    first_channel = outputs;
    end_case("start_stop", outputs == 8 * 896);
  endtask

  task automatic case_ecc();
    logic [31:0] rdata;
    bit          ded_seen;
    bit          sec_seen;
    bit          ok;
    begin_case();
    $display("case ecc: double-bit error in a gain word flags the frame");
    set_settings(base_cfg(1'b1, 10, FmtC8, 1'b0, 11));
    bin_scale = 12;
    load_bank(1'b0, 9);

    // Corrupt one word with two bits and another with one
    inject <= '{enable: 1'b1, group: RamGain, double_bit: 1'b1, bit_a: 10'd3, bit_b: 10'd20};
    write_gain(1'b0, 300, 32'h0123_0456);
    inject <= '{enable: 1'b1, group: RamGain, double_bit: 1'b0, bit_a: 10'd7, bit_b: 10'd0};
    write_gain(1'b0, 500, 32'h0042_0101);
    inject <= '0;
    model.corrupt[0][300] = 1'b1;
    ok = 1'b1;

    table_access(1'b0, 1'b0, 300, '0, rdata, ded_seen);
    table_access(1'b0, 1'b0, 500, '0, rdata, sec_seen);
    if (!ded_seen || sec_seen || rdata !== 32'h0042_0101) begin
      $display("  table read: ded %0d on the double, ded %0d on the single, data %h", ded_seen,
               sec_seen, rdata);
      ok = 1'b0;
    end
    ded_events = 0;
    sec_events = 0;
    feed_frames(10, 3);
    $display("  %0d double-bit and %0d single-bit events", ded_events, sec_events);
    if (ded_events != 3 || sec_events != 3) begin
      ok = 1'b0;
    end
    model.corrupt[0][300] = 1'b0;
    write_gain(1'b0, 300, 32'h0000_0100);
    end_case("ecc", ok);
  endtask

  task automatic case_reset();
    logic [31:0] rdata;
    bit          ded;
    int          nonzero;
    begin_case();
    $display("case reset: core reset in mid-traffic clears the gains");
    set_settings(base_cfg(1'b1, 10, FmtC8, 1'b0, 12));
    bin_scale = 17;
    fork
      feed_frames(10, 3);
      begin
        repeat (2500) @(posedge clk);
        rst_n <= 1'b0;
        feeding = 1'b0;
        repeat (10) @(posedge clk);
        model.expected.delete();
        model.data_known.delete();
        rst_n <= 1'b1;
      end
    join
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < BankDepth; index++) begin
        model.gain[bank][index] = '0;
      end
    end

    // Ask in the first cycle after the clear, then read a sample of both banks
    wait (init_done);
    nonzero = 0;
    for (int index = 0; index < BankDepth; index += 7) begin
      table_access(1'b0, index[0], index, '0, rdata, ded);
      nonzero += int'(rdata != '0 || ded);
    end
    $display("  %0d words not cleared", nonzero);
    write_gain(1'b0, 5, 32'h0040_0100);
    feed_frames(10, 2);
    end_case("reset", nonzero == 0);
  endtask

  task automatic case_latency_edges();
    longint edges[2];
    longint switch_at;
    int     epoch;
    bit     counts_ok;
    begin_case();
    $display("case latency_edges: bins %0d samples early and late, settings switch at a count",
             LatencyWindow);
    bin_scale = 14;
    load_bank(1'b0, 12);
    load_bank(1'b1, 12);
    edges = '{-LatencyWindow, LatencyWindow};
    counts_ok = 1'b1;
    foreach (edges[i]) begin
      longint now;
      feed_latency = InputLatency + edges[i];
      epoch = 40 + 2 * i;

      // Switch bank, format and epoch at a count and feed four frames on each side
      switch_at = next_boundary(2);
      set_settings(base_cfg(1'b1, 10, FmtC8, 1'b0, epoch), 1'b1, switch_at, base_cfg(
                   1'b1, 10, FmtC4, 1'b1, epoch + 1));
      now = longint'(time_base.count) - feed_latency;
      frame_start = switch_at - 4 * 1024;
      if (frame_start < now - (now % 1024) + 1024) begin
        frame_start = now - (now % 1024) + 1024;
      end
      frame_log2n = length_at(frame_start);
      feeding = 1'b1;
      wait (longint'(time_base.count) - feed_latency >= switch_at + 4096);
      feeding = 1'b0;
      repeat (40) @(posedge clk);
      $display("  latency %0d: %0d outputs before the switch, %0d after it", feed_latency,
               epoch_outputs[epoch], epoch_outputs[epoch+1]);
      if (epoch_outputs[epoch] < 896 || epoch_outputs[epoch+1] != 4 * 896) begin
        counts_ok = 1'b0;
      end
    end
    feed_latency = FeedLatency;
    end_case("latency_edges", counts_ok);
  endtask

  `include "tb_case.svh"

  initial begin
    errors = 0;
    feeding = 1'b0;
    feed_latency = FeedLatency;
    force_bin = 1'b0;
    bin_scale = 17;
    in_valid = 1'b0;
    in_bin = '0;
    tbl_req = '0;
    inject = '0;
    sw = '0;
    model = new();
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < BankDepth; index++) begin
        model.gain[bank][index] = '0;
        model.corrupt[bank][index] = 1'b0;
      end
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    @(posedge clk);
    $display("gain RAM cleared, stream %0d, N max %0d", Stream, MaxLength);

    if (case_on("table")) case_table();
    if (case_on("random_c8")) case_random("random_c8", 10, FmtC8, 1'b0, 4);
    if (case_on("random_c4")) case_random("random_c4", 10, FmtC4, 1'b1, 3);
    if (case_on("random_short")) case_random("random_short", 8, FmtC8, 1'b0, 8);
    if (case_on("saturation_c8")) case_saturation(FmtC8);
    if (case_on("saturation_c4")) case_saturation(FmtC4);
    if (case_on("lengths")) case_lengths();
    if (case_on("length_banks")) case_length_banks();
    if (case_on("start_stop")) case_start_stop();
    if (case_on("ecc")) case_ecc();
    if (case_on("reset")) case_reset();
    if (case_on("latency_edges")) case_latency_edges();

    case_check("channel");
    if (errors != 0) begin
      $fatal(1, "channel: %0d cases failed", errors);
    end
    $display("channel: all cases passed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (3_000_000) @(posedge clk);
    $display("TEST channel_watchdog FAIL");
    $fatal(1, "channel: cycle watchdog expired");
  end

endmodule
