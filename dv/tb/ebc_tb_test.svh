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
  endfunction

  function void add_env(ebc_tb_env env);
    envs.push_back(env);
  endfunction

  function longint unsigned nmax();
    return longint'(1) << max_log2n;
  endfunction

  task run();
    ebc_tb_log::info($sformatf("test %s, seed %0d, %0d node(s), %0d streams, MaxLog2N %0d", name,
                               seed, num_nodes, num_streams, max_log2n));
    foreach (envs[i]) envs[i].start_processes();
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

  task body();
    case (name)
      "top_basic", "top_full13": test_basic();
      "top_gap": test_gap();
      "top_delay_cross": test_delay_cross();
      "top_backpressure": test_backpressure();
      "top_fmt4": test_fmt4();
      "top_ingest_reset": test_ingest_reset();
      "top_core_reset": test_core_reset();
      "top_first_access": test_first_access();
      "top_stale_beat": test_stale_beat();
      "ring_basic": test_ring();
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
        envs[i].last_tap = 5;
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
    if (value != 0) ebc_tb_log::error($sformatf("IRQ_MASK reads 0x%08h after a refused write", value));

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
    ebc_tb_log::info($sformatf("gap of counts %0d to %0d", from, from + 127));
    env.wait_count(start + 11 * nmax());
    if (env.tracker.fills_below(from + 128) - env.tracker.fills_below(from) != 128)
      ebc_tb_log::error("the gap did not reach the model as 128 filled slots");

    // Step the gateway latency up by 12 samples and back, which loses 11 or 12 counts
    ebc_tb_log::info("gateway latency steps to 12 samples");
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

    // Cross an integer sample in the second valid frame, upward and downward
    cfg[0].delay_diff[0] = ebc_pkg::diff_t'(longint'(2.734375 * 2.0 ** 39));
    cfg[0].delay_diff[1] = ebc_pkg::diff_t'(64'sd1 <<< 46);
    if (num_streams > 1) begin
      cfg[1].delay_diff[0] = ebc_pkg::diff_t'(longint'(3.265625 * 2.0 ** 39));
      cfg[1].delay_diff[1] = -ebc_pkg::diff_t'(64'sd1 <<< 46);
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
    env.finish(4, 8);
    if (env.total_missing() == 0) ebc_tb_log::error("backpressure caused no dropped packet");
    if (env.sink.cut_packets != 0) ebc_tb_log::error("a packet was cut");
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
    env.nif.rst_ingest_n = 1'b0;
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
      if (beat.ingest_generation != env.gateway.ingest_generation) continue;
      if (env.tracker.late(beat) <= longint'(env.tracker.playout - env.tracker.guard)) begin
        resume = beat.count;
        found = 1'b1;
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
    ebc_tb_log::info($sformatf("ingest resumed at count %0d, %0d slots filled, flushed from %0d",
                               resume, filled_after - filled_before, flush_from));
    if (flush_from + 12 < estimate || flush_from > estimate + 12)
      ebc_tb_log::error($sformatf("flush point %0d is outside %0d +- 12", flush_from, estimate));

    // Beats held through the reset are discarded up to TLAST, and whether they are counted is open
    ebc_tb_log::info($sformatf("%0d stale or out-of-window drops counted, %0d late beats sent",
                               (stale_after - stale_before) + (window_after - window_before),
                               late_beats));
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
      ebc_tb_log::error($sformatf("INGEST_CFG reads 0x%08h (PSLVERR %b) right after reset",
                                  read_data, error));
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
    env.nif.rst_ingest_n = 1'b0;
    repeat (100) @(posedge env.nif.clk_ingest);
    env.nif.rst_ingest_n <= 1'b1;
    env.gateway.resume_at(env.gateway.due() + 1);
    accepted_before = env.gateway.accepted_total;
    release_cycle = env.gateway.cycle;
    while (env.gateway.accepted_total == accepted_before && env.gateway.cycle < release_cycle + 64)
      @(posedge env.nif.clk_ingest);
    if (env.gateway.accepted_total == accepted_before)
      ebc_tb_log::error("no beat accepted within 64 ingest cycles of the ingest reset");
    else
      ebc_tb_log::info($sformatf("first beat after the ingest reset accepted after %0d cycles",
                                 env.gateway.cycle - release_cycle));
    env.wait_count(start + 14 * nmax());
    env.cp.read_counter(RegCntStale, stale_after);
    if (stale_after != stale_before)
      ebc_tb_log::error($sformatf("%0d stale beats after a clean ingest reset",
                                  stale_after - stale_before));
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
    env.start_all(ebc_pkg::FmtC8, 16'h0A00, start);

    // No slot is filled once the stream runs
    env.wait_count(start + nmax());
    env.cp.read_counter(RegCntFilled, filled_before);
    env.wait_count(start + 10 * nmax());
    env.cp.read_counter(RegCntFilled, filled_after);
    if (filled_after != filled_before)
      ebc_tb_log::error($sformatf("%0d slots filled in steady state", filled_after - filled_before));
    env.finish(chunks(10) - 2, 8);
  endtask

  task test_ring();
    longint unsigned start[$];
    bring_up_all();

    // Junk and damaged flits on some links must be ignored
    envs[1].nif.link_junk_percent = 5;
    envs[2].nif.link_flip_percent = 20;
    envs[2].nif.link_drop_percent = 30;
    envs[3].nif.link_junk_percent = 2;
    foreach (envs[i]) begin
      longint unsigned at;
      envs[i].start_all(ebc_pkg::FmtC8, 16'h0B00 + 16 * i, at);
      start.push_back(at);
    end
    foreach (envs[i]) begin
      automatic int index = i;
      fork
        begin
          envs[index].wait_count(start[index] + 8 * nmax());
          envs[index].finish(chunks(8) - 2, 8);
        end
      join_none
    end
    wait fork;
    foreach (envs[i])
      ebc_tb_log::info($sformatf("%s: ring outputs busy in %0d cycles", envs[i].name,
                                 envs[i].ring_busy_cycles));
  endtask
endclass
