// Spectrometer tests

class ebc_tb_test_spectrometer;
  localparam bit [15:0] BankSpecCfg = 16'h000C;
  localparam bit [15:0] RegSpecCntBase = 16'h01C0;
  localparam bit [15:0] SpecCntStride = 16'h0008;
  localparam bit [15:0] CntSpecDump = 16'h0000;
  localparam bit [15:0] CntSpecDrop = 16'h0004;

  localparam bit [15:0] RegEccInject = 16'(EBC_ECC_INJECT);
  localparam bit [15:0] RegEccCapture = 16'(EBC_ECC_CAPTURE);
  localparam bit [15:0] RegRamCntBase = 16'h0300;
  localparam bit [15:0] RamCntStride = 16'h0008;
  localparam int unsigned SpecGroup = 10;

  // Dump packets take every other turn of the output, and four streams can dump at once, so an
  // antenna header can wait for up to four of them
  localparam int unsigned LatencySpread = 8 + 4 * (ebc_pkg::SpecBeatsFull + 1);

  string name;
  longint unsigned seed;
  ebc_tb_env envs[$];
  ebc_tb_env env;
  int unsigned num_streams;
  int unsigned max_log2n;

  // Landings of the arms made so far, which a new arm must not share
  longint unsigned landings[$];

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    this.name = name;
    this.seed = seed;
    this.envs = envs;
    this.env = envs[0];
    this.num_streams = num_streams;
    this.max_log2n = max_log2n;
  endfunction

  static task run_named(string name, longint unsigned seed, ebc_tb_env envs[$],
                        int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_spectrometer test;
    test = new(name, seed, envs, num_streams, max_log2n);
    test.body();
  endtask

  task body();
    if (envs.size() != 1 || num_streams != 4) begin
      ebc_tb_log::error($sformatf("%s needs the single-node harness with four streams", name));
      return;
    end
    case (name)
      "top_spectrometer_basic": test_basic();
      "top_spectrometer_length_cut": test_length_cut();
      "top_spectrometer_backpressure": test_backpressure();
      "top_spectrometer_ecc": test_accumulator_ecc();
      default: ebc_tb_log::error($sformatf("no spectrometer test named %s", name));
    endcase
  endtask

  // Reset the node, load the tables and wait for the lock
  task bring_up();
    $assertoff;
    #1;
    env.assert_resets();
    repeat (4) @(posedge env.nif.clk_core);
    $asserton;
    env.sink.armed = 1'b1;
    env.power_on();
    env.bring_up();
  endtask

  // Stream settings with the spectrometer on
  function ebc_pkg::stream_cfg_t spec_cfg(int unsigned stream, int unsigned log2n,
                                          ebc_pkg::out_fmt_e format, int unsigned epoch,
                                          int unsigned frames);
    ebc_pkg::stream_cfg_t cfg;
    cfg = env.stream_cfg(stream, format, epoch);
    cfg = with_length(cfg, log2n);
    cfg.spec_enable = 1'b1;
    cfg.spec_frames = 16'(frames);
    return cfg;
  endfunction

  function ebc_pkg::stream_cfg_t with_length(ebc_pkg::stream_cfg_t cfg, int unsigned log2n);
    cfg.log2n = ebc_pkg::log2n_t'(log2n);
    cfg.fft_scale = '0;
    for (int unsigned k = 0; k < log2n - 4; k++) cfg.fft_scale[13-log2n+k] = 1'b1;
    return cfg;
  endfunction

  // Load gain bank 1 with gains of 1 to 128 times the bring-up level, so that some channels saturate
  task load_loud_gains(bit [3:0] mask);
    bit refused;
    refused = 1'b0;
    for (int s = 0; s < num_streams; s++)
      if (mask[s] && env.cp.commit.gain_table_refused(s, 1'b1)) refused = 1'b1;
    env.cp.write(RegTblSel, 32'(ebc_pkg::TblGain) | (32'(mask) << 4) | (32'd1 << 8));
    env.cp.write(RegTblIndex, 0);
    for (int unsigned c = 0; c < env.gain_channels; c++) begin
      int re;
      int im;
      re = 256 << (c % 8);
      if (re > 32767) re = 32767;
      im = int'((c * 37) % 97) - 48;
      env.cp.write_checked(RegTblData, {16'(im), 16'(re)}, refused, "gain");
      if (refused) continue;
      for (int s = 0; s < num_streams; s++) if (mask[s]) env.model.set_gain(s, 1, c, re, im);
    end
  endtask

  // Write the shadow bank with SPEC_CFG, which the bank writer of the control model leaves out
  task write_settings(int unsigned stream, ebc_pkg::stream_cfg_t cfg);
    bit [15:0] address;
    bit [31:0] value;
    bit [31:0] data;
    bit refused;
    refused = env.cp.commit.shadow_write_refused(stream);
    address = env.cp.bank_base(stream, !env.cp.commit.active[stream]) + BankSpecCfg;
    value   = {15'h0, cfg.spec_enable, cfg.spec_frames};
    env.cp.write_stream(stream, cfg);
    env.cp.write_checked(address, value, refused, "shadow SPEC_CFG");
    if (refused) return;
    env.cp.read(address, data);
    if (data != value)
      ebc_tb_log::error($sformatf(
                        "stream %0d SPEC_CFG reads 0x%08h, written 0x%08h", stream, data, value));
  endtask

  // Arm new settings of one running stream at count at
  task change(int unsigned stream, ebc_pkg::stream_cfg_t cfg, longint unsigned at);
    int unsigned reason;
    env.cp.wait_released(stream);
    write_settings(stream, cfg);
    env.cp.arm(4'(1 << stream), '0, at, reason);
    if (reason != ebc_ref_commit::ReasonOk)
      ebc_tb_log::error($sformatf(
                        "arm of stream %0d at %0d refused with reason %0d", stream, at, reason));
  endtask

  // First landing on the grid that the guard allows and that falls inside an integration
  task landing_inside(longint unsigned grid, longint unsigned base, longint unsigned period,
                      output longint unsigned at);
    env.cp.next_landing(grid, at);
    while ((at - base) % period == 0 || at inside {landings}) at += grid;
    landings.push_back(at);
  endtask

  // Integrations of the settings software wrote, counted from the run list alone
  function void count_integrations(int unsigned stream, output int unsigned total,
                                   output int unsigned shorts);
    ebc_tb_stream_run runs[$];
    runs   = env.cp.runs[stream];
    total  = 0;
    shorts = 0;
    for (int i = 0; i < runs.size(); i++) begin
      ebc_pkg::stream_cfg_t cfg;
      longint unsigned from;
      longint unsigned to;
      longint unsigned period;
      int unsigned frames;
      cfg  = runs[i].cfg;
      from = runs[i].start;
      to   = runs[i].stop;

      // Join the next runs while the length and the spectrometer fields stay
      while (i + 1 < runs.size() && runs[i+1].start == to && runs[i+1].cfg.log2n == cfg.log2n &&
             runs[i+1].cfg.spec_enable == cfg.spec_enable &&
             runs[i+1].cfg.spec_frames == cfg.spec_frames) begin
        i++;
        to = runs[i].stop;
      end
      if (!cfg.spec_enable) continue;
      if (to == '1) begin
        ebc_tb_log::error($sformatf(
                          "stream %0d still runs, its integrations cannot be counted", stream));
        continue;
      end
      frames = ebc_pkg::SpecMinSamples >> cfg.log2n;
      if (cfg.spec_frames > frames) frames = cfg.spec_frames;
      period = longint'(frames) << cfg.log2n;
      total += int'((to - from + period - 1) / period);
      if ((to - from) % period != 0) shorts++;
    end
  endfunction

  // Compare the dumps, the short dumps and both counters with the model and the run list
  task check_spectrometer(int unsigned min_dumps, bit expect_drops);
    longint unsigned value;
    int unsigned total_missing;
    total_missing = 0;
    for (int s = 0; s < num_streams; s++) begin
      ebc_ref_spectrometer model;
      int unsigned total;
      int unsigned shorts;
      model = env.model.streams[s].spectrometer;
      count_integrations(s, total, shorts);
      ebc_tb_log::info($sformatf(
                       "stream %0d: %0d dumps (%0d short) in %0d packets, %0d matched, %0d dropped, %0d saturated channels",
                       s,
                       model.dump_count,
                       model.short_count,
                       model.packet_count,
                       env.scoreboard.spec_matched[s],
                       env.scoreboard.spec_missing[s],
                       model.saturated_channels
                       ));
      if (model.dump_count != total || model.short_count != shorts)
        ebc_tb_log::error($sformatf(
                          "stream %0d: the model ended %0d integrations (%0d short), the settings give %0d (%0d short)",
                          s,
                          model.dump_count,
                          model.short_count,
                          total,
                          shorts
                          ));
      if (total < min_dumps)
        ebc_tb_log::error(
            $sformatf("stream %0d ran %0d integrations, at least %0d needed", s, total, min_dumps));
      if (env.scoreboard.spec_matched[s] == 0)
        ebc_tb_log::error($sformatf("stream %0d: no dump packet matched", s));
      env.cp.read_counter(RegSpecCntBase + SpecCntStride * 16'(s) + CntSpecDump, value);
      env.compare_counter($sformatf("stream %0d CNT_SPEC_DUMP", s), value, model.dump_count);
      env.cp.read_counter(RegSpecCntBase + SpecCntStride * 16'(s) + CntSpecDrop, value);
      env.compare_counter($sformatf("stream %0d CNT_SPEC_DROP", s), value,
                          env.scoreboard.spec_missing[s]);
      total_missing += env.scoreboard.spec_missing[s];
    end
    if (expect_drops && total_missing == 0)
      ebc_tb_log::error("backpressure dropped no dump packet");
    if (env.sink.cut_packets != 0)
      ebc_tb_log::error($sformatf("%0d packets were cut", env.sink.cut_packets));
  endtask

  // Minimum integrations at three lengths, and ten frames in 4+4
  task test_basic();
    int unsigned streams[$];
    longint unsigned start;
    int unsigned lengths[4];
    int unsigned frames[4];
    lengths = '{max_log2n, max_log2n - 1, 8, max_log2n};
    frames  = '{0, 0, 0, 10};
    bring_up();
    load_loud_gains(4'b0101);
    for (int s = 0; s < num_streams; s++) begin
      ebc_pkg::stream_cfg_t cfg;
      cfg = spec_cfg(s, lengths[s], s == 3 ? ebc_pkg::FmtC4 : ebc_pkg::FmtC8, 16'h1100 + s,
                     frames[s]);
      cfg.gain_bank = s % 2 == 0;
      write_settings(s, cfg);
      streams.push_back(s);
    end
    env.cp.start_streams(streams, start);
    ebc_tb_log::info("running four integrations of 8,192 samples");
    env.wait_count(start + 4 * ebc_pkg::SpecMinSamples);
    env.finish(4, LatencySpread);
    check_spectrometer(4, 1'b0);
    for (int s = 0; s < num_streams; s += 2)
      if (env.model.streams[s].spectrometer.saturated_channels == 0)
        ebc_tb_log::error($sformatf("stream %0d saturated no channel with the loud gains", s));
  endtask

  // Integrations cut by a length change each way, a length setting, the enable, and not by an epoch
  task test_length_cut();
    int unsigned streams[$];
    longint unsigned start;
    longint unsigned at[4];
    longint unsigned back;
    ebc_pkg::stream_cfg_t cfg;
    int unsigned total;
    int unsigned shorts;
    bring_up();
    write_settings(0, spec_cfg(0, max_log2n, ebc_pkg::FmtC8, 16'h1200, 12));
    write_settings(1, spec_cfg(1, max_log2n - 1, ebc_pkg::FmtC8, 16'h1201, 20));
    write_settings(2, spec_cfg(2, max_log2n, ebc_pkg::FmtC8, 16'h1202, 9));
    write_settings(3, spec_cfg(3, max_log2n, ebc_pkg::FmtC4, 16'h1203, 11));
    for (int s = 0; s < num_streams; s++) streams.push_back(s);
    env.cp.start_streams(streams, start);

    // Stream 0 goes to 256 points inside its second integration
    env.wait_count(start + 14 * env.nmax());
    landing_inside(env.nmax(), start, 12 * env.nmax(), at[0]);
    cfg = with_length(env.cp.cfg[0], 8);
    cfg.epoch = 16'h1210;
    cfg.model_load = 1'b0;
    ebc_tb_log::info($sformatf("stream 0 changes to 256 points at %0d", at[0]));
    change(0, cfg, at[0]);

    // The other streams land one after the other inside an integration
    cfg = env.cp.cfg[1];
    cfg.spec_frames = 17;
    cfg.epoch = 16'h1211;
    cfg.model_load = 1'b0;
    landing_inside(env.nmax() / 2, start, 20 * env.nmax() / 2, at[1]);
    ebc_tb_log::info($sformatf("stream 1 integrates 17 frames from %0d", at[1]));
    change(1, cfg, at[1]);
    cfg = env.cp.cfg[2];
    cfg.epoch = 16'h1212;
    cfg.model_load = 1'b0;
    landing_inside(env.nmax(), start, 9 * env.nmax(), at[2]);
    ebc_tb_log::info($sformatf("stream 2 changes only its epoch at %0d", at[2]));
    change(2, cfg, at[2]);
    cfg = env.cp.cfg[3];
    cfg.spec_enable = 1'b0;
    cfg.model_load = 1'b0;
    landing_inside(env.nmax(), start, 11 * env.nmax(), at[3]);
    ebc_tb_log::info($sformatf("stream 3 turns its spectrometer off at %0d", at[3]));
    change(3, cfg, at[3]);

    // Stream 0 goes back to the full length inside a 256-point integration
    env.cp.wait_released(0);
    landing_inside(env.nmax(), at[0], ebc_pkg::SpecMinSamples, back);
    cfg = with_length(env.cp.cfg[0], max_log2n);
    cfg.epoch = 16'h1220;
    cfg.model_load = 1'b0;
    ebc_tb_log::info($sformatf("stream 0 changes back to %0d points at %0d", env.nmax(), back));
    change(0, cfg, back);
    env.wait_count(back + 14 * env.nmax());
    env.finish(4, LatencySpread);
    check_spectrometer(2, 1'b0);

    // Check that the stimulus cut what it meant to cut
    count_integrations(0, total, shorts);
    if (shorts < 2)
      ebc_tb_log::error($sformatf(
                        "stream 0 had %0d short integrations, the two changes need 2", shorts));
    count_integrations(1, total, shorts);
    if (shorts < 1) ebc_tb_log::error("stream 1 had no short integration");
    count_integrations(3, total, shorts);
    if (shorts != 1)
      ebc_tb_log::error($sformatf("stream 3 had %0d short integrations, not 1", shorts));
  endtask

  task read_spec_errors(output longint unsigned sec, output longint unsigned ded);
    env.cp.read_counter(RegRamCntBase + RamCntStride * 16'(SpecGroup), sec);
    env.cp.read_counter(RegRamCntBase + RamCntStride * 16'(SpecGroup) + 16'h4, ded);
  endtask

  // Turn the injection into the accumulators on for a number of cycles
  task inject_accumulators(bit double_bit, int unsigned cycles);
    env.cp.write(RegEccInject, (32'd20 << 16) | (32'd3 << 6) | (32'(double_bit) << 5) |
                 (32'(SpecGroup) << 1) | 32'h1);
    repeat (cycles) @(posedge env.nif.clk_core);
    env.cp.write(RegEccInject, 32'h0);
  endtask

  // Single-bit errors are corrected in every dump, double-bit errors restart their words
  task test_accumulator_ecc();
    int unsigned streams[$];
    longint unsigned start;
    longint unsigned now;
    longint unsigned sec;
    longint unsigned ded;
    longint unsigned margin;
    bit [31:0] status;
    bit [31:0] capture;
    // Lengths of 1,024 points at most, and short tables in the full-size build
    if (max_log2n > 10) begin
      env.first_tap = 7;
      env.last_tap = 7;
      env.branches = 2048;
      env.gain_channels = 1024;
    end
    bring_up();
    for (int s = 0; s < num_streams; s++) env.model.streams[s].spectrometer.keep_frames = 1'b1;
    write_settings(0, spec_cfg(0, 10, ebc_pkg::FmtC8, 16'h1400, 8));
    write_settings(1, spec_cfg(1, 8, ebc_pkg::FmtC8, 16'h1401, 0));
    write_settings(2, spec_cfg(2, 9, ebc_pkg::FmtC8, 16'h1402, 20));
    write_settings(3, spec_cfg(3, 10, ebc_pkg::FmtC4, 16'h1403, 10));
    for (int s = 0; s < num_streams; s++) streams.push_back(s);
    env.cp.start_streams(streams, start);
    env.wait_count(start + 8 * 1024 + 2 * ebc_pkg::SpecMinSamples);
    env.cp.write(RegStatus, 32'h0000_0FFF);
    read_spec_errors(sec, ded);
    if (sec != 0 || ded != 0)
      ebc_tb_log::error($sformatf("group 10 counts %0d SEC and %0d DED before any injection", sec,
                                  ded));

    // Single-bit errors on every word written for 20,000 cycles must leave the dumps exact
    ebc_tb_log::info("single-bit errors on every accumulator write for 20000 cycles");
    inject_accumulators(1'b0, 20000);
    env.wait_count(env.tracker.time_base_estimate() + 2 * ebc_pkg::SpecMinSamples);
    read_spec_errors(sec, ded);
    env.cp.read(RegStatus, status);
    env.cp.read(RegEccCapture, capture);
    ebc_tb_log::info($sformatf("group 10 counts %0d SEC and %0d DED", sec, ded));
    if (sec == 0) ebc_tb_log::error("no single-bit error was corrected");
    if (ded != 0) ebc_tb_log::error($sformatf("single-bit errors counted %0d DED", ded));
    if (!status[EBC_STATUS_RAM_SEC_SHIFT] || status[EBC_STATUS_RAM_DED_SHIFT])
      ebc_tb_log::error($sformatf("STATUS reads 0x%08h after single-bit errors", status));
    if (capture[31]) ebc_tb_log::error($sformatf("ECC_CAPTURE reads 0x%08h", capture));
    if (env.scoreboard.damaged_words != 0)
      ebc_tb_log::error("a dump was damaged by single-bit errors");
    env.cp.write(RegRamCntBase + RamCntStride * 16'(SpecGroup), 32'h0);

    // Double-bit errors for 3,000 cycles, a part of one frame of each stream. The accumulators
    // take count c long after T passes it (17,153 samples later at MaxLog2N 13), so the window
    // of damaged integrations reaches back 4 Nmax from T.
    margin = 2 * 1024 + 2 * ebc_pkg::ChunkSamples;
    env.cp.read_time(now);
    for (int s = 0; s < num_streams; s++) begin
      env.model.streams[s].spectrometer.damage_from = now - margin - 4 * env.nmax();
      env.model.streams[s].spectrometer.damage_to = '1;
    end
    ebc_tb_log::info("double-bit errors on every accumulator write for 3000 cycles");
    inject_accumulators(1'b1, 3000);
    env.cp.read_time(now);
    for (int s = 0; s < num_streams; s++) env.model.streams[s].spectrometer.damage_to = now + margin;
    env.wait_count(env.tracker.time_base_estimate() + 3 * ebc_pkg::SpecMinSamples);
    env.finish(4, LatencySpread);
    check_spectrometer(4, 1'b0);

    // Every restarted word must be counted and the capture must name the spectrometer
    read_spec_errors(sec, ded);
    env.cp.read(RegStatus, status);
    env.cp.read(RegEccCapture, capture);
    ebc_tb_log::info($sformatf(
                     "%0d damaged words in %0d dump packets, group 10 counts %0d SEC and %0d DED, ECC_CAPTURE 0x%08h",
                     env.scoreboard.damaged_words,
                     env.scoreboard.spec_damaged.sum(),
                     sec,
                     ded,
                     capture
                     ));
    if (env.scoreboard.damaged_words == 0)
      ebc_tb_log::error("no dump carried a word restarted by a double-bit error");
    if (ded < env.scoreboard.damaged_words)
      ebc_tb_log::error($sformatf(
                        "%0d restarted words but only %0d DED", env.scoreboard.damaged_words, ded));
    if (sec != 0) ebc_tb_log::error($sformatf("double-bit errors counted %0d SEC", sec));
    if (!status[EBC_STATUS_RAM_DED_SHIFT])
      ebc_tb_log::error($sformatf("STATUS reads 0x%08h after double-bit errors", status));
    if (!capture[31] || capture[23:20] != 4'(SpecGroup))
      ebc_tb_log::error($sformatf("ECC_CAPTURE reads 0x%08h, expected group 10", capture));
  endtask

  // Shortest integrations under two long stalls and random backpressure
  task test_backpressure();
    int unsigned streams[$];
    longint unsigned start;
    env.scoreboard.allow_drops = 1'b1;
    bring_up();
    for (int s = 0; s < num_streams; s++) begin
      write_settings(s, spec_cfg(s, s < 2 ? 8 : max_log2n, ebc_pkg::FmtC8, 16'h1300 + s, 0));
      streams.push_back(s);
    end
    env.cp.start_streams(streams, start);
    env.wait_count(start + ebc_pkg::SpecMinSamples);

    // Two integrations end while TREADY is low, more than the dump region holds
    ebc_tb_log::info("holding TREADY low for 32000 cycles");
    env.sink.stall(32000);
    repeat (34000) @(posedge env.nif.clk_core);
    ebc_tb_log::info("random backpressure, 40% of cycles");
    env.sink.low_percent = 40;
    repeat (16000) @(posedge env.nif.clk_core);
    env.sink.low_percent = 0;
    ebc_tb_log::info("holding TREADY low for 16000 cycles");
    env.sink.stall(16000);
    repeat (20000) @(posedge env.nif.clk_core);
    env.finish(2, LatencySpread);
    check_spectrometer(4, 1'b1);
  endtask
endclass
