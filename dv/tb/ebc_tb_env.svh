// One node with its gateway, sink, control processor, model and scoreboard

class ebc_tb_env;
  string name;
  int unsigned node;
  int unsigned num_streams;
  int unsigned max_log2n;
  longint unsigned seed;
  virtual ebc_tb_node_if nif;

  ebc_tb_signal signal;
  ebc_tb_gateway gateway;
  ebc_tb_cp cp;
  ebc_tb_apb_monitor apb_monitor;
  ebc_tb_sink sink;
  ebc_tb_tracker tracker;
  ebc_tb_scoreboard scoreboard;
  ebc_ref_node model;

  longint unsigned core_release_time;

  // Table contents; the APB table window is slow, so most tests load part of each table
  int unsigned first_tap = 3;
  int unsigned last_tap = 4;
  int unsigned branches;
  int unsigned gain_channels;

  // Resampler phases to load, wrapping past 1,023 when first_phase is above last_phase
  int unsigned first_phase = 240;
  int unsigned last_phase = 271;

  // CI forms load the first 256 branches, 224 gains and the eight phases around the default
  // delay, because a broadcast table word costs about 26 core cycles. +LONG=1 loads the sizes
  // above, and a test that needs whole tables sets whole_tables.
  bit long_form = 1'b0;
  bit whole_tables = 1'b0;
  bit all_gains = 1'b0;
  localparam int unsigned ShortBranches = 256;
  localparam int unsigned ShortGains = 224;

  // Streams that get their own range instead, because a broadcast word costs one write per stream
  bit [3:0] own_phases = '0;
  int unsigned own_first_phase[4];
  int unsigned own_last_phase[4];
  int unsigned ring_busy_cycles = 0;
  bit check_ring = 1'b0;

  // Packets kept for a comparison between two runs, by timestamp and stream
  bit keep_packets = 1'b0;
  ebc_ref_packet kept[longint unsigned];

  ebc_tb_coverage coverage;

  function new(int unsigned node, int unsigned num_streams, int unsigned max_log2n,
               longint unsigned seed, longint unsigned count_base, virtual ebc_tb_node_if nif,
               virtual ebc_tb_axis_in_if in_vif, virtual ebc_tb_axis_out_if out_vif,
               virtual ebc_tb_apb_if apb_vif);
    this.node = node;
    this.name = $sformatf("node%0d", node);
    this.num_streams = num_streams;
    this.max_log2n = max_log2n;
    this.seed = seed;
    this.nif = nif;
    signal = new(mix64(seed ^ 64'h100));
    gateway =
        new({name, " gateway"}, in_vif, signal, mix64(seed ^ 64'h200), num_streams, count_base);
    cp = new({name, " cp"}, apb_vif, num_streams, max_log2n);
    apb_monitor = new({name, " apb"}, apb_vif, nif);
    sink = new({name, " sink"}, out_vif, mix64(seed ^ 64'h300));
    tracker = new({name, " tracker"}, gateway, num_streams);
    scoreboard = new({name, " scoreboard"}, num_streams, sink, gateway, cp);
    model = new(num_streams, max_log2n, node);
    cp.model = model;
    scoreboard.model = model;
    nif.rst_core_n = 1'b1;
    nif.rst_ingest_n = 1'b1;
    nif.link_flip_percent = 0;
    nif.link_drop_percent = 0;
    nif.link_junk_percent = 0;
    branches = 1 << max_log2n;
    gain_channels = 7 * branches / 8;
    void'($value$plusargs("LONG=%d", long_form));
    coverage = new();
    cp.coverage = coverage;
  endfunction

  static function longint unsigned packet_key(int unsigned stream, longint unsigned timestamp);
    return timestamp * 4 + longint'(stream);
  endfunction

  function longint unsigned nmax();
    return longint'(1) << max_log2n;
  endfunction

  // Keep the model fed, the scoreboard current and the ring watched
  task monitor();
    forever begin
      @(posedge nif.clk_core);
      tracker.step();
      foreach (sink.packets[i]) begin
        ebc_ref_packet packet;
        packet = sink.packets[i].packet;
        if (keep_packets) kept[packet_key(packet.stream, packet.timestamp)] = packet;
        coverage.sample_packet(packet);
      end
      scoreboard.step();
      if (check_ring && (nif.east_valid !== 1'b0 || nif.east_sop !== 1'b0 ||
                         nif.east_data !== '0 || nif.west_valid !== 1'b0 ||
                         nif.west_sop !== 1'b0 || nif.west_data !== '0)) begin
        ring_busy_cycles++;
        if (ring_busy_cycles == 1)
          ebc_tb_log::error($sformatf("%s: ring output is not idle", name));
      end
    end
  endtask

  task start_processes();
    cp.idle_bus();
    fork
      gateway.run();
      sink.run();
      apb_monitor.run();
      monitor();
    join_none
  endtask

  // Assert both resets at once, with no clock edge in between
  function void assert_resets();
    nif.rst_core_n   = 1'b0;
    nif.rst_ingest_n = 1'b0;
  endfunction

  // Reset both domains with a falling edge, then leave the controller a few idle cycles
  task power_on();
    #1;
    nif.rst_core_n   = 1'b0;
    nif.rst_ingest_n = 1'b0;
    repeat (20) @(posedge nif.clk_core);
    check_ring = 1'b1;
    @(posedge nif.clk_ingest);
    nif.rst_ingest_n <= 1'b1;
    @(posedge nif.clk_core);
    nif.rst_core_n <= 1'b1;
    core_release_time = $time;
    tracker.restart(model, core_release_time);
    ebc_tb_log::info($sformatf("%s: resets released", name));
    repeat (8) @(posedge nif.clk_core);
  endtask

  // Assert the core reset at once, and wait for it to be released later
  function void core_reset_assert();
    nif.rst_core_n = 1'b0;
    gateway.node_first = 1'b1;
    sink.forget_partial();
    ebc_tb_log::info($sformatf("%s: core reset asserted", name));
  endfunction

  // Release the core reset after a clock edge and start over with a new model
  task core_reset_release(int unsigned idle_cycles);
    @(posedge nif.clk_core);
    nif.rst_core_n <= 1'b1;
    core_release_time = $time;
    model = new(num_streams, max_log2n, node);
    scoreboard.cut(model);

    // Count drops from zero again, because the core reset cleared the node's counters
    for (int s = 0; s < num_streams; s++) begin
      scoreboard.missing[s] = 0;
      scoreboard.spec_missing[s] = 0;
    end
    tracker.restart(model, core_release_time);
    cp.forget(model);
    ebc_tb_log::info($sformatf("%s: core reset released", name));
    repeat (idle_cycles) @(posedge nif.clk_core);
  endtask

  // Reset the ingest domain alone in traffic and resolve the flushed counts from the fill counter
  task ingest_reset(int unsigned cycles);
    longint unsigned filled_before;
    longint unsigned filled_after;
    longint unsigned estimate;
    longint unsigned resume;
    longint unsigned flush_from;
    bit [31:0] value;
    bit found;
    cp.read_counter(RegCntFilled, filled_before);

    // Assert between clock edges, with a beat on the bus
    #5;
    estimate = tracker.time_base_estimate();
    tracker.hold = 1'b1;
    tracker.hold_from = estimate - tracker.guard;
    gateway.ingest_generation++;
    gateway.node_first = 1'b1;
    nif.rst_ingest_n   = 1'b0;
    coverage.sample_reset(1'b0);
    ebc_tb_log::info($sformatf("%s: ingest reset asserted near count %0d", name, estimate));
    repeat (cycles) @(posedge nif.clk_ingest);
    nif.rst_ingest_n <= 1'b1;

    // Read a register in the first core cycle after the release
    @(posedge nif.clk_core);
    cp.read(RegArmPending, value);
    wait_count(estimate + cycles + 3 * tracker.playout + 256);
    cp.read_counter(RegCntFilled, filled_after);

    // The first beat of the new generation that the node took ends the flushed range
    found = 1'b0;
    foreach (gateway.accepted[i]) begin
      ebc_tb_beat beat;
      beat = gateway.accepted[i];
      if (beat.ingest_generation != gateway.ingest_generation || beat.tainted) continue;
      if (tracker.late(beat) <= longint'(tracker.playout - tracker.guard)) begin
        resume = beat.count;
        found  = 1'b1;
        break;
      end
    end
    if (!found) begin
      ebc_tb_log::error($sformatf("%s: no beat was taken after the ingest reset", name));
      tracker.hold = 1'b0;
      return;
    end
    flush_from = resume - (filled_after - filled_before);
    ebc_tb_log::info($sformatf(
                     "%s: ingest resumed at count %0d, %0d slots filled, flushed from %0d",
                     name,
                     resume,
                     filled_after - filled_before,
                     flush_from
                     ));
    if (flush_from + 12 < estimate || flush_from > estimate + 12)
      ebc_tb_log::error($sformatf(
                        "%s: flush point %0d is outside %0d +- 12", name, flush_from, estimate));
    tracker.flush_from = flush_from;
    tracker.flush_generation = gateway.ingest_generation;
    tracker.hold = 1'b0;
  endtask

  // A core reset returns INGEST_CFG to its default, so write the tracker's playout before the lock
  task restore_playout();
    if (tracker.playout == ebc_pkg::PlayoutDefault) return;
    cp.write(RegIngestCfg, (32'(ebc_pkg::LossOfLockDefault) << 16) | 32'(tracker.playout));
  endtask

  // Reset the core alone in traffic, read in the first cycle after it and check the arms are gone
  task core_reset(int unsigned cycles);
    bit [31:0] read_data;
    bit error;
    #3;
    core_reset_assert();
    coverage.sample_reset(1'b1);
    repeat (cycles) @(posedge nif.clk_core);
    core_reset_release(0);
    cp.transfer(1'b0, RegArmPending, 32'h0, 4'h0, read_data, error);
    if (error || read_data != 0)
      ebc_tb_log::error(
          $sformatf(
          "%s: ARM_PENDING reads 0x%08h (PSLVERR %b) after a core reset", name, read_data, error));
    restore_playout();
    cp.read(RegArmDraining, read_data);
    if (read_data != 0)
      ebc_tb_log::error($sformatf(
                        "%s: ARM_DRAINING reads 0x%08h after a core reset", name, read_data));
    cp.read(RegActiveBanks, read_data);
    if (read_data != 0)
      ebc_tb_log::error($sformatf(
                        "%s: ACTIVE_BANKS reads 0x%08h after a core reset", name, read_data));
    for (int s = 0; s < num_streams; s++) cp.check_shadow(s, "after a core reset");
  endtask

  // Wait for the RAMs, load the tables and check the lock
  task bring_up();
    int unsigned accesses;
    longint unsigned cycles;
    shorten_tables();
    cp.poll(RegLock, 32'h2, 32'h2, 20000, "RAMs ready");
    ebc_tb_log::info($sformatf("%s: RAMs ready, loading tables", name));
    cp.write(RegNodeId, node);
    accesses = cp.accesses;
    cycles   = cp.access_cycles;
    cp.load_prototype(4'((1 << num_streams) - 1), first_tap, last_tap, branches);
    cp.load_gains(4'((1 << num_streams) - 1), 0, mix64(seed ^ 64'h400), gain_channels);
    ebc_tb_log::info($sformatf(
                     "%s: %0d prototype and gain writes took %0d cycles",
                     name,
                     cp.accesses - accesses,
                     cp.access_cycles - cycles
                     ));
    accesses = cp.accesses;
    cycles   = cp.access_cycles;
    // Skip the broadcast when every stream loads its own phases, because a write to no stream is refused
    if ((4'((1 << num_streams) - 1) & ~own_phases) != 0)
      cp.load_resampler(4'((1 << num_streams) - 1) & ~own_phases, first_phase, last_phase);
    for (int s = 0; s < num_streams; s++)
      if (own_phases[s]) cp.load_resampler(4'(1 << s), own_first_phase[s], own_last_phase[s]);
    ebc_tb_log::info($sformatf(
                     "%s: %0d resampler coefficient writes took %0d cycles",
                     name,
                     cp.accesses - accesses,
                     cp.access_cycles - cycles
                     ));
    check_table_timeout();
    cp.poll(RegLock, 32'h1, 32'h1, 20000, "lock");
    check_time();
    ebc_tb_log::info($sformatf("%s: tables loaded and locked", name));
  endtask

  // Cut the table loads of a CI form
  function void shorten_tables();
    if (long_form || whole_tables) return;
    if (branches > ShortBranches) branches = ShortBranches;
    if (gain_channels > ShortGains && !all_gains) gain_channels = ShortGains;
    if (first_phase == 240 && last_phase == 271) begin
      first_phase = 252;
      last_phase  = 259;
    end
  endfunction

  // A posted table write that no unit answered is dropped and only marked in STATUS
  task check_table_timeout();
    bit [31:0] status;
    cp.read(RegStatus, status);
    if (status[EBC_STATUS_TABLE_TIMEOUT_SHIFT])
      ebc_tb_log::error($sformatf("%s: STATUS.table_timeout is set, a table write was dropped", name
                        ));
  endtask

  // The time base must sit one playout delay behind the live input
  task check_time();
    longint unsigned time_base;
    longint signed   offset;
    cp.read_time(time_base);
    if (!tracker.locked) begin
      ebc_tb_log::error($sformatf("%s: node locked before any eligible packet", name));
      return;
    end
    offset = longint'(time_base - tracker.time_base_estimate());
    if (offset < -12 || offset > 4)
      ebc_tb_log::error(
          $sformatf(
          "%s: time base %0d is %0d samples off the expected lock", name, time_base, offset));
  endtask

  function ebc_pkg::stream_cfg_t stream_cfg(int unsigned stream, ebc_pkg::out_fmt_e format,
                                            int unsigned epoch);
    ebc_pkg::stream_cfg_t value;
    value = '0;
    value.log2n = ebc_pkg::log2n_t'(max_log2n);
    value.out_fmt = format;
    value.dither = stream[0];
    value.model_load = 1'b1;
    value.epoch = 16'(epoch);
    for (int unsigned k = 0; k < max_log2n - 4; k++) value.fft_scale[13-max_log2n+k] = 1'b1;

    // Delay of stream + 0.25 samples, a slow phase ramp from a per-stream phase
    value.delay_diff[0] = ebc_pkg::diff_t'((longint'(stream) * 4 + 1) <<< 37);
    value.phase_diff[0] = ebc_pkg::diff_t'(longint'(stream) * 64'h1999_9999_9999 & 64'hFFFF_FFFF_FFFF);
    value.phase_diff[1] = ebc_pkg::diff_t'(64'sd2251799813685 * (longint'(stream) + 1));
    return value;
  endfunction

  task start_all(ebc_pkg::out_fmt_e format, int unsigned epoch, output longint unsigned start);
    int unsigned streams[$];
    for (int s = 0; s < num_streams; s++) begin
      cp.write_stream(s, stream_cfg(s, format, epoch + s));
      streams.push_back(s);
    end
    cp.start_streams(streams, start);
  endtask

  // Wait until the time base passes a count
  task wait_count(longint unsigned count);
    while (!tracker.locked || tracker.time_base_estimate() < count) @(posedge nif.clk_core);
  endtask

  // Wait until the scoreboard has matched a number of packets
  task wait_matched(int unsigned packets);
    for (int unsigned cycle = 0; scoreboard.total_matched() < packets; cycle++) begin
      if (cycle == 200000) begin
        ebc_tb_log::error($sformatf(
                          "%s: fewer than %0d packets matched after 200000 cycles", name, packets));
        return;
      end
      @(posedge nif.clk_core);
    end
  endtask

  // Stop every stream, wait for the last packets and check the books
  task finish(int unsigned min_per_stream, int unsigned latency_spread);
    longint unsigned last_stop;
    longint unsigned limit;
    longint unsigned value;
    longint unsigned time_base;
    last_stop = 0;
    begin
      int unsigned running[$];
      longint unsigned at;
      for (int s = 0; s < num_streams; s++) if (cp.cfg[s].enable) running.push_back(s);
      if (running.size() > 0) begin
        cp.stop_streams(running, at);
        if (at == '1) foreach (running[i]) scoreboard.still_running[running[i]] = 1'b1;
        else last_stop = at;
      end
    end
    if (last_stop == 0) last_stop = tracker.time_base_estimate();
    limit = last_stop + 4 * 8192 + 4000;
    while (tracker.time_base_estimate() < limit &&
           (tracker.next_push <= last_stop + 2 * nmax() || scoreboard.pending() > 0))
      @(posedge nif.clk_core);
    scoreboard.finish(min_per_stream, latency_spread);

    // Compare the node counters with the model
    for (int s = 0; s < num_streams; s++) begin
      if (scoreboard.still_running[s]) begin
        ebc_tb_log::info($sformatf("%s: counters of stream %0d not compared, it still runs", name, s
                         ));
        continue;
      end
      cp.read_stream_counter(s, CntClamp, value);
      compare_counter($sformatf("stream %0d clamp", s), value, model.clamp_count[s]);
      cp.read_stream_counter(s, CntJump, value);
      compare_counter($sformatf("stream %0d jump", s), value, model.jump_count[s]);
      cp.read_stream_counter(s, CntFftOverflow, value);
      compare_counter($sformatf("stream %0d FFT overflow", s), value, model.overflow_frames[s]);
      cp.read_stream_counter(s, CntRequantSat, value);
      compare_counter($sformatf("stream %0d requantizer saturation", s), value,
                      model.requant_sat[s]);
      cp.read_stream_counter(s, CntOutDrop, value);
      compare_counter($sformatf("stream %0d output drops", s), value, scoreboard.missing[s]);
    end
    cp.read_counter(RegCntFilled, value);
    cp.read_time(time_base);
    compare_counter("filled slots", value, tracker.fills_below(time_base));
    ebc_tb_log::info($sformatf(
                     "%s: %0d packets matched, %0d chunks missing, %0d slots filled",
                     name,
                     scoreboard.total_matched(),
                     total_missing(),
                     value
                     ));
  endtask

  function int unsigned total_missing();
    int unsigned total;
    total = 0;
    for (int s = 0; s < num_streams; s++) total += scoreboard.missing[s];
    return total;
  endfunction

  function void compare_counter(string what, longint unsigned seen, longint unsigned expected);
    if (seen != expected)
      ebc_tb_log::error($sformatf("%s: %s counter is %0d, expected %0d", name, what, seen, expected
                        ));
  endfunction
endclass
