// Top-level tests

class ebc_tb_test;
  string name;
  longint unsigned seed;
  int unsigned num_nodes;
  int unsigned num_streams;
  int unsigned max_log2n;
  longint unsigned watchdog_cycles;
  longint unsigned core_period = 16;
  longint unsigned ingest_period = 28;
  bit watchdog_fired = 1'b0;
  ebc_tb_env envs[$];

  function new(string name, longint unsigned seed, int unsigned num_nodes, int unsigned num_streams,
               int unsigned max_log2n);
    this.name = name;
    this.seed = seed;
    this.num_nodes = num_nodes;
    this.num_streams = num_streams;
    this.max_log2n = max_log2n;
    watchdog_cycles = max_log2n > 10 || num_nodes > 1 ? 64'd1_500_000 : 64'd700_000;

    // Two runs, or whole tables loaded through the window
    if (name == "top_reconfig" || name == "top_table_refused" || name.substr(0, 9) == "top_random")
      watchdog_cycles = 64'd1_500_000;

    // The random tests of the full-size build load the whole resampler table, twice with a core reset
    if (name inside {"top_random_d", "top_random_e"}) watchdog_cycles = 64'd4_000_000;

    // Long forms of a test run more steps and raise the watchdog with them
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
  endfunction

  function void add_env(ebc_tb_env env);
    envs.push_back(env);
  endfunction

  function longint unsigned nmax();
    return longint'(1) << max_log2n;
  endfunction

  task run();
    int unsigned max_errors;
    if ($value$plusargs("MAX_ERRORS=%d", max_errors)) ebc_tb_log::max_printed = max_errors;
    ebc_tb_log::info($sformatf(
                     "test %s, seed %0d, %0d node(s), %0d streams, MaxLog2N %0d",
                     name,
                     seed,
                     num_nodes,
                     num_streams,
                     max_log2n
                     ));
    foreach (envs[i]) envs[i].start_processes();
    foreach (envs[i]) begin
      automatic int index = i;
      envs[index].coverage.commit = envs[index].cp.commit;
      fork
        watch_locks(envs[index]);
      join_none
    end
    fork
      body();
      begin
        #(watchdog_cycles * core_period);
        watchdog_fired = 1'b1;
        ebc_tb_log::error($sformatf("watchdog: %0d core cycles passed", watchdog_cycles));
      end
    join_any
    disable fork;
    if (ebc_tb_log::errors == 0) begin
      $display("TEST %s PASS", name);
    end else begin
      $display("%0d errors", ebc_tb_log::errors);
      $display("TEST %s FAIL", name);
    end
  endtask

  // Count each change when the time base passes its landing, and the playout of every lock
  task watch_locks(ebc_tb_env env);
    bit was_locked;
    was_locked = 1'b0;
    forever begin
      @(posedge env.nif.clk_core);
      if (env.tracker.locked && !was_locked) env.coverage.sample_playout(env.tracker.playout);
      was_locked = env.tracker.locked;

      // The estimate can lead T by 12 samples, so wait 16 past the landing
      if (env.tracker.locked && env.coverage.landings.size() > 0 &&
          env.tracker.time_base_estimate() >= 16)
        env.coverage.step_landings(env.tracker.time_base_estimate() - 16);
    end
  endtask

  task body();
    case (name)
      "top_basic", "top_full13": test_basic();
      "top_gap": test_gap();
      "top_delay_cross": test_delay_cross();
      "top_backpressure": test_backpressure();
      "top_counters": test_counters();
      "top_fmt4": test_fmt4();
      "top_ingest_reset": test_ingest_reset();
      "top_core_reset": test_core_reset();
      "top_first_access": test_first_access();
      "top_stale_beat": test_stale_beat();
      "top_reconfig": test_reconfig();
      "top_lengths", "top_lengths_b", "top_lengths_c": test_lengths();
      "top_length_landings": test_length_landings();
      "top_apb_timing": ebc_tb_test_apb::run_apb(name, seed, envs, num_streams, max_log2n);
      "top_arm_past": test_arm_past();
      "top_arm_command": test_arm_command();
      "top_arm_duplicate": test_arm_duplicate();
      "top_arm_reset": test_arm_reset();
      "top_arm_copy": test_arm_copy();
      "top_relock": test_relock();
      "top_interp_cross": test_interp_cross();
      "top_table_refused": test_table_refused();
      "top_random_a", "top_random_b", "top_random_c": test_random();
      "top_random_d", "top_random_e", "top_random_f", "top_random_g":
      ebc_tb_test_random::run_random(this, name, seed, envs, num_streams, max_log2n);
      "ring_basic", "ring_skew_ded_crc", "ring_late", "ring_stopped_member", "ring_link_outage", "ring_nonmember", "ring_five_beams_256", "ring_membership",
          "ring_length_membership", "ring_middle_reset", "ring_six_beams_256",
          "ring_seven_beams_256", "ring_tail_ram_error", "ring_middle_reset_midpacket",
          "ring_outage_five_beams", "ring_unit_carry", "throughput":
      ebc_tb_test_ring::run_named(name, seed, envs, num_streams, max_log2n);
      "ring_random_a", "ring_random_b", "ring_random_c":
      ebc_tb_test_ring_random::run_random(name, seed, envs, num_streams, max_log2n);
      "ring_faults_a", "ring_faults_b", "ring_faults_c":
      ebc_tb_test_ring_faults::run_faults(name, seed, envs, num_streams, max_log2n);
      "ring_random_d": ebc_tb_test_ring_reach::run_reach(name, seed, envs, num_streams, max_log2n);
      "ring_random_e":
      ebc_tb_test_ring_overflow::run_overflow(name, seed, envs, num_streams, max_log2n);
      "ring_random_f": ebc_tb_test_ring_ram::run_ram(name, seed, envs, num_streams, max_log2n);
      "ring_lock_loss":
      ebc_tb_test_ring_lock::run_lock(name, seed, envs, num_streams, max_log2n);
      "ring_relock_unlocked", "ring_relock_catch_up", "ring_first_lock_unlocked":
      ebc_tb_test_ring_relock::run_relock(name, seed, envs, num_streams, max_log2n);
      "ring_late_across_arm", "ring_arrival_instant", "ring_hold_dropped",
          "ring_outage_longest_deadline", "ring_tx_ded":
      ebc_tb_test_ring_rules::run_rules(name, seed, envs, num_streams, max_log2n);
      "top_spectrometer_basic", "top_spectrometer_length_cut", "top_spectrometer_backpressure",
          "top_spectrometer_ecc":
      ebc_tb_test_spectrometer::run_named(name, seed, envs, num_streams, max_log2n);
      "top_scrub": ebc_tb_test_scrub::run_named(name, seed, envs, num_streams, max_log2n);
      "top_stopped_lock": test_stopped_lock();
      "top_arm_release_sweep":
      ebc_tb_test_release::run(this, name, seed, envs, num_streams, max_log2n);
      "top_beam_out_drop":
      ebc_tb_test_beam_drop::run_beam_drop(name, seed, envs, num_streams, max_log2n);
      "top_beam_skip_rate":
      ebc_tb_test_skip_rate::run_skip_rate(name, seed, envs, num_streams, max_log2n);
      "top_output_absorb", "top_output_ready", "top_output_spec_drop", "top_output_mixed",
          "ring_output_ready":
      ebc_tb_test_output::run_output(name, seed, envs, num_streams, max_log2n);
      default: ebc_tb_log::error($sformatf("no test named %s", name));
    endcase
  endtask

  // Frames to run after the start, and chunks per frame
  function int unsigned chunks(int unsigned frames);
    return frames * (nmax() >= 512 ? int'(nmax() / 512) : 1);
  endfunction

  task bring_up_all();
    foreach (envs[i]) begin
      if (name == "top_basic") begin
        envs[i].first_tap = 2;
        envs[i].last_tap  = 5;
      end
      // The whole coefficient table goes to stream 0, the others get the default phases
      if (name == "top_table_refused") begin
        envs[i].whole_tables = 1'b1;
        envs[i].first_tap = 0;
        envs[i].last_tap = 7;
        envs[i].own_phases = 4'b0001;
        envs[i].own_first_phase[0] = 0;
        envs[i].own_last_phase[0] = ebc_pkg::ResamplerPhases - 1;
      end

      // The strong tones must reach a channel with a loaded gain to saturate the requantizer
      if (name == "top_counters") envs[i].all_gains = 1'b1;

      // Phases that each ramp passes through, with a margin for the last frames
      if (name == "top_delay_cross") begin
        envs[i].own_phases = 4'b0111;
        if (envs[i].long_form) begin
          envs[i].own_first_phase = '{740, 820, 900, 0};
          envs[i].own_last_phase  = '{200, 290, 400, 0};
        end else begin
          envs[i].own_first_phase = '{948, 960, 920, 0};
          envs[i].own_last_phase  = '{72, 76, 8, 0};
        end
      end

      // Each stream gets the phases of its own delay in the CI form
      if (name == "top_interp_cross") begin
        if (envs[i].long_form) begin
          envs[i].first_phase = 860;
          envs[i].last_phase  = 160;
        end else begin
          envs[i].own_phases = 4'b1111;
          envs[i].own_first_phase = '{984, 924, 968, 46};
          envs[i].own_last_phase  = '{100, 40, 978, 56};
        end
      end
      if (name.substr(0, 9) == "top_random") begin
        envs[i].first_phase = 64 * int'(seed % 15);
        envs[i].last_phase  = envs[i].first_phase + (envs[i].long_form ? 63 : 31);
      end
      if (max_log2n > 10) begin
        envs[i].first_tap = 7;
        envs[i].last_tap = 7;
        envs[i].branches = 2048;
        envs[i].gain_channels = 1024;
      end
    end
    // Random flops behind a reset synchronizer that powers up low see no falling
    // edge, and only clear on the first clock edge in reset. Checks start once
    // every node has been in reset for a few cycles.
    $assertoff;
    #1;
    foreach (envs[i]) envs[i].assert_resets();
    repeat (4) @(posedge envs[0].nif.clk_core);
    $asserton;
    foreach (envs[i]) envs[i].sink.armed = 1'b1;
    foreach (envs[i]) envs[i].power_on();
    foreach (envs[i]) begin
      automatic int index = i;
      fork
        envs[index].bring_up();
      join_none
    end
    wait fork;
  endtask

  task test_basic();
    ebc_tb_env env;
    longint unsigned start;
    bit [31:0] value;
    int unsigned frames;
    env = envs[0];
    frames = max_log2n > 10 ? 9 : 10;
    bring_up_all();

    // A write with a strobe low is refused and changes nothing
    env.cp.write(RegIrqMask, 32'h0);
    env.cp.write_expect_error(RegIrqMask, 32'hFFFF_FFFF, 4'b0111);
    env.cp.read(RegIrqMask, value);
    if (value != 0)
      ebc_tb_log::error($sformatf("IRQ_MASK reads 0x%08h after a refused write", value));

    env.start_all(ebc_pkg::FmtC8, 16'h0100, start);
    ebc_tb_log::info($sformatf("running %0d frames", frames));
    env.wait_count(start + frames * nmax());
    env.finish(chunks(frames) - 2, 8);
  endtask

  task test_gap();
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned from;
    env = envs[0];
    bring_up_all();
    env.start_all(ebc_pkg::FmtC8, 16'h0200, start);

    // Leave out two packets in the middle of the ninth frame
    from = start + 8 * nmax() + nmax() / 2;
    env.gateway.skip(from, from + 128);
    env.coverage.sample_impairment(0);
    env.coverage.sample_corner(2);
    ebc_tb_log::info($sformatf("gap of counts %0d to %0d", from, from + 127));
    env.wait_count(start + 11 * nmax());
    if (env.tracker.fills_below(from + 128) - env.tracker.fills_below(from) != 128)
      ebc_tb_log::error("the gap did not reach the model as 128 filled slots");

    // Step the gateway latency up by 12 samples and back, which loses 11 or 12 counts
    ebc_tb_log::info("gateway latency steps to 12 samples");
    env.coverage.sample_impairment(1);
    env.gateway.latency = 12;
    env.wait_count(start + 12 * nmax());
    ebc_tb_log::info("gateway latency steps back to 0");
    env.gateway.latency = 0;
    env.wait_count(start + 14 * nmax());
    env.finish(chunks(14) - 2, 8);
  endtask

  task test_delay_cross();
    ebc_tb_env env;
    longint unsigned start;
    ebc_pkg::stream_cfg_t cfg[4];
    int unsigned streams[$];
    env = envs[0];
    bring_up_all();
    for (int s = 0; s < num_streams; s++) cfg[s] = env.stream_cfg(s, ebc_pkg::FmtC8, 16'h0300 + s);

    // Cross an integer sample in the second valid frame, upward and downward. The CI form
    // moves a quarter as fast from a quarter as far, so that it loads fewer phases.
    if (env.long_form) begin
      cfg[0].delay_diff[0] = ebc_pkg::diff_t'(longint'(2.734375 * 2.0 ** 39));
      cfg[0].delay_diff[1] = ebc_pkg::diff_t'(64'sd1 <<< 46);
    end else begin
      cfg[0].delay_diff[0] = ebc_pkg::diff_t'(longint'(2.93359375 * 2.0 ** 39));
      cfg[0].delay_diff[1] = ebc_pkg::diff_t'(64'sd1 <<< 44);
    end
    if (num_streams > 1) begin
      if (env.long_form) begin
        cfg[1].delay_diff[0] = ebc_pkg::diff_t'(longint'(3.265625 * 2.0 ** 39));
        cfg[1].delay_diff[1] = -ebc_pkg::diff_t'(64'sd1 <<< 46);
      end else begin
        cfg[1].delay_diff[0] = ebc_pkg::diff_t'(longint'(3.06640625 * 2.0 ** 39));
        cfg[1].delay_diff[1] = -ebc_pkg::diff_t'(64'sd1 <<< 44);
      end
    end

    // Run into the window edge, where the delay is clamped
    if (num_streams > 2) begin
      cfg[2].delay_diff[0] = ebc_pkg::diff_t'(longint'(127.90625 * 2.0 ** 39));
      cfg[2].delay_diff[1] = ebc_pkg::diff_t'(64'sd1 <<< 46);
      cfg[2].delay_diff[2] = ebc_pkg::diff_t'(64'sd1 <<< 30);
    end
    for (int s = 0; s < num_streams; s++) begin
      env.cp.write_stream(s, cfg[s]);
      streams.push_back(s);
    end
    env.cp.start_streams(streams, start);
    env.wait_count(start + 12 * nmax());
    env.finish(chunks(12) - 2, 8);
  endtask

  task test_backpressure();
    ebc_tb_env env;
    longint unsigned start;
    env = envs[0];
    env.scoreboard.allow_drops = 1'b1;
    bring_up_all();
    env.start_all(ebc_pkg::FmtC8, 16'h0400, start);
    env.wait_matched(4 * num_streams);
    ebc_tb_log::info("holding TREADY low for 24000 cycles");
    env.sink.stall(24000);
    repeat (28000) @(posedge env.nif.clk_core);
    ebc_tb_log::info("random backpressure, 40% of cycles");
    env.sink.low_percent = 40;
    repeat (8000) @(posedge env.nif.clk_core);
    env.sink.stall(3000);
    repeat (6000) @(posedge env.nif.clk_core);
    env.sink.low_percent = 0;
    env.coverage.sample_impairment(4);
    env.coverage.sample_impairment(3);
    env.finish(4, 8);
    if (env.total_missing() > 0) env.coverage.sample_corner(4);
    if (env.total_missing() == 0) ebc_tb_log::error("backpressure caused no dropped packet");
    if (env.sink.cut_packets != 0) ebc_tb_log::error("a packet was cut");
  endtask

  // Counter addresses by stream, RAM group and link
  localparam bit [15:0] RegCntIngestOverflow = 16'h010C;
  localparam bit [15:0] RegCntLossOfLock = 16'h0110;
  localparam bit [15:0] RegCntArmReject = 16'h0114;

  // Cycles an ARM_CMD transfer may hold PREADY low in the arm command test
  localparam int unsigned ArmCommandLimit = 2000;
  localparam bit [15:0] CntBlank = 16'h0014;
  localparam bit [15:0] CntTagMiss = 16'h0018;
  localparam bit [15:0] CntBeamSat = 16'h001C;
  localparam bit [15:0] RegSpecCntBase = 16'h01C0;
  localparam bit [15:0] SpecCntStride = 16'h0008;
  localparam bit [15:0] RegRamCntBase = 16'h0300;
  localparam bit [15:0] RamCntStride = 16'h0008;
  localparam int unsigned NumRamGroups = 11;
  localparam bit [15:0] RegStreamIngestBase = 16'h0380;
  localparam bit [15:0] StreamIngestStride = 16'h0010;
  localparam bit [15:0] RegLinkCntBase = 16'h0400;
  localparam bit [15:0] LinkCntStride = 16'h0040;
  localparam int unsigned LinkCounters = 13;
  localparam int unsigned LinkCycles = 9;

  // Predicted value of every counter, by address
  longint unsigned predicted[bit [15:0]];

  // Fill the predictions: all zero but the events this test injects
  function void predict_counters(ebc_tb_env env, longint unsigned stale, longint unsigned window,
                                 longint unsigned lost_lock);
    predicted.delete();
    predicted[RegCntFilled] = env.tracker.fills_below('1);
    predicted[RegCntStale] = env.tracker.stale;
    predicted[RegCntOutOfWindow] = env.tracker.out_of_window;
    predicted[RegCntIngestOverflow] = 0;
    predicted[RegCntLossOfLock] = lost_lock;
    predicted[RegCntArmReject] = env.cp.arms_refused;
    for (int s = 0; s < num_streams; s++) begin
      bit [15:0] base;
      longint unsigned fills;
      base = RegStreamCntBase + StreamCntStride * 16'(s);
      predicted[base+CntClamp] = env.model.clamp_count[s];
      predicted[base+CntJump] = env.model.jump_count[s];
      predicted[base+CntFftOverflow] = env.model.overflow_frames[s];
      predicted[base+CntRequantSat] = env.model.requant_sat[s];
      predicted[base+CntOutDrop] = env.scoreboard.missing[s];
      predicted[base+CntBlank] = 0;
      predicted[base+CntTagMiss] = 0;
      predicted[base+CntBeamSat] = 0;
      base = RegSpecCntBase + SpecCntStride * 16'(s);
      predicted[base] = 0;
      predicted[base+16'h4] = 0;

      // Ingest events while the stream ran, which covers every injection
      fills = 0;
      if (env.cp.runs[s].size() > 0) begin
        longint unsigned first;
        longint unsigned last;
        first = env.cp.runs[s][0].start;
        last  = env.cp.runs[s][$].stop;
        fills = env.tracker.fills_below(last) - env.tracker.fills_below(first);
      end
      base = RegStreamIngestBase + StreamIngestStride * 16'(s);
      predicted[base] = fills;
      predicted[base+16'h4] = stale;
      predicted[base+16'h8] = window;
    end
    for (int g = 0; g < NumRamGroups; g++) begin
      predicted[RegRamCntBase+RamCntStride*16'(g)] = 0;
      predicted[RegRamCntBase+RamCntStride*16'(g)+16'h4] = 0;
    end
    for (int l = 0; l < 2; l++)
    for (int c = 0; c < LinkCounters; c++)
    if (c != LinkCycles) predicted[RegLinkCntBase+LinkCntStride*16'(l)+16'(4*c)] = 0;
  endfunction

  // Read every predicted counter, or expect zero when cleared is set
  task compare_counters(ebc_tb_env env, bit cleared, string when);
    foreach (predicted[address]) begin
      longint unsigned value;
      env.cp.read_counter(address, value);
      env.compare_counter($sformatf("0x%04h %s", address, when), value,
                          cleared ? 0 : predicted[address]);
    end
  endtask

  // Clear every predicted counter by a write
  task clear_counters(ebc_tb_env env);
    foreach (predicted[address]) env.cp.write(address, 32'h0);
  endtask

  // A write clears CYCLES, which then counts the core cycles up to a read
  task check_link_cycles(ebc_tb_env env, int unsigned gap);
    for (int l = 0; l < 2; l++) begin
      bit [15:0] address;
      longint unsigned cleared_time;
      longint unsigned value;
      longint unsigned cycles;
      address = RegLinkCntBase + LinkCntStride * 16'(l) + 16'(4 * LinkCycles);
      env.cp.write(address, 32'h0);
      cleared_time = $time;
      repeat (gap) @(posedge env.nif.clk_core);
      env.cp.read_counter(address, value);
      cycles = ($time - cleared_time) / core_period;
      ebc_tb_log::info($sformatf("link %0d CYCLES reads %0d over %0d core cycles", l, value, cycles
                       ));
      if (value + 3 < cycles || value > cycles + 1)
        ebc_tb_log::error($sformatf(
                          "link %0d CYCLES reads %0d over %0d core cycles", l, value, cycles));
    end
  endtask

  // An injection that the bookkeeping does not see leaves its counter unchecked
  function void expect_injected(longint unsigned count, string what);
    if (count == 0) ebc_tb_log::error($sformatf("the %s injection produced no event", what));
  endfunction

  // Known events of every counted kind, with every counter read over APB
  task test_counters();
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned at;
    longint unsigned now;
    longint unsigned from;
    longint unsigned stale_start;
    longint unsigned window_start;
    longint unsigned held_start;
    longint unsigned requant_total;
    ebc_pkg::stream_cfg_t cfg[4];
    int unsigned streams[$];
    int unsigned reason;
    int unsigned lost_lock;
    bit [31:0] status;
    bit [31:0] want_status;
    env = envs[0];
    env.scoreboard.allow_drops = 1'b1;

    // Strong tones on streams 0 and 1
    env.signal.amplitude[0] = 110.0;
    env.signal.sigma[0] = 3.0;
    if (num_streams > 1) begin
      env.signal.amplitude[1] = 90.0;
      env.signal.sigma[1] = 3.0;
    end
    bring_up_all();

    // Nothing counted yet but what the lock may have dropped
    stale_start  = env.tracker.stale;
    window_start = env.tracker.out_of_window;
    predict_counters(env, 0, 0, 0);
    compare_counters(env, 1'b0, "after bring-up");
    env.cp.write(RegStatus, 32'h0000_0FFF);

    // Stream 0 unscaled, stream 2 ramped into the window edge
    for (int s = 0; s < num_streams; s++) cfg[s] = env.stream_cfg(s, ebc_pkg::FmtC8, 16'h1400 + s);
    cfg[0].fft_scale = '0;
    if (num_streams > 2) begin
      cfg[2].delay_diff[0] = ebc_pkg::diff_t'(longint'(127.90625 * 2.0 ** 39));
      cfg[2].delay_diff[1] = ebc_pkg::diff_t'(64'sd1 <<< 46);
      cfg[2].delay_diff[2] = ebc_pkg::diff_t'(64'sd1 <<< 30);
    end
    for (int s = 0; s < num_streams; s++) begin
      env.cp.write_stream(s, cfg[s]);
      streams.push_back(s);
    end
    env.cp.start_streams(streams, start);
    held_start = env.gateway.held_total;

    // An arm in the past is refused and counted
    env.cp.read_time(now);
    env.cp.arm(4'b0001, '0, next_multiple(now, 1024) - 2048, reason);
    expect_reason(reason, ebc_ref_commit::ReasonPast, "arm in the past");

    // Leave out 100 counts mid-frame, then 300, which is past the loss-of-lock limit
    from = start + 2 * nmax() + 300;
    env.gateway.skip(from, from + 100);
    ebc_tb_log::info($sformatf("gap of counts %0d to %0d", from, from + 99));
    env.wait_count(from + 600);
    from = env.tracker.time_base_estimate() + 400;
    env.gateway.skip(from, from + 300);
    ebc_tb_log::info($sformatf("gap of counts %0d to %0d", from, from + 299));
    env.wait_count(from + 800);

    // Beats late by the playout plus 20 samples are stale, for about 100 samples
    ebc_tb_log::info($sformatf("gateway latency steps to %0d samples", env.tracker.playout + 20));
    env.gateway.latency = env.tracker.playout + 20;
    env.wait_count(env.tracker.time_base_estimate() + 100);
    env.gateway.latency = 0;
    env.wait_count(env.tracker.time_base_estimate() + 600);

    // Beats 90 samples early leave the head more than 64 above T, for about 80 samples
    ebc_tb_log::info("gateway runs 90 samples early");
    env.gateway.latency = -90;
    env.wait_count(env.tracker.time_base_estimate() + 80);
    env.gateway.latency = 0;
    env.wait_count(env.tracker.time_base_estimate() + 600);

    // Move stream 3 forward by 40 samples with a new segment
    if (num_streams > 3) begin
      ebc_pkg::stream_cfg_t next;
      next = env.cp.cfg[3];
      next.delay_diff[0] = next.delay_diff[0] + ebc_pkg::diff_t'(64'sd40 <<< 39);
      next.model_load = 1'b1;
      next.epoch = next.epoch + 16'h0010;
      env.cp.wait_released(3);
      env.cp.next_landing(nmax(), at);
      env.cp.change_stream(3, next, at, reason);
      expect_reason(reason, ebc_ref_commit::ReasonOk, "segment arm of stream 3");
      env.wait_count(at + 2 * nmax());
    end

    // Hold the output long enough to drop packets
    ebc_tb_log::info("holding TREADY low for 24000 cycles");
    env.sink.stall(24000);
    repeat (28000) @(posedge env.nif.clk_core);
    env.wait_count(env.tracker.time_base_estimate() + 2 * nmax());

    // Stop, drain and compare the stream counters and FILLED
    env.finish(4, 0);

    // The injections must have produced events, or the comparisons prove little
    requant_total = 0;
    for (int s = 0; s < num_streams; s++) requant_total += env.model.requant_sat[s];
    lost_lock = env.tracker.long_fill_runs(ebc_pkg::LossOfLockDefault);
    expect_injected(env.tracker.fills_below('1), "gap");
    expect_injected(lost_lock, "long gap");
    expect_injected(env.tracker.stale - stale_start, "late beat");
    expect_injected(env.tracker.out_of_window - window_start, "early beat");
    expect_injected(env.model.overflow_frames[0], "unscaled tone");
    expect_injected(requant_total, "strong tone");
    if (num_streams > 2) expect_injected(env.model.clamp_count[2], "delay ramp");
    if (num_streams > 3) expect_injected(env.model.jump_count[3], "segment jump");
    expect_injected(env.total_missing(), "output stall");
    if (lost_lock > 0) env.coverage.sample_loss_of_lock(lost_lock);
    ebc_tb_log::info($sformatf(
                     "predicted %0d fills, %0d stale, %0d out of window, %0d loss of lock, %0d requantizer saturations",
                     env.tracker.fills_below(
                         '1
                     ),
                     env.tracker.stale - stale_start,
                     env.tracker.out_of_window - window_start,
                     lost_lock,
                     requant_total
                     ));

    // Overflow is predicted as zero only while the gateway was never held
    if (env.gateway.held_total != held_start)
      ebc_tb_log::error($sformatf(
                        "the gateway was held for %0d cycles, INGEST_OVERFLOW is unknown",
                        env.gateway.held_total - held_start
                        ));

    // Every counter, twice, because a read changes nothing, then cleared by writes
    predict_counters(env, env.tracker.stale - stale_start, env.tracker.out_of_window - window_start,
                     lost_lock);
    compare_counters(env, 1'b0, "at the end");
    compare_counters(env, 1'b0, "on a second read");
    clear_counters(env);
    compare_counters(env, 1'b1, "after a clear");
    check_link_cycles(env, 1000);

    // Sticky status of the events
    env.cp.read(RegStatus, status);
    want_status = EBC_STATUS_LOSS_OF_LOCK_MASK | EBC_STATUS_FFT_OVERFLOW_MASK |
        EBC_STATUS_REQUANT_SAT_MASK | EBC_STATUS_OUT_DROP_MASK | EBC_STATUS_ARM_REJECT_MASK;
    if (num_streams > 2) want_status |= EBC_STATUS_DELAY_CLAMP_MASK;
    if (num_streams > 3) want_status |= EBC_STATUS_DELAY_JUMP_MASK;
    if ((status & 32'h3FF) != want_status)
      ebc_tb_log::error(
          $sformatf("STATUS bits 9:0 read 0x%03h, expected 0x%03h", status & 32'h3FF, want_status));
  endtask

  task test_fmt4();
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned stop;
    longint unsigned restart;
    ebc_pkg::stream_cfg_t cfg;
    int unsigned streams[$];
    env = envs[0];
    bring_up_all();
    env.cp.write_stream(0, env.stream_cfg(0, ebc_pkg::FmtC8, 16'h0501));
    streams.push_back(0);
    for (int s = 1; s < num_streams; s++) begin
      env.cp.write_stream(s, env.stream_cfg(s, ebc_pkg::FmtC4, 16'h0600 + s));
      streams.push_back(s);
    end
    env.cp.start_streams(streams, start);

    // Stop stream 0 and restart it in 4+4 with a new epoch
    env.wait_count(start + 9 * nmax());
    env.cp.stop_stream(0, stop);
    if (stop == '1) begin
      env.finish(chunks(9) - 2, 8);
      return;
    end
    env.wait_count(stop + 64);
    env.cp.poll(RegStreamBase + StreamStatus, StreamIdleMask, 32'h0, 4000, "stream 0 stopped");
    cfg = env.stream_cfg(0, ebc_pkg::FmtC4, 16'h0502);
    env.cp.start_stream(0, cfg, restart);
    if (restart != stop && restart != stop + StartGrid)
      ebc_tb_log::info($sformatf("stream 0 restarts at %0d after stopping at %0d", restart, stop));
    env.wait_count(restart + 9 * nmax());
    env.finish(chunks(9) - 2, 8);
  endtask

  task test_ingest_reset();
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned filled_before;
    longint unsigned filled_after;
    longint unsigned stale_before;
    longint unsigned stale_after;
    longint unsigned window_before;
    longint unsigned window_after;
    longint unsigned estimate;
    longint unsigned resume;
    longint unsigned flush_from;
    int unsigned late_beats;
    bit found;
    env = envs[0];
    bring_up_all();
    env.start_all(ebc_pkg::FmtC8, 16'h0700, start);
    env.wait_count(start + 9 * nmax() + 300);
    env.cp.read_counter(RegCntFilled, filled_before);
    env.cp.read_counter(RegCntStale, stale_before);
    env.cp.read_counter(RegCntOutOfWindow, window_before);

    // Reset the ingest domain alone between clock edges, with traffic on the bus
    #5;
    estimate = env.tracker.time_base_estimate();
    env.tracker.hold = 1'b1;
    env.tracker.hold_from = estimate - env.tracker.guard;
    env.gateway.ingest_generation++;
    env.gateway.node_first = 1'b1;
    env.nif.rst_ingest_n   = 1'b0;
    ebc_tb_log::info($sformatf("ingest reset asserted near count %0d", estimate));
    repeat (200) @(posedge env.nif.clk_ingest);
    env.nif.rst_ingest_n <= 1'b1;
    env.wait_count(estimate + 200 + 3 * env.tracker.playout + 256);
    env.cp.read_counter(RegCntFilled, filled_after);
    env.cp.read_counter(RegCntStale, stale_after);
    env.cp.read_counter(RegCntOutOfWindow, window_after);

    // Resolve the flushed range from the fill count, inside the bound the timing allows
    found = 1'b0;
    late_beats = 0;
    foreach (env.gateway.accepted[i]) begin
      ebc_tb_beat beat;
      beat = env.gateway.accepted[i];
      if (beat.ingest_generation != env.gateway.ingest_generation || beat.tainted) continue;
      if (env.tracker.late(beat) <= longint'(env.tracker.playout - env.tracker.guard)) begin
        resume = beat.count;
        found  = 1'b1;
        break;
      end
      late_beats++;
    end
    if (!found) begin
      ebc_tb_log::error("no beat was taken after the ingest reset");
      env.tracker.hold = 1'b0;
      return;
    end
    flush_from = resume - (filled_after - filled_before);
    ebc_tb_log::info($sformatf(
                     "ingest resumed at count %0d, %0d slots filled, flushed from %0d",
                     resume,
                     filled_after - filled_before,
                     flush_from
                     ));
    if (flush_from + 12 < estimate || flush_from > estimate + 12)
      ebc_tb_log::error($sformatf("flush point %0d is outside %0d +- 12", flush_from, estimate));

    // Beats held through the reset are discarded up to TLAST, and whether they are counted is open
    ebc_tb_log::info($sformatf(
                     "%0d stale or out-of-window drops counted, %0d late beats sent",
                     (stale_after - stale_before) + (window_after - window_before),
                     late_beats
                     ));
    env.tracker.flush_from = flush_from;
    env.tracker.flush_generation = env.gateway.ingest_generation;
    env.tracker.hold = 1'b0;
    env.wait_count(start + 14 * nmax());
    env.finish(chunks(14) - 2, 8);
  endtask

  task test_core_reset();
    ebc_tb_env env;
    longint unsigned start;
    env = envs[0];
    bring_up_all();
    env.start_all(ebc_pkg::FmtC8, 16'h0800, start);
    env.wait_matched(6 * num_streams);
    repeat (700) @(posedge env.nif.clk_core);
    env.scoreboard.step();
    if (env.scoreboard.total_matched() == 0) ebc_tb_log::error("no packet before the core reset");

    // Reset the core alone between clock edges, then start over
    #3;
    env.core_reset_assert();
    repeat (100) @(posedge env.nif.clk_core);
    env.core_reset_release(8);
    env.bring_up();
    env.start_all(ebc_pkg::FmtC8, 16'h0810, start);
    env.wait_count(start + 10 * nmax());
    env.finish(chunks(10) - 2, 8);
  endtask

  task test_first_access();
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned pause;
    longint unsigned stale_before;
    longint unsigned stale_after;
    longint unsigned accepted_before;
    longint unsigned release_cycle;
    bit [31:0] value;
    bit [31:0] read_data;
    bit error;
    env = envs[0];
    bring_up_all();

    // Read and write the playout delay in the first cycle after a core reset
    pause = env.gateway.due() + 16;
    env.gateway.pause_at(pause);
    repeat (200) @(posedge env.nif.clk_core);
    #3;
    env.core_reset_assert();
    repeat (40) @(posedge env.nif.clk_core);
    env.core_reset_release(0);
    env.cp.transfer(1'b0, RegIngestCfg, 32'h0, 4'h0, read_data, error);
    if (error || read_data[5:0] != 6'(ebc_pkg::PlayoutDefault))
      ebc_tb_log::error(
          $sformatf("INGEST_CFG reads 0x%08h (PSLVERR %b) right after reset", read_data, error));
    env.cp.write(RegIngestCfg, {read_data[31:6], 6'd40});
    env.cp.read(RegIngestCfg, value);
    if (value[5:0] != 6'd40) ebc_tb_log::error($sformatf("playout reads back %0d", value[5:0]));
    env.tracker.playout = 40;
    env.gateway.resume_at(env.gateway.due() + 1);
    env.bring_up();
    env.start_all(ebc_pkg::FmtC8, 16'h0900, start);
    env.wait_count(start + 8 * nmax() + 100);

    // Offer a beat in the first ingest cycle after an ingest reset, with the FIFO drained
    pause = env.gateway.due() + 16;
    env.gateway.pause_at(pause);
    env.wait_count(pause + 16);
    env.cp.read_counter(RegCntStale, stale_before);
    #5;
    env.gateway.ingest_generation++;
    env.gateway.node_first = 1'b1;
    env.nif.rst_ingest_n   = 1'b0;
    repeat (100) @(posedge env.nif.clk_ingest);
    env.nif.rst_ingest_n <= 1'b1;
    env.gateway.resume_at(env.gateway.due() + 1);
    accepted_before = env.gateway.accepted_total;
    release_cycle   = env.gateway.cycle;
    while (env.gateway.accepted_total == accepted_before && env.gateway.cycle < release_cycle + 64)
      @(posedge env.nif.clk_ingest);
    if (env.gateway.accepted_total == accepted_before)
      ebc_tb_log::error("no beat accepted within 64 ingest cycles of the ingest reset");
    else
      ebc_tb_log::info($sformatf(
                       "first beat after the ingest reset accepted after %0d cycles",
                       env.gateway.cycle - release_cycle
                       ));
    env.wait_count(start + 14 * nmax());
    env.cp.read_counter(RegCntStale, stale_after);
    if (stale_after != stale_before)
      ebc_tb_log::error($sformatf(
                        "%0d stale beats after a clean ingest reset", stale_after - stale_before));
    env.finish(chunks(14) - 2, 8);
  endtask

  task test_stale_beat();
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned pause;
    longint unsigned filled_before;
    longint unsigned filled_after;
    env = envs[0];
    bring_up_all();

    // Hold a first beat on the bus for 40 sample periods of core reset
    pause = env.gateway.due() + 16;
    env.gateway.pause_at(pause);
    repeat (100) @(posedge env.nif.clk_core);
    #3;
    env.core_reset_assert();
    @(posedge env.nif.clk_ingest);
    env.gateway.resume_at(env.gateway.due() + 1);
    repeat (40) @(posedge env.nif.clk_ingest);
    env.core_reset_release(8);
    env.bring_up();
    ebc_tb_log::info($sformatf("first beat held for %0d ingest cycles", env.gateway.longest_hold));
    if (env.gateway.longest_hold > 0) env.coverage.sample_impairment(2);
    env.start_all(ebc_pkg::FmtC8, 16'h0A00, start);

    // No slot is filled once the stream runs
    env.wait_count(start + nmax());
    env.cp.read_counter(RegCntFilled, filled_before);
    env.wait_count(start + 10 * nmax());
    env.cp.read_counter(RegCntFilled, filled_after);
    if (filled_after != filled_before)
      ebc_tb_log::error($sformatf("%0d slots filled in steady state", filled_after - filled_before
                        ));
    env.finish(chunks(10) - 2, 8);
  endtask

  function longint unsigned landing_grid(int unsigned old_log2n, int unsigned new_log2n);
    return ebc_tb_cp::landing_grid(old_log2n, new_log2n);
  endfunction

  function void expect_reason(int unsigned seen, int unsigned expected, string what);
    if (seen != expected)
      ebc_tb_log::error($sformatf("%s: reason %0d, expected %0d", what, seen, expected));
  endfunction

  // First packet of a stream at or after a count with the given length, and the first valid one
  function void find_new_mode(ebc_tb_env env, int unsigned stream, longint unsigned at,
                              int unsigned log2n, output longint unsigned first,
                              output longint unsigned first_valid);
    first = '1;
    first_valid = '1;
    foreach (env.kept[key]) begin
      ebc_ref_packet packet;
      packet = env.kept[key];
      if (packet.stream != stream || packet.timestamp < at || packet.log2n != log2n) continue;
      if (packet.timestamp < first) first = packet.timestamp;
      if (packet.flags == 0 && packet.timestamp < first_valid) first_valid = packet.timestamp;
    end
  endfunction

  // A change lands at its count, the other streams match a run without it
  task test_reconfig();
    ebc_tb_env env;
    longint unsigned start_a;
    longint unsigned start_b;
    longint unsigned at;
    longint unsigned end_a;
    longint unsigned shift;
    longint unsigned first;
    longint unsigned first_valid;
    ebc_pkg::stream_cfg_t cfg;
    ebc_ref_packet kept_a[longint unsigned];
    int unsigned compared[4];
    int unsigned changed;
    int unsigned reason;
    env = envs[0];
    changed = num_streams > 1 ? 1 : 0;
    bring_up_all();
    env.keep_packets = 1'b1;

    // Run with the change: length to 256, 4+4 and a new epoch, model left running
    env.start_all(ebc_pkg::FmtC8, 16'h0C00, start_a);
    cfg = env.cp.cfg[changed];
    cfg.log2n = 4'd8;
    cfg.out_fmt = ebc_pkg::FmtC4;
    cfg.epoch = 16'h0C80;
    cfg.model_load = 1'b0;
    at = start_a + 10 * nmax();
    env.cp.change_stream(changed, cfg, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "change arm");
    end_a = at + 10 * nmax();
    env.wait_count(end_a);
    env.finish(chunks(16), 8);

    // The switch is exact and the new mode is valid within nine of its frames
    find_new_mode(env, changed, at, 8, first, first_valid);
    if (first != at)
      ebc_tb_log::error($sformatf("first 256-point chunk at %0d, armed at %0d", first, at));
    if (first_valid == '1 || first_valid >= at + 9 * 256)
      ebc_tb_log::error($sformatf(
                        "first valid 256-point chunk at %0d, armed at %0d", first_valid, at));
    else
      ebc_tb_log::info($sformatf(
                       "change at %0d, first valid new-mode chunk at %0d (%0d frames)",
                       at,
                       first_valid,
                       (first_valid - at) / 256
                       ));
    foreach (env.kept[key]) kept_a[key] = env.kept[key];
    env.kept.delete();

    // Same run without the change, shifted by a whole number of frames
    env.core_reset(100);
    env.bring_up();
    for (int s = 0; s < num_streams; s++)
      env.cp.write_stream(s, env.stream_cfg(s, ebc_pkg::FmtC8, 16'h0C00 + s));
    begin
      int unsigned streams[$];
      for (int s = 0; s < num_streams; s++) streams.push_back(s);
      env.cp.start_streams(streams, start_b);
    end
    shift = start_b - start_a;
    env.signal.offset = shift;
    ebc_tb_log::info($sformatf("second run starts at %0d, shifted by %0d", start_b, shift));
    env.wait_count(end_a + shift);
    env.finish(chunks(16), 8);

    // Every packet of the other streams must be identical apart from its timestamp
    for (int s = 0; s < 4; s++) compared[s] = 0;
    foreach (kept_a[key]) begin
      ebc_ref_packet a;
      ebc_ref_packet b;
      ebc_pkg::out_hdr_t header;
      longint unsigned key_b;
      a = kept_a[key];
      if (a.stream == changed || a.timestamp >= end_a) continue;
      key_b = ebc_tb_env::packet_key(a.stream, a.timestamp + shift);
      if (!env.kept.exists(key_b)) begin
        ebc_tb_log::error(
            $sformatf("stream %0d chunk %0d has no partner in the second run", a.stream, a.timestamp
            ));
        continue;
      end
      b = env.kept[key_b];
      header = b.beats[0];
      header.timestamp = a.timestamp;
      if (a.beats.size() != b.beats.size() || bit'(header != a.beats[0])) begin
        ebc_tb_log::error(
            $sformatf("stream %0d chunk %0d header differs between the runs", a.stream, a.timestamp
            ));
        continue;
      end
      for (int i = 1; i < a.beats.size(); i++) begin
        if (a.beats[i] != b.beats[i]) begin
          ebc_tb_log::error(
              $sformatf(
              "stream %0d chunk %0d beat %0d differs between the runs", a.stream, a.timestamp, i));
          break;
        end
      end
      compared[a.stream]++;
    end
    for (int s = 0; s < num_streams; s++) begin
      if (s == changed) continue;
      ebc_tb_log::info($sformatf("stream %0d: %0d chunks compared between the runs", s, compared[s]
                       ));
      if (compared[s] < chunks(16))
        ebc_tb_log::error($sformatf("stream %0d: only %0d chunks compared", s, compared[s]));
    end
  endtask

  // Every length, with changes between the extremes in both directions
  task test_lengths();
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned at;
    int unsigned first_length[4];
    int unsigned second_length[4];
    int unsigned streams[$];
    int unsigned reason;
    env = envs[0];
    first_length = '{8, 13, 9, 11};
    second_length = '{13, 8, 12, 10};

    // Changes upward by one length, which the CI seeds of the random tests do not all reach
    if (name == "top_lengths_b") begin
      first_length  = '{11, 12, 8, 9};
      second_length = '{12, 13, 10, 8};
    end

    // Start from 1,024 and 4,096 points for the pairs that take second arms
    if (name == "top_lengths_c") begin
      first_length  = '{10, 12, 12, 10};
      second_length = '{11, 8, 10, 13};
    end
    bring_up_all();
    for (int s = 0; s < num_streams; s++) begin
      ebc_pkg::stream_cfg_t cfg;
      cfg = env.stream_cfg(s, s == 1 ? ebc_pkg::FmtC4 : ebc_pkg::FmtC8, 16'h0D00 + s);
      cfg.log2n = ebc_pkg::log2n_t'(first_length[s] > max_log2n ? max_log2n : first_length[s]);
      env.cp.write_stream(s, cfg);
      streams.push_back(s);
    end
    env.cp.start_streams(streams, start);

    // One arm per stream, on counts one chunk grid apart
    at = '0;
    for (int s = 0; s < num_streams; s++) begin
      ebc_pkg::stream_cfg_t cfg;
      cfg = env.cp.cfg[s];
      cfg.log2n = ebc_pkg::log2n_t'(second_length[s] > max_log2n ? max_log2n : second_length[s]);
      cfg.out_fmt = s % 2 == 0 ? ebc_pkg::FmtC4 : ebc_pkg::FmtC8;
      cfg.epoch = cfg.epoch + 16'h0010;
      cfg.model_load = 1'b0;
      env.cp.wait_released(s);
      if (at == 0) env.cp.next_landing(8192, at);
      else at += 8192;
      env.cp.change_stream(s, cfg, at, reason);
      expect_reason(reason, ebc_ref_commit::ReasonOk, $sformatf("length arm of stream %0d", s));
    end
    if (env.long_form && max_log2n == 13 && name == "top_lengths") walk_lengths(env, at);
    if (max_log2n == 13 && name == "top_lengths_c") walk_rest(env, at);
    env.wait_count(at + 3 * 8192);
    env.finish(4, 8);
  endtask

  // Walk the four streams through every ordered pair of lengths, one arm per stream a round.
  // With the starts from the reset length and the arms above, the walks take every pair.
  task walk_lengths(ebc_tb_env env, inout longint unsigned at);
    int unsigned walk[4][8];
    int unsigned reason;
    walk[0] = '{12, 11, 9, 10, 10, 12, 13, 9};
    walk[1] = '{10, 11, 8, 8, 12, 10, 8, 10};
    walk[2] = '{12, 9, 9, 11, 12, 8, 9, 13};
    walk[3] = '{13, 10, 9, 8, 11, 11, 13, 9};
    for (int round = 0; round < 8; round++) begin
      ebc_tb_log::info($sformatf("length walk, round %0d of 8", round + 1));
      at = '0;
      for (int s = 0; s < num_streams; s++) begin
        ebc_pkg::stream_cfg_t cfg;
        env.cp.wait_released(s);
        cfg = env.cp.cfg[s];
        cfg.log2n = ebc_pkg::log2n_t'(walk[s][round]);
        cfg.out_fmt = (round + s) % 2 == 0 ? ebc_pkg::FmtC4 : ebc_pkg::FmtC8;
        cfg.epoch = cfg.epoch + 16'h0010;
        cfg.model_load = 1'b0;
        if (at == 0) env.cp.next_landing(8192, at);
        else at += 8192;
        env.cp.change_stream(s, cfg, at, reason);
        expect_reason(reason, ebc_ref_commit::ReasonOk, $sformatf("walk arm of stream %0d", s));
      end
    end
  endtask

  // Five more arms of every stream, which with the first arms take the 13 pairs that top_lengths
  // and top_lengths_b leave to second arms, 256 to 512 and 1,024 to 4,096 points, and the changes
  // from 8,192 points to 512, 1,024, 2,048 and 4,096 points
  task walk_rest(ebc_tb_env env, inout longint unsigned at);
    int unsigned walk[4][5];
    int unsigned reason;
    walk[0] = '{8, 12, 9, 13, 9};
    walk[1] = '{11, 9, 11, 13, 10};
    walk[2] = '{12, 11, 13, 12, 10};
    walk[3] = '{8, 9, 13, 11, 12};
    for (int round = 0; round < 5; round++) begin
      ebc_tb_log::info($sformatf("length walk, round %0d of 5", round + 1));
      at = '0;
      for (int s = 0; s < num_streams; s++) begin
        ebc_pkg::stream_cfg_t cfg;
        env.cp.wait_released(s);
        cfg = env.cp.cfg[s];
        cfg.log2n = ebc_pkg::log2n_t'(walk[s][round]);
        cfg.out_fmt = (round + s) % 2 == 0 ? ebc_pkg::FmtC4 : ebc_pkg::FmtC8;
        cfg.epoch = cfg.epoch + 16'h0010;
        cfg.model_load = 1'b0;
        if (at == 0) env.cp.next_landing(8192, at);
        else at += 8192;
        env.cp.change_stream(s, cfg, at, reason);
        expect_reason(reason, ebc_ref_commit::ReasonOk, $sformatf("walk arm of stream %0d", s));
      end
    end
  endtask

  // Settings of a running stream for its next arm, with a new length and epoch
  function ebc_pkg::stream_cfg_t next_cfg(ebc_tb_env env, int unsigned stream, int unsigned log2n,
                                          int unsigned epoch);
    ebc_pkg::stream_cfg_t cfg;
    cfg = env.cp.cfg[stream];
    cfg.log2n = ebc_pkg::log2n_t'(log2n);
    cfg.fft_scale = '0;
    for (int unsigned k = 0; k < log2n - 4; k++) cfg.fft_scale[13-log2n+k] = 1'b1;
    cfg.epoch = 16'(epoch);
    cfg.model_load = 1'b0;
    return cfg;
  endfunction

  // Check at the ports that the chunk at a landing carries the new settings and the chunk
  // before it the old ones
  function void check_landing(ebc_tb_env env, int unsigned stream, longint unsigned at,
                              ebc_pkg::stream_cfg_t old_cfg, ebc_pkg::stream_cfg_t new_cfg);
    ebc_ref_packet old_chunk;
    ebc_ref_packet new_chunk;
    longint unsigned before_key;
    longint unsigned after_key;
    before_key = ebc_tb_env::packet_key(stream, at - ebc_pkg::ChunkSamples);
    after_key  = ebc_tb_env::packet_key(stream, at);
    if (!env.kept.exists(before_key) || !env.kept.exists(after_key)) begin
      ebc_tb_log::error($sformatf("stream %0d: the chunks at %0d and %0d did not both leave",
                                  stream, at - ebc_pkg::ChunkSamples, at));
      return;
    end
    old_chunk = env.kept[before_key];
    new_chunk = env.kept[after_key];
    if (old_chunk.epoch != int'(old_cfg.epoch) || old_chunk.log2n != int'(old_cfg.log2n))
      ebc_tb_log::error($sformatf(
                        "stream %0d chunk %0d before the landing has epoch 0x%04h log2n %0d, expected 0x%04h and %0d",
                        stream, old_chunk.timestamp, old_chunk.epoch, old_chunk.log2n, old_cfg.epoch,
                        old_cfg.log2n));
    if (new_chunk.epoch != int'(new_cfg.epoch) || new_chunk.log2n != int'(new_cfg.log2n))
      ebc_tb_log::error($sformatf(
                        "stream %0d chunk %0d at the landing has epoch 0x%04h log2n %0d, expected 0x%04h and %0d",
                        stream, new_chunk.timestamp, new_chunk.epoch, new_chunk.log2n, new_cfg.epoch,
                        new_cfg.log2n));
  endfunction

  // One arm changes the length or the FFT schedule of all four streams at a count that is
  // not a multiple of 2,048, then four arms land on four consecutive chunks
  task test_length_landings();
    int unsigned start_lengths[4];
    int unsigned one_arm_lengths[4];
    int unsigned chunk_lengths[4];
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned at;
    longint unsigned chunk_at[4];
    ebc_pkg::stream_cfg_t old_cfg[4];
    ebc_pkg::stream_cfg_t new_cfg[4];
    ebc_pkg::stream_cfg_t chunk_before[4];
    ebc_pkg::stream_cfg_t chunk_after[4];
    int unsigned streams[$];
    int unsigned reason;
    env = envs[0];
    start_lengths = '{8, 9, 10, 8};
    one_arm_lengths = '{10, 8, 9, 8};
    chunk_lengths = '{9, 9, 8, 9};
    if (num_streams != 4 || max_log2n != 10) begin
      ebc_tb_log::error($sformatf("%s needs four streams and MaxLog2N 10", name));
      return;
    end
    env.keep_packets = 1'b1;
    bring_up_all();
    for (int s = 0; s < num_streams; s++) begin
      ebc_pkg::stream_cfg_t cfg;
      cfg = env.stream_cfg(s, s == 1 ? ebc_pkg::FmtC4 : ebc_pkg::FmtC8, 16'h1F00);
      cfg.log2n = ebc_pkg::log2n_t'(start_lengths[s]);
      cfg.fft_scale = '0;
      for (int unsigned k = 0; k < start_lengths[s] - 4; k++)
        cfg.fft_scale[13-start_lengths[s]+k] = 1'b1;
      env.cp.write_stream(s, cfg);
      streams.push_back(s);
    end
    env.cp.start_streams(streams, start);

    // Streams 2 and 3 keep one scaling stage less new_cfg the landing, stream 3 at its length
    for (int s = 0; s < num_streams; s++) begin
      env.cp.wait_released(s);
      old_cfg[s] = env.cp.cfg[s];
      new_cfg[s]  = next_cfg(env, s, one_arm_lengths[s], 16'h1F10);
      if (s >= 2) new_cfg[s].fft_scale[13-one_arm_lengths[s]] = 1'b0;
      env.cp.write_stream(s, new_cfg[s]);
    end
    env.cp.next_landing(1024, at);
    if (at % 2048 == 0) at += 1024;
    env.cp.arm(4'b1111, '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "arm of all four streams");
    ebc_tb_log::info($sformatf("one arm of all four streams lands at %0d", at));

    // Four arms, one a chunk, new_cfg the release of the first
    for (int s = 0; s < num_streams; s++) env.cp.wait_released(s);
    env.cp.next_landing(1024, chunk_at[0]);
    chunk_at[0] += 2048;
    for (int s = 0; s < num_streams; s++) begin
      if (s > 0) chunk_at[s] = chunk_at[s-1] + ebc_pkg::ChunkSamples;
      chunk_before[s] = env.cp.cfg[s];
      chunk_after[s]  = next_cfg(env, s, chunk_lengths[s], 16'h1F20 + s);
      env.cp.change_stream(s, chunk_after[s], chunk_at[s], reason);
      expect_reason(reason, ebc_ref_commit::ReasonOk, $sformatf("chunk arm of stream %0d", s));
    end
    ebc_tb_log::info($sformatf("arms of streams 0 to 3 land at %0d, %0d, %0d and %0d", chunk_at[0],
                               chunk_at[1], chunk_at[2], chunk_at[3]));
    env.wait_count(chunk_at[3] + 10 * nmax());
    for (int s = 0; s < num_streams; s++) begin
      check_landing(env, s, at, old_cfg[s], new_cfg[s]);
      check_landing(env, s, chunk_at[s], chunk_before[s], chunk_after[s]);
    end
    env.finish(chunks(12), 8);
  endtask

  // Arms that must be refused leave everything as it was
  // Lock at the largest playout with every stream stopped, then start one stream
  task test_stopped_lock();
    localparam int unsigned Playout = 48;
    ebc_tb_env env;
    longint unsigned locked_at;
    longint unsigned start;
    longint unsigned first_valid;
    int unsigned streams[$];
    int unsigned valid_chunks;
    bit [31:0] value;
    env = envs[0];
    env.keep_packets = 1'b1;
    if (max_log2n > 10) begin
      env.first_tap = 7;
      env.last_tap = 7;
      env.branches = 2048;
      env.gain_channels = 1024;
    end

    // Hold the gateway until the playout is written
    env.gateway.pause_at(0);
    $assertoff;
    #1;
    env.assert_resets();
    repeat (4) @(posedge env.nif.clk_core);
    $asserton;
    env.sink.armed = 1'b1;
    env.power_on();
    env.cp.poll(RegLock, EBC_LOCK_RAM_READY_MASK, EBC_LOCK_RAM_READY_MASK, 20000, "RAMs ready");
    env.tracker.playout = Playout;
    env.restore_playout();
    env.cp.read(RegIngestCfg, value);
    if (value[5:0] != 6'(Playout))
      ebc_tb_log::error($sformatf("INGEST_CFG.playout reads %0d after a write of %0d", value[5:0],
                                  Playout));
    env.gateway.resume_at(env.gateway.due() + 1);
    env.bring_up();

    // Four ingest-to-channel latencies pass the FFT delay lines (Nmax - 1 samples) eight times
    env.cp.read_time(locked_at);
    ebc_tb_log::info($sformatf("locked with every stream stopped, waiting until count %0d",
                               locked_at + 4 * (ebc_pkg::ResamplerLatency + 2 * nmax())));
    env.wait_count(locked_at + 4 * (ebc_pkg::ResamplerLatency + 2 * nmax()));

    // No packet, no status bit, no arm and no event counted but the node's own
    if (env.sink.beats_total != 0)
      ebc_tb_log::error($sformatf("%0d output beats with every stream stopped",
                                  env.sink.beats_total));
    env.cp.read(RegStatus, value);
    if (value != 0) ebc_tb_log::error($sformatf("STATUS reads 0x%08h with every stream stopped", value));
    env.cp.read(RegLock, value);
    if (value != (EBC_LOCK_LOCKED_MASK | EBC_LOCK_RAM_READY_MASK))
      ebc_tb_log::error($sformatf("LOCK reads 0x%08h with every stream stopped", value));
    env.cp.read(RegArmPending, value);
    if (value != 0) ebc_tb_log::error($sformatf("ARM_PENDING reads 0x%08h with no arm", value));
    env.cp.read(RegArmDraining, value);
    if (value != 0) ebc_tb_log::error($sformatf("ARM_DRAINING reads 0x%08h with no arm", value));
    for (int s = 0; s < num_streams; s++) begin
      env.cp.read(RegStreamBase + StreamStride * 16'(s) + StreamStatus, value);
      if ((value & StreamIdleMask) != 0)
        ebc_tb_log::error($sformatf("stream %0d STREAM_STATUS reads 0x%08h, stopped with no arm",
                                    s, value));
    end
    predict_counters(env, 0, 0, 0);
    compare_counters(env, 1'b0, "with every stream stopped");

    // Start stream 0 and compare up to its first valid frame and past it
    env.cp.write_stream(0, env.stream_cfg(0, ebc_pkg::FmtC8, 16'h0F00));
    streams.push_back(0);
    env.cp.start_streams(streams, start);
    first_valid = start + 7 * nmax();
    env.wait_count(first_valid + 2 * nmax());
    env.finish(0, 0);
    valid_chunks = 0;
    for (longint unsigned t = first_valid; t < first_valid + nmax(); t += ChunkSamples) begin
      longint unsigned key;
      key = ebc_tb_env::packet_key(0, t);
      if (!env.kept.exists(key))
        ebc_tb_log::error($sformatf("chunk %0d of the first valid frame never left", t));
      else if (env.kept[key].flags != 0)
        ebc_tb_log::error($sformatf("chunk %0d of the first valid frame carries flags 0x%02h", t,
                                    env.kept[key].flags));
      else valid_chunks++;
    end
    if (env.scoreboard.matched[0] < chunks(9))
      ebc_tb_log::error($sformatf("stream 0 matched %0d chunks, at least %0d needed",
                                  env.scoreboard.matched[0], chunks(9)));
    ebc_tb_log::info($sformatf("first valid frame at %0d, %0d of its chunks unflagged and matched",
                               first_valid, valid_chunks));
  endtask

  task test_arm_past();
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned now;
    longint unsigned at;
    ebc_pkg::stream_cfg_t cfg;
    bit [31:0] value;
    int unsigned reason;
    env = envs[0];
    bring_up_all();
    env.start_all(ebc_pkg::FmtC8, 16'h0E00, start);
    env.cp.wait_released(0);
    cfg = env.cp.cfg[0];
    cfg.epoch = 16'h0E80;
    cfg.out_fmt = ebc_pkg::FmtC4;
    env.cp.write_stream(0, cfg);
    env.cp.write(RegStatus, EBC_STATUS_ARM_REJECT_MASK);

    // In the past, inside the guard, empty, off the chunk grid, a beam off 8,192
    env.cp.read_time(now);
    env.cp.arm(4'b0001, '0, next_multiple(now, 1024) - 2048, reason);
    expect_reason(reason, ebc_ref_commit::ReasonPast, "arm in the past");
    if (reason == ebc_ref_commit::ReasonPast) env.coverage.sample_corner(3);
    env.cp.read(RegStatus, value);
    if (!value[EBC_STATUS_ARM_REJECT_SHIFT])
      ebc_tb_log::error("STATUS.arm_reject is clear after a refused arm");
    env.cp.read_time(now);
    env.cp.arm(4'b0001, '0, next_multiple(now + 256, 512), reason);
    expect_reason(reason, ebc_ref_commit::ReasonPast, "arm inside the guard");
    env.cp.next_landing(1024, at);
    env.cp.arm('0, '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonTargets, "empty arm");
    env.cp.arm(4'b0001, '0, at + 256, reason);
    expect_reason(reason, ebc_ref_commit::ReasonStreamAlign, "arm off the chunk grid");
    env.cp.arm(4'b0001, '0, at + 512, reason);
    expect_reason(reason, ebc_ref_commit::ReasonStreamAlign, "arm off the 1,024 frame");
    env.cp.arm('0, 10'b1, next_multiple(at, 8192) + 1024, reason);
    expect_reason(reason, ebc_ref_commit::ReasonBeamAlign, "beam arm off 8,192");
    env.cp.read(RegArmPending, value);
    if (value != 0)
      ebc_tb_log::error($sformatf("ARM_PENDING reads 0x%08h after refused arms", value));
    env.cp.check_shadow(0, "after refused arms");

    // A cancel without an arm, an accepted cancel, and one that comes too late
    env.cp.cancel(at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonNoArm, "cancel without an arm");
    env.cp.next_landing(8192, at);
    at += 8192;
    env.cp.arm(4'b0001, '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "arm to cancel");
    env.cp.cancel(at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "cancel");
    env.wait_count(at + 2 * nmax());
    env.cp.check_shadow(0, "after a cancel");
    env.cp.next_landing(1024, at);
    env.cp.arm(4'b0001, '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "arm that lands");
    env.wait_count(at - ebc_ref_commit::CancelMargin + ArmMargin / 2);
    env.cp.cancel(at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonTooLate, "late cancel");
    env.wait_count(at + 10 * nmax());
    env.finish(chunks(12), 8);
    relock_cancels(env);
  endtask

  // ARM_CMD with both arm and cancel set is refused and changes nothing
  task test_arm_command();
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned now;
    longint unsigned at;
    ebc_pkg::stream_cfg_t cfg;
    int unsigned reason;
    bit completed;
    env = envs[0];
    bring_up_all();
    env.start_all(ebc_pkg::FmtC8, 16'h1A00, start);
    env.cp.wait_released(0);

    // Leave a known refusal in ARM_RESULT
    env.cp.read_time(now);
    env.cp.arm(4'b0001, '0, next_multiple(now, 1024) - 2048, reason);
    expect_reason(reason, ebc_ref_commit::ReasonPast, "arm in the past");
    env.cp.write(RegStatus, EBC_STATUS_ARM_REJECT_MASK);

    // Both bits at a count that an arm of stream 0 would take
    cfg = env.cp.cfg[0];
    cfg.epoch = 16'h1A80;
    cfg.out_fmt = ebc_pkg::FmtC4;
    cfg.model_load = 1'b0;
    env.cp.write_stream(0, cfg);
    env.cp.next_landing(1024, at);
    at += 8192;
    arm_and_cancel(env, 4'b0001, at, "with no arm pending", completed);
    if (!completed) return;
    check_unchanged(env, 32'(ebc_ref_commit::ReasonPast), 32'h0, "with no arm pending");
    env.cp.check_shadow(0, "after ARM_CMD with both bits");

    // The count is still free, so the arm of the same settings is taken
    env.cp.arm(4'b0001, '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "arm after the refused command");

    // Both bits at the count of the pending arm must not cancel it
    arm_and_cancel(env, 4'b0001, at, "with the arm pending", completed);
    if (!completed) return;
    check_unchanged(env, 32'(ebc_ref_commit::ReasonOk), 32'h1, "with the arm pending");
    env.wait_count(at + 6 * nmax());
    env.finish(chunks(8), 8);
    predict_counters(env, 0, 0, 0);
    compare_counters(env, 1'b0, "at the end");
  endtask

  // Write ARM_CMD with arm and cancel set under a short limit, and clear completed on a time-out
  task arm_and_cancel(ebc_tb_env env, bit [3:0] streams, longint unsigned at, string when,
                      output bit completed);
    bit [31:0] unused;
    bit error;
    int unsigned limit;
    longint unsigned cycles;
    env.cp.drain_posted();
    env.cp.write(RegArmTargets, {28'h0, streams});
    env.cp.write(RegArmCountLo, at[31:0]);
    env.cp.write(RegArmCountHi, at[63:32]);
    ebc_tb_log::info($sformatf("ARM_CMD 0x3 for streams %b at %0d, %s", streams, at, when));
    limit = env.cp.wait_limit;
    cycles = env.cp.access_cycles;
    env.cp.wait_limit = ArmCommandLimit;
    env.cp.transfer(1'b1, RegArmCmd, 32'h3, 4'hF, unused, error);
    env.cp.wait_limit = limit;
    cycles = env.cp.access_cycles - cycles;
    completed = cycles < ArmCommandLimit + 2;
    if (!completed) begin
      ebc_tb_log::error($sformatf(
                        "ARM_CMD 0x3 %s had PREADY low for %0d cycles, the test stops", when,
                        ArmCommandLimit));
      return;
    end
    ebc_tb_log::info($sformatf("ARM_CMD 0x3 completed after %0d cycles", cycles));
    if (!error) ebc_tb_log::error($sformatf("ARM_CMD 0x3 %s was answered without PSLVERR", when));
  endtask

  // Read what a refused command must leave as it was
  task check_unchanged(ebc_tb_env env, bit [31:0] result, bit [31:0] pending, string when);
    bit [31:0] value;
    longint unsigned rejects;
    env.cp.read(RegArmResult, value);
    if (value != result)
      ebc_tb_log::error($sformatf("ARM_RESULT reads 0x%08h %s, expected 0x%08h", value, when,
                                  result));
    env.cp.read(RegArmPending, value);
    if (value != pending)
      ebc_tb_log::error($sformatf("ARM_PENDING reads 0x%08h %s, expected 0x%08h", value, when,
                                  pending));
    env.cp.read(RegArmDraining, value);
    if (value != 0)
      ebc_tb_log::error($sformatf("ARM_DRAINING reads 0x%08h %s", value, when));
    env.cp.read(RegStatus, value);
    if (value[EBC_STATUS_ARM_REJECT_SHIFT])
      ebc_tb_log::error($sformatf("STATUS.arm_reject is set %s", when));
    env.cp.read_counter(RegCntArmReject, rejects);
    env.compare_counter($sformatf("ARM_REJECT %s", when), rejects, env.cp.arms_refused);
  endtask

  // With every stream stopped, a relock cancels an arm that keeps stream 0 stopped and reports it
  task relock_cancels(ebc_tb_env env);
    ebc_pkg::stream_cfg_t cfg;
    longint unsigned at;
    longint unsigned now;
    bit [31:0] value;
    bit [31:0] unused;
    bit error;
    int unsigned reason;
    for (int s = 0; s < num_streams; s++) env.cp.wait_released(s);
    cfg = env.cp.commit.shadow_cfg(0);
    cfg.enable = 1'b0;
    cfg.epoch = 16'h0EC0;
    env.cp.write_stream(0, cfg);
    env.cp.next_landing(8192, at);
    env.cp.arm(4'b0001, '0, at + 8192, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "arm of a stopped stream");
    env.cp.read_time(now);
    if (env.cp.commit.relock_refused(now)) begin
      ebc_tb_log::error("the model refuses the relock, the case cannot run");
      return;
    end
    env.cp.write(RegStatus, EBC_STATUS_ARM_REJECT_MASK);
    env.cp.transfer(1'b1, RegRelock, 32'h1, 4'hF, unused, error);
    if (error) ebc_tb_log::error("RELOCK write returned PSLVERR with every stream stopped");
    void'(env.cp.commit.relock());
    env.cp.read(RegArmResult, value);
    env.coverage.sample_arm(int'(value[3:0]), value[4]);
    if (value[3:0] != 4'(ebc_ref_commit::ReasonRelock) || !value[4])
      ebc_tb_log::error($sformatf("ARM_RESULT reads 0x%08h after a relock that cancelled an arm",
                                  value));
    env.cp.read(RegArmPending, value);
    if (value != 0) ebc_tb_log::error($sformatf("ARM_PENDING reads 0x%08h after the relock", value));
    env.cp.read(RegStatus, value);
    if (!value[EBC_STATUS_ARM_REJECT_SHIFT])
      ebc_tb_log::error("STATUS.arm_reject is clear after a relock that cancelled an arm");
    ebc_tb_log::info("relock cancelled the pending arm");
  endtask

  // Write RELOCK and check PSLVERR against the commit mirror at T before and after the write.
  // An accepted relock leaves T without meaning, so it is predicted from the first read alone.
  task write_relock(ebc_tb_env env, string what, output bit accepted);
    longint unsigned time_before;
    longint unsigned time_after;
    bit refused;
    bit [31:0] unused;
    bit error;
    env.cp.read_time(time_before);
    env.cp.settle(time_before);
    refused = env.cp.commit.relock_refused(time_before);
    env.cp.transfer(1'b1, RegRelock, 32'h1, 4'hF, unused, error);
    accepted = !error;
    if (error) begin
      env.cp.read_time(time_after);
      env.cp.settle(time_after);
      if (env.cp.commit.relock_refused(time_after) != refused)
        ebc_tb_log::error($sformatf("relock %s: outcome depends on the commit cycle", what));
    end
    if (error != refused)
      ebc_tb_log::error($sformatf(
                        "relock %s %s", what, refused ? "was accepted, it must be refused" :
                                                        "returned PSLVERR"));
    else ebc_tb_log::info($sformatf("relock %s %s", what, error ? "refused" : "accepted"));
  endtask

  // A refused relock changes nothing: no STATUS.arm_reject, the lock and the arms stay
  task expect_relock_refused(ebc_tb_env env, string what);
    bit [31:0] pending_before;
    bit [31:0] value;
    bit accepted;
    env.cp.write(RegStatus, EBC_STATUS_ARM_REJECT_MASK);
    env.cp.read(RegArmPending, pending_before);
    write_relock(env, what, accepted);
    if (accepted) return;
    env.cp.read(RegStatus, value);
    if (value[EBC_STATUS_ARM_REJECT_SHIFT])
      ebc_tb_log::error($sformatf("STATUS.arm_reject is set after a refused relock %s", what));
    env.cp.read(RegLock, value);
    if (!value[EBC_LOCK_LOCKED_SHIFT])
      ebc_tb_log::error($sformatf("LOCK reads 0x%08h after a refused relock %s", value, what));
    env.cp.read(RegArmPending, value);
    if (value != pending_before)
      ebc_tb_log::error($sformatf(
                        "ARM_PENDING reads 0x%08h after a refused relock %s, 0x%08h before",
                        value,
                        what,
                        pending_before
                        ));
  endtask

  // Relocks refused while a stream runs, while a start is pending and while an arm is within
  // 256 samples of its count, then a relock with the streams stopped that cancels three stream
  // arms and a beam arm and moves the playout from 32 to 10 samples, and a restart by new arms
  task test_relock();
    localparam int unsigned NewPlayout = 10;
    localparam int unsigned RelockBeam = 4;
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned at;
    longint unsigned last_before;
    longint unsigned settle_limit;
    longint unsigned cancelled[$];
    ebc_pkg::stream_cfg_t cfg;
    ebc_pkg::cplx8_t zeros[4];
    bit [31:0] value;
    bit [31:0] want;
    bit [3:0] pending_streams;
    bit accepted;
    int unsigned reason;
    int unsigned removed;
    env = envs[0];
    foreach (zeros[i]) zeros[i] = '0;
    bring_up_all();
    env.start_all(ebc_pkg::FmtC8, 16'h1700, start);

    // Stream 1 changes to 4+4 at an armed count, and a relock meanwhile is refused
    at = '0;
    if (num_streams > 1) begin
      env.cp.wait_released(1);
      cfg = env.cp.commit.shadow_cfg(1);
      cfg.out_fmt = ebc_pkg::FmtC4;
      cfg.epoch = 16'h1781;
      env.cp.next_landing(8192, at);
      at += 8192;
      env.cp.change_stream(1, cfg, at, reason);
      expect_reason(reason, ebc_ref_commit::ReasonOk, "format arm of stream 1");
    end
    expect_relock_refused(env, "while the streams run");
    env.wait_count((at > start ? at : start) + 4 * nmax());

    // Stop every stream and wait until the stops have drained
    env.finish(chunks(6), 8);
    for (int s = 0; s < num_streams; s++) env.cp.wait_released(s);

    // A pending start of the last stream refuses the relock, and is then cancelled
    cfg = env.cp.commit.shadow_cfg(num_streams - 1);
    cfg.enable = 1'b1;
    cfg.model_load = 1'b1;
    cfg.epoch = 16'h1792;
    env.cp.write_stream(num_streams - 1, cfg);
    env.cp.next_landing(8192, at);
    at += 8192;
    env.cp.arm(4'(1 << (num_streams - 1)), '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "start arm");
    expect_relock_refused(env, "with a start pending");
    env.cp.cancel(at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "cancel of the start");

    // An arm of a stopped stream 128 samples before its count refuses the relock
    cfg = env.cp.commit.shadow_cfg(0);
    cfg.enable = 1'b0;
    cfg.epoch = 16'h17A0;
    env.cp.write_stream(0, cfg);
    env.cp.next_landing(8192, at);
    env.cp.arm(4'b0001, '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "arm of stopped stream 0");
    env.wait_count(at - 128);
    expect_relock_refused(env, "128 samples before an arm");
    env.cp.wait_released(0);

    // No refused relock is counted
    predict_counters(env, 0, 0, 0);
    compare_counters(env, 1'b0, "after the refused relocks");

    // Arms that keep every stream stopped: an epoch of stream 0, a length and format of the
    // other streams together, and beam 4
    pending_streams = '0;
    cfg = env.cp.commit.shadow_cfg(0);
    cfg.enable = 1'b0;
    cfg.epoch = 16'h17B0;
    env.cp.write_stream(0, cfg);
    env.cp.next_landing(8192, at);
    at += 8192;
    env.cp.arm(4'b0001, '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "epoch arm of stopped stream 0");
    cancelled.push_back(at);
    pending_streams[0] = 1'b1;
    if (num_streams > 1) begin
      for (int s = 1; s < num_streams; s++) begin
        cfg = env.cp.commit.shadow_cfg(s);
        cfg.enable = 1'b0;
        cfg.log2n = ebc_pkg::log2n_t'(s % 2 == 1 ? 9 : 8);
        cfg.out_fmt = ebc_pkg::FmtC4;
        cfg.epoch = 16'h17B0 + 16'(s);
        env.cp.write_stream(s, cfg);
        pending_streams[s] = 1'b1;
      end
      env.cp.arm(pending_streams & 4'b1110, '0, at + 8192, reason);
      expect_reason(reason, ebc_ref_commit::ReasonOk, "length arm of the stopped streams");
      cancelled.push_back(at + 8192);
    end
    env.cp.arm('0, 10'(1 << RelockBeam), at + 2 * 8192, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "beam arm");
    cancelled.push_back(at + 2 * 8192);
    env.cp.read(RegArmPending, value);
    want = 32'(pending_streams) | (32'h1 << (16 + RelockBeam));
    if (value != want)
      ebc_tb_log::error($sformatf("ARM_PENDING reads 0x%08h before the relock, expected 0x%08h",
                                  value, want));

    // Clear the ingest counters and ARM_REJECT, because the tracker starts over at the relock
    env.cp.write(RegCntFilled, 32'h0);
    env.cp.write(RegCntStale, 32'h0);
    env.cp.write(RegCntOutOfWindow, 32'h0);
    env.cp.write(RegCntArmReject, 32'h0);
    for (int s = 0; s < num_streams; s++)
      for (int k = 0; k < 3; k++)
        env.cp.write(RegStreamIngestBase + StreamIngestStride * 16'(s) + 16'(4 * k), 32'h0);
    env.cp.arms_refused = 0;
    env.cp.write(RegStatus, EBC_STATUS_ARM_REJECT_MASK);

    // The new playout takes effect at the next lock
    env.cp.write(RegIngestCfg, (32'(ebc_pkg::LossOfLockDefault) << 16) | 32'(NewPlayout));

    // Relock in the middle of a gateway packet, so that the next packet is the first live start
    while (env.gateway.lowest_future() % 64 < 12 || env.gateway.lowest_future() % 64 > 24)
      @(posedge env.nif.clk_core);
    last_before = env.model.last_count;
    write_relock(env, "with the streams stopped and four arms pending", accepted);
    if (!accepted) return;
    env.tracker.playout = NewPlayout;
    env.tracker.restart(env.model, $time);
    for (int s = 0; s < num_streams; s++) begin
      env.scoreboard.latency_min[s] = '1;
      env.scoreboard.latency_max[s] = 0;
      env.scoreboard.latency_samples[s] = 0;
    end

    // Every pending arm is gone, and the time base is unlocked until the next packet
    env.cp.read(RegArmResult, value);
    env.coverage.sample_arm(int'(value[3:0]), value[4]);
    if (value[3:0] != 4'(ebc_ref_commit::ReasonRelock) || !value[4])
      ebc_tb_log::error($sformatf("ARM_RESULT reads 0x%08h after the relock, expected 0x%08h",
                                  value, 32'h10 | ebc_ref_commit::ReasonRelock));
    env.cp.read(RegLock, value);
    if (value[EBC_LOCK_LOCKED_SHIFT])
      ebc_tb_log::error($sformatf("LOCK reads 0x%08h right after the relock", value));
    removed = env.cp.commit.relock();
    if (removed != cancelled.size())
      ebc_tb_log::error($sformatf("the mirror held %0d arms, the test made %0d", removed,
                                  cancelled.size()));
    env.cp.arms_refused++;
    for (int s = 0; s < num_streams; s++) env.cp.cfg[s] = env.cp.commit.active_cfg(s);
    env.cp.read(RegArmPending, value);
    if (value != 0) ebc_tb_log::error($sformatf("ARM_PENDING reads 0x%08h after the relock", value));
    env.cp.read(RegArmDraining, value);
    if (value != 0)
      ebc_tb_log::error($sformatf("ARM_DRAINING reads 0x%08h after the relock", value));
    env.cp.read(RegStatus, value);
    if (!value[EBC_STATUS_ARM_REJECT_SHIFT])
      ebc_tb_log::error("STATUS.arm_reject is clear after a relock that cancelled arms");
    env.cp.read(RegActiveBanks, value);
    for (int s = 0; s < num_streams; s++)
      if (value[s] != env.cp.commit.active[s])
        ebc_tb_log::error($sformatf("ACTIVE_BANKS bit %0d is %b after the relock", s, value[s]));
    if (value[16+RelockBeam] != env.cp.commit.beam_active[RelockBeam])
      ebc_tb_log::error("the beam arm switched the beam bank despite the relock");
    for (int s = 0; s < num_streams; s++) begin
      env.cp.read(RegStreamBase + StreamStride * 16'(s) + StreamStatus, value);
      if ((value & 32'h37) != 0)
        ebc_tb_log::error($sformatf("stream %0d STREAM_STATUS reads 0x%08h after the relock", s,
                                    value));
      env.cp.check_shadow(s, "after the relock");
    end

    // The next packet locks with the new playout. Fill the counts that the node skipped into
    // the model before the tracker pushes the first count of the new lock.
    settle_limit = 0;
    while (!env.tracker.locked && settle_limit < 20000) begin
      @(posedge env.nif.clk_core);
      settle_limit++;
    end
    if (!env.tracker.locked) begin
      ebc_tb_log::error("no gateway packet for the lock after the relock");
      return;
    end
    if (env.tracker.lock_count <= env.model.last_count) begin
      ebc_tb_log::error($sformatf("the new lock at %0d is not after the last count %0d",
                                  env.tracker.lock_count, env.model.last_count));
      return;
    end
    ebc_tb_log::info($sformatf("relock skips counts %0d to %0d, last pushed %0d before the relock",
                               env.model.last_count + 1, env.tracker.lock_count - 1, last_before));
    for (longint unsigned c = env.model.last_count + 1; c < env.tracker.lock_count; c++)
      env.model.push(c, 1'b0, zeros);
    env.cp.poll(RegLock, 32'h1, 32'h1, 2000, "lock after the relock");
    env.check_time();

    // Every arm is gone, so a cancel of each finds none
    foreach (cancelled[i]) begin
      env.cp.cancel(cancelled[i], reason);
      expect_reason(reason, ebc_ref_commit::ReasonNoArm, "cancel of an arm the relock removed");
    end

    // Restart once the window and the filter history hold no count from before the relock
    env.wait_count(env.tracker.lock_count + 8 * nmax() + 512);
    env.start_all(ebc_pkg::FmtC8, 16'h17C0, start);
    env.wait_count(start + 10 * nmax());
    env.finish(chunks(14), 8);

    // The stream ingest counters count the runs since the relock only
    predict_counters(env, 0, 0, 0);
    for (int s = 0; s < num_streams; s++) begin
      longint unsigned fills;
      fills = 0;
      foreach (env.cp.runs[s][i])
        fills += env.tracker.fills_below(env.cp.runs[s][i].stop) -
            env.tracker.fills_below(env.cp.runs[s][i].start);
      predicted[RegStreamIngestBase+StreamIngestStride*16'(s)] = fills;
    end
    ebc_tb_log::info($sformatf("predicted %0d fills since the relock and %0d refused",
                               env.tracker.fills_below('1), env.cp.arms_refused));
    compare_counters(env, 1'b0, "after the restart");
  endtask

  // Two arms at one count, and two arms on one stream
  task test_arm_duplicate();
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned at;
    longint unsigned last;
    ebc_pkg::stream_cfg_t cfg;
    int unsigned reason;
    env = envs[0];
    bring_up_all();
    env.start_all(ebc_pkg::FmtC8, 16'h0F00, start);
    for (int s = 0; s < num_streams; s++) env.cp.wait_released(s);

    // Stream 0 lands at a count, stream 1 asks for the same one
    cfg = env.cp.cfg[0];
    cfg.epoch = 16'h0F80;
    cfg.log2n = 4'd9;
    env.cp.write_stream(0, cfg);
    env.cp.next_landing(8192, at);
    at += nmax();
    env.cp.arm(4'b0001, '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "first arm");
    if (num_streams > 1) begin
      cfg = env.cp.commit.shadow_cfg(1);
      cfg.epoch = 16'h0F81;
      cfg.out_fmt = ebc_pkg::FmtC4;
      env.cp.write_stream(1, cfg);
      env.cp.arm(4'b0010, '0, at, reason);
      expect_reason(reason, ebc_ref_commit::ReasonDuplicate, "arm at the same count");
      env.cp.arm(4'b0011, '0, at + 1024, reason);
      expect_reason(reason, ebc_ref_commit::ReasonBusy, "arm naming a pending stream");
      env.cp.arm(4'b0010, '0, at + 1024, reason);
      expect_reason(reason, ebc_ref_commit::ReasonOk, "second arm one frame later");
    end

    // A locked shadow bank refuses writes
    cfg.epoch = 16'h0F82;
    env.cp.write_stream(0, cfg);

    // Streams 2 and 3 go to 512 points, then to 256 and 1,024 points after their release
    last = at + 8 * nmax();
    for (int round = 0; round < 2 && num_streams > 3; round++) begin
      for (int s = 2; s < 4; s++) begin
        longint unsigned landing;
        env.cp.wait_released(s);
        cfg = env.cp.cfg[s];
        cfg.log2n = round == 0 ? 4'd9 : (s == 2 ? 4'd8 : 4'd10);
        cfg.epoch = 16'h0F90 + 16'(2 * round + s);
        cfg.model_load = 1'b0;
        env.cp.next_landing(1024, landing);
        env.cp.change_stream(s, cfg, landing, reason);
        expect_reason(reason, ebc_ref_commit::ReasonOk, $sformatf("length arm of stream %0d", s));
        if (landing > last) last = landing;
      end
    end
    env.wait_count(last + 2 * nmax());
    env.finish(chunks(12), 8);
  endtask

  // An arm pending across an ingest reset lands, one pending at a core reset is gone
  task test_arm_reset();
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned at;
    ebc_pkg::stream_cfg_t cfg;
    int unsigned reason;
    env = envs[0];
    bring_up_all();
    env.start_all(ebc_pkg::FmtC8, 16'h1000, start);
    env.cp.wait_released(0);
    cfg = env.cp.cfg[0];
    cfg.epoch = 16'h1080;
    cfg.log2n = 4'd8;
    cfg.model_load = 1'b0;
    env.cp.next_landing(8192, at);
    at += 2 * nmax();
    env.cp.change_stream(0, cfg, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "arm before the ingest reset");
    env.wait_count(at - nmax());
    env.ingest_reset(120);
    env.wait_count(at + 10 * 256 + 4 * nmax());

    // Arm stream 1 and reset the core before it lands
    if (num_streams > 1) begin
      env.cp.wait_released(1);
      cfg = env.cp.cfg[1];
      cfg.epoch = 16'h1081;
      env.cp.next_landing(8192, at);
      at += 2 * nmax();
      env.cp.change_stream(1, cfg, at, reason);
      expect_reason(reason, ebc_ref_commit::ReasonOk, "arm before the core reset");
    end
    env.scoreboard.step();
    env.core_reset(60);
    env.bring_up();
    env.start_all(ebc_pkg::FmtC8, 16'h1100, start);
    env.wait_count(start + 10 * nmax());
    env.finish(chunks(10), 8);
  endtask

  // Write only the shadow EPOCH of a stream, leaving the released copy as it is
  task write_epoch_only(ebc_tb_env env, int unsigned stream, bit [15:0] epoch);
    ebc_pkg::stream_cfg_t value;
    bit refused;
    value = env.cp.commit.shadow_cfg(stream);
    value.epoch = epoch;
    refused = env.cp.commit.shadow_write_refused(stream);
    env.cp.write_checked(env.cp.bank_base(stream, !env.cp.commit.active[stream]) + BankEpoch,
                         32'(epoch), refused, "shadow EPOCH");
    if (!refused) env.cp.commit.write_shadow(stream, value);
  endtask

  // Arms of the released copies as they are, which must keep every setting and the running model
  task test_arm_copy();
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned at;
    ebc_pkg::stream_cfg_t cfg;
    int unsigned reason;
    int unsigned copied;
    env = envs[0];
    copied = num_streams > 1 ? 2 : 1;
    bring_up_all();
    env.cp.load_gains(4'b0001, 1, mix64(seed ^ 64'h1500), env.gain_channels);
    env.start_all(ebc_pkg::FmtC8, 16'h1500, start);

    // Stream 0 moves to 512 points and gain bank 1, and its model runs on
    env.cp.wait_released(0);
    cfg = env.cp.commit.shadow_cfg(0);
    cfg.log2n = 4'd9;
    cfg.gain_bank = 1'b1;
    cfg.epoch = 16'h1580;
    env.cp.next_landing(8192, at);
    env.cp.change_stream(0, cfg, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "length and gain bank arm of stream 0");

    // Stream 1 loads a new segment, so a restart at a later arm would reset its phase ramp
    if (copied > 1) begin
      env.cp.wait_released(1);
      cfg = env.cp.commit.shadow_cfg(1);
      cfg.delay_diff[0] = ebc_pkg::diff_t'(longint'(6.25 * 2.0 ** 39));
      cfg.model_load = 1'b1;
      cfg.epoch = 16'h1581;
      env.cp.change_stream(1, cfg, at + nmax(), reason);
      expect_reason(reason, ebc_ref_commit::ReasonOk, "segment arm of stream 1");
    end

    // The releases read back the copies, then arms take them with a new epoch only
    for (int s = 0; s < copied; s++) env.cp.wait_released(s);
    env.cp.next_landing(8192, at);
    for (int s = 0; s < copied; s++) begin
      write_epoch_only(env, s, 16'h15C0 + 16'(s));
      env.cp.arm(4'(1 << s), '0, at + longint'(s) * nmax(), reason);
      expect_reason(reason, ebc_ref_commit::ReasonOk, $sformatf("epoch-only arm of stream %0d", s));
    end
    env.wait_count(at + 10 * nmax());
    env.finish(chunks(10), 8);
  endtask

  // Fractional delays that cross integers inside frames, through the interpolator
  task test_interp_cross();
    ebc_tb_env env;
    longint unsigned start;
    ebc_pkg::stream_cfg_t cfg[4];
    int unsigned streams[$];
    real delay0[4];
    real rate[4];
    env = envs[0];
    bring_up_all();
    delay0 = '{2.97, 5.03, -7.05, 30.05};
    rate   = '{0.8e-5, -0.8e-5, 0.0, 0.0};
    for (int s = 0; s < num_streams; s++) begin
      cfg[s] = env.stream_cfg(s, ebc_pkg::FmtC8, 16'h1200 + s);
      cfg[s].delay_diff[0] = ebc_pkg::diff_t'(longint'(delay0[s] * 2.0 ** 39));
      cfg[s].delay_diff[1] = ebc_pkg::diff_t'(longint'(rate[s] * 64.0 * 2.0 ** 55));
      env.cp.write_stream(s, cfg[s]);
      streams.push_back(s);
      env.model.streams[s].trace_on = s < 2;
    end
    env.cp.start_streams(streams, start);
    env.wait_count(start + 12 * nmax());

    // The crossings must fall inside a frame
    for (int s = 0; s < 2 && s < num_streams; s++) begin
      int crossings;
      crossings = 0;
      for (int i = 1; i < env.model.streams[s].trace.size(); i++) begin
        ebc_ref_trace_t now;
        ebc_ref_trace_t previous;
        now = env.model.streams[s].trace[i];
        previous = env.model.streams[s].trace[i-1];
        if (now.dint == previous.dint) continue;
        crossings++;
        env.coverage.sample_crossing(now.dint > previous.dint);
        ebc_tb_log::info($sformatf(
                         "stream %0d delay crosses to %0d at count %0d, frame offset %0d",
                         s,
                         now.dint,
                         now.count,
                         now.count % nmax()
                         ));
        if (now.count % nmax() == 0) ebc_tb_log::error("the crossing falls on a frame boundary");
      end
      if (crossings != 1)
        ebc_tb_log::error($sformatf("stream %0d crossed %0d integers, expected 1", s, crossings));
      env.model.streams[s].trace.delete();
      env.model.streams[s].trace_on = 1'b0;
    end
    env.finish(chunks(12), 8);
  endtask

  // Table writes that a running or locked stream refuses, and a gain bank switch by arm
  task test_table_refused();
    ebc_tb_env env;
    longint unsigned start;
    longint unsigned at;
    ebc_pkg::stream_cfg_t cfg;
    bit [31:0] value;
    int unsigned reason;
    env = envs[0];
    bring_up_all();

    // Read back the last words of the whole tables through the posted writes
    env.cp.write(RegTblSel, 32'(ebc_pkg::TblResamplerCoef) | 32'h10);
    env.cp.write(RegTblIndex, ebc_pkg::ResamplerPhases * ebc_pkg::ResamplerTaps - 1);
    env.cp.read(RegTblData, value);
    if (value != 32'(ebc_tb_coef::values[ebc_pkg::ResamplerPhases*ebc_pkg::ResamplerTaps-1]))
      ebc_tb_log::error($sformatf("last resampler coefficient reads 0x%08h", value));
    env.cp.load_gains(4'((1 << num_streams) - 1), 1, mix64(seed ^ 64'h500), env.gain_channels);
    env.start_all(ebc_pkg::FmtC8, 16'h1300, start);
    env.wait_count(start + 64);

    // A running stream refuses its static tables and its active gain bank
    env.cp.load_resampler(4'b0001, 5, 5);
    env.coverage.sample_refused(1);
    env.cp.read(RegTblIndex, value);
    if (value != 5 * ebc_pkg::ResamplerTaps)
      ebc_tb_log::error($sformatf("TBL_INDEX stepped to %0d on refused writes", value));
    env.cp.load_prototype(4'b0001, 3, 3, 16);
    env.coverage.sample_refused(2);
    env.cp.load_gains(4'b0001, 0, mix64(seed ^ 64'h600), 16);
    env.coverage.sample_refused(0);

    // Switch stream 0 to gain bank 1, which is locked until the release
    // Keep the released copy, whose model_load is clear, so the segment runs on
    env.cp.wait_released(0);
    cfg = env.cp.commit.shadow_cfg(0);
    cfg.gain_bank = 1'b1;
    cfg.epoch = 16'h1380;
    env.cp.next_landing(8192, at);
    env.cp.change_stream(0, cfg, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "gain bank arm");
    env.cp.load_gains(4'b0001, 1, mix64(seed ^ 64'h700), 16);
    env.cp.load_gains(4'b0001, 0, mix64(seed ^ 64'h800), 16);
    env.wait_count(at + 2 * nmax());
    env.cp.wait_released(0);

    // After the release bank 0 is free again
    env.cp.load_gains(4'b0001, 0, mix64(seed ^ 64'h900), 32);
    env.wait_count(at + 10 * nmax());
    env.finish(chunks(12), 8);
  endtask

  // Random settings, arms, impairments, backpressure, table traffic and resets on a fixed seed
  task test_random();
    ebc_tb_env env;
    ebc_tb_rand_stream stream_rand;
    ebc_tb_rand_impairment impairment;
    ebc_tb_rand_backpressure backpressure;
    ebc_tb_rand_action step;
    longint unsigned start;
    int unsigned playout;
    int unsigned actions;
    int unsigned steps;
    env = envs[0];
    env.scoreboard.allow_drops = 1'b1;
    steps = 10;
    void'($value$plusargs("STEPS=%d", steps));
    stream_rand = new();
    stream_rand.max_log2n = max_log2n;

    // Load one band of phases and keep the delays in its middle half
    env.first_phase = 64 * int'(seed % 15);
    env.last_phase = env.first_phase + (env.long_form ? 63 : 31);
    stream_rand.first_phase = env.first_phase + (env.long_form ? 16 : 8);
    stream_rand.phase_span = env.long_form ? 32 : 16;
    stream_rand.rate_limit = env.long_form ? 60 : 30;
    impairment = new();
    backpressure = new();
    step = new();
    step.num_streams = num_streams;
    process::self().srandom(int'(seed));

    // Playout is written before the first lock, so the tracker knows it
    playout = 16 + int'(seed % 33);
    impairment.max_latency = playout - 12;
    bring_up_all_with_playout(playout);
    random_start(env, stream_rand, start);

    ebc_tb_log::info($sformatf("%s: %0d steps, playout %0d", name, steps, playout));
    actions = 0;
    while (actions < steps) begin
      if (step.randomize() != 1) ebc_tb_log::error("action randomize failed");
      actions++;
      ebc_tb_log::info($sformatf(
                       "random step %0d of %0d: %s on stream %0d",
                       actions,
                       steps,
                       step.action.name(),
                       step.stream
                       ));
      case (step.action)
        ebc_tb_rand_action::ActChange: random_change(env, stream_rand, step);
        ebc_tb_rand_action::ActPast: random_bad_arm(env, step, 0);
        ebc_tb_rand_action::ActMisaligned: random_bad_arm(env, step, 1);
        ebc_tb_rand_action::ActDuplicate: random_duplicate(env, stream_rand, step);
        ebc_tb_rand_action::ActCancel: random_cancel(env, stream_rand, step);
        ebc_tb_rand_action::ActImpair: begin
          if (impairment.randomize() != 1) ebc_tb_log::error("impairment randomize failed");
          random_impair(env, impairment, stream_rand);
        end
        ebc_tb_rand_action::ActBackpressure: begin
          if (backpressure.randomize() != 1) ebc_tb_log::error("backpressure randomize failed");
          random_backpressure(env, backpressure);
        end
        ebc_tb_rand_action::ActTable: random_table(env, step);
        ebc_tb_rand_action::ActIngestReset: env.ingest_reset(step.reset_cycles);
        ebc_tb_rand_action::ActCoreReset: begin
          env.core_reset(step.reset_cycles);
          env.bring_up();
          random_start(env, stream_rand, start);
        end
        default: ;
      endcase
      env.wait_count(env.tracker.time_base_estimate() + step.wait_frames * nmax());
    end
    env.wait_count(env.tracker.time_base_estimate() + 4 * nmax());
    env.finish(4, 0);
  endtask

  // Write the playout delay in the first cycles after power-on, before any lock
  task bring_up_all_with_playout(int unsigned playout);
    ebc_tb_env env;
    env = envs[0];
    $assertoff;
    #1;
    env.assert_resets();
    repeat (4) @(posedge env.nif.clk_core);
    $asserton;
    env.sink.armed = 1'b1;
    env.tracker.playout = playout;
    env.power_on();
    env.cp.write(RegIngestCfg, (32'(ebc_pkg::LossOfLockDefault) << 16) | 32'(playout));
    ebc_tb_log::info($sformatf("playout delay %0d", playout));
    env.bring_up();
  endtask

  task random_start(ebc_tb_env env, ebc_tb_rand_stream stream_rand, output longint unsigned start);
    int unsigned streams[$];
    for (int s = 0; s < num_streams; s++) begin
      if (stream_rand.randomize() != 1) ebc_tb_log::error("stream randomize failed");
      stream_rand.gain_bank = 1'b0;
      env.cp.write_stream(s, stream_rand.cfg());
      streams.push_back(s);
    end
    env.cp.start_streams(streams, start);
  endtask

  // New random settings for one stream at a count on the grid of both lengths
  task random_change(ebc_tb_env env, ebc_tb_rand_stream stream_rand, ebc_tb_rand_action step);
    ebc_pkg::stream_cfg_t cfg;
    longint unsigned at;
    int unsigned reason;
    if (stream_rand.randomize() != 1) ebc_tb_log::error("stream randomize failed");
    cfg = stream_rand.cfg();
    cfg.enable = env.cp.cfg[step.stream].enable;
    cfg.gain_bank = 1'b0;
    cfg.model_load = stream_rand.dither;
    env.cp.wait_released(step.stream);
    env.cp.next_landing(landing_grid(env.cp.cfg[step.stream].log2n, cfg.log2n), at);
    at += step.lead_frames * landing_grid(env.cp.cfg[step.stream].log2n, cfg.log2n);
    at = free_count(env, at, landing_grid(env.cp.cfg[step.stream].log2n, cfg.log2n));
    env.cp.change_stream(step.stream, cfg, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "random change");
  endtask

  // Step a landing past the counts of other pending arms, which the lead frames can reach
  function longint unsigned free_count(ebc_tb_env env, longint unsigned at, longint unsigned grid);
    bit held;
    do begin
      held = 1'b0;
      foreach (env.cp.commit.arms[i]) if (env.cp.commit.arms[i].count == at) held = 1'b1;
      if (held) at += grid;
    end while (held);
    return at;
  endfunction

  // An arm in the past or off the grid of a stream, refused and changing nothing
  task random_bad_arm(ebc_tb_env env, ebc_tb_rand_action step, bit misaligned);
    longint unsigned now;
    longint unsigned at;
    int unsigned reason;
    env.cp.wait_released(step.stream);
    if (misaligned) begin
      env.cp.next_landing(8192, at);
      at += 256;
      env.cp.arm(4'(1 << step.stream), '0, at, reason);
      expect_reason(reason, ebc_ref_commit::ReasonStreamAlign, "misaligned arm");
    end else begin
      env.cp.read_time(now);
      at = next_multiple(now, 8192) - 8192 * step.lead_frames;
      env.cp.arm(4'(1 << step.stream), '0, at, reason);
      expect_reason(reason, ebc_ref_commit::ReasonPast, "arm in the past");
    end
  endtask

  // Two streams asking for one count, the second refused
  task random_duplicate(ebc_tb_env env, ebc_tb_rand_stream stream_rand, ebc_tb_rand_action step);
    ebc_pkg::stream_cfg_t cfg;
    longint unsigned at;
    int unsigned reason;
    if (num_streams < 2) return;
    env.cp.wait_released(step.stream);
    env.cp.wait_released(step.other);
    if (stream_rand.randomize() != 1) ebc_tb_log::error("stream randomize failed");
    cfg = env.cp.cfg[step.stream];
    cfg.epoch = stream_rand.epoch;
    cfg.model_load = 1'b0;
    env.cp.write_stream(step.stream, cfg);
    env.cp.next_landing(8192, at);
    env.cp.arm(4'(1 << step.stream), '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "first arm");
    env.cp.arm(4'(1 << step.other), '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonDuplicate, "second arm at the same count");
  endtask

  // An arm that is cancelled in time
  task random_cancel(ebc_tb_env env, ebc_tb_rand_stream stream_rand, ebc_tb_rand_action step);
    ebc_pkg::stream_cfg_t cfg;
    longint unsigned at;
    int unsigned reason;
    env.cp.wait_released(step.stream);
    if (stream_rand.randomize() != 1) ebc_tb_log::error("stream randomize failed");
    cfg = stream_rand.cfg();
    cfg.enable = env.cp.cfg[step.stream].enable;
    cfg.gain_bank = 1'b0;
    env.cp.write_stream(step.stream, cfg);
    env.cp.next_landing(8192, at);
    at += 8192;
    env.cp.arm(4'(1 << step.stream), '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "arm to cancel");
    env.cp.cancel(at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "cancel");
  endtask

  task random_impair(ebc_tb_env env, ebc_tb_rand_impairment impairment,
                     ebc_tb_rand_stream stream_rand);
    longint unsigned from;
    case (impairment.kind)
      0: begin
        from = env.gateway.due() + 256 + impairment.gap_offset;
        env.gateway.skip(from, from + impairment.gap_length);
        env.coverage.sample_impairment(0);
        ebc_tb_log::info($sformatf(
                         "gap of counts %0d to %0d", from, from + impairment.gap_length - 1));
      end
      1: begin
        env.coverage.sample_impairment(1);
        ebc_tb_log::info($sformatf("gateway latency steps to %0d samples", impairment.latency));
        env.gateway.latency = impairment.latency;
        env.wait_count(env.tracker.time_base_estimate() + nmax());
        env.gateway.latency = 0;
      end
      default: begin
        // Hold a first beat through a short core reset, then start over
        longint unsigned start;
        env.coverage.sample_impairment(2);
        env.gateway.pause_at(env.gateway.due() + 16);
        repeat (100) @(posedge env.nif.clk_core);
        #3;
        env.core_reset_assert();
        env.coverage.sample_reset(1'b1);
        @(posedge env.nif.clk_ingest);
        env.gateway.resume_at(env.gateway.due() + 1);
        repeat (40) @(posedge env.nif.clk_ingest);
        env.core_reset_release(0);
        env.restore_playout();
        env.bring_up();
        random_start(env, stream_rand, start);
      end
    endcase
  endtask

  task random_backpressure(ebc_tb_env env, ebc_tb_rand_backpressure backpressure);
    ebc_tb_log::info($sformatf(
                     "backpressure %0d%% for %0d cycles, stall %0d",
                     backpressure.low_percent,
                     backpressure.duration,
                     backpressure.stall
                     ));
    env.coverage.sample_impairment(backpressure.stall > 0 ? 4 : 3);
    env.sink.low_percent = backpressure.low_percent;
    if (backpressure.stall > 0) env.sink.stall(backpressure.stall);
    repeat (backpressure.duration + backpressure.stall) @(posedge env.nif.clk_core);
    env.sink.low_percent = 0;
  endtask

  // Table traffic: the free gain bank is accepted, the static tables of a running stream refused
  task random_table(ebc_tb_env env, ebc_tb_rand_action step);
    bit free_bank;
    free_bank = !env.cp.commit.active_cfg(step.stream).gain_bank;
    env.cp.load_gains(4'(1 << step.stream), free_bank, mix64(seed ^ 64'(step.lead_frames)), 64);
    env.cp.load_resampler(4'(1 << step.stream), step.lead_frames, step.lead_frames);
    env.cp.load_prototype(4'(1 << step.stream), step.wait_frames, step.wait_frames, 8);
    if (env.cp.commit.static_table_refused(step.stream)) begin
      env.coverage.sample_refused(1);
      env.coverage.sample_refused(2);
    end
  endtask
endclass
