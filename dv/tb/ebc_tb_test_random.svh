// Single-node random tests

typedef class ebc_tb_test;

// Stream settings over every phase and up to the largest delay rate
class ebc_tb_rand_wide_stream extends ebc_tb_rand_stream;
  bit allow_cross = 1'b1;
  rand int delay_curve;

  // Crossing draws start within cross_margin phases of an integer and move toward it
  int unsigned cross_margin = 64;
  int cross_rate = 16385;
  int cross_rate_limit = 65535;
  int steady_rate_limit = 65535;
  bit cross_soon;
  bit cross_up;
  int unsigned draws = 0;

  // Crossing draws take the largest first difference when set
  bit cross_at_largest = 1'b0;
  bit largest;
  bit log_draws = 1'b0;

  // Solvers of this simulator take a dist as a hard choice of one bucket, which then
  // conflicts with the other constraints, so the crossing is chosen here instead
  function void pre_randomize();
    cross_soon = allow_cross && draws % 2 == 0;
    cross_up = draws % 4 == 0;
    rate_limit = cross_soon ? cross_rate_limit : steady_rate_limit;
    near_integer = cross_soon;
    largest = cross_soon && cross_at_largest;
    draws++;
  endfunction

  constraint c_cross {
    (cross_soon && cross_up) -> (delay_rate >= cross_rate && delay_frac >= 1024 - cross_margin);
    (cross_soon && !cross_up) -> (delay_rate <= -cross_rate && delay_frac < cross_margin);
  }
  constraint c_largest {largest -> (delay_rate == rate_limit || delay_rate == -rate_limit);}

  function void post_randomize();
    if (log_draws)
      ebc_tb_log::info($sformatf(
                       "wide draw %0d: delay %0d + %0d/1024 samples at %0d x 2^-24 per step",
                       draws,
                       delay_whole,
                       delay_frac,
                       delay_rate
                       ));
  endfunction

  function new();
    first_phase = 0;
    phase_span = ebc_pkg::ResamplerPhases;
    rate_limit = 65535;
  endfunction

  // Second difference in units of 2^-72 samples per step squared, inside +-2^-40
  function ebc_pkg::stream_cfg_t wide_cfg();
    ebc_pkg::stream_cfg_t value;
    value = cfg();
    value.delay_diff[2] = ebc_pkg::diff_t'(longint'(delay_curve) <<< 15);
    return value;
  endfunction
endclass

// One step of a single-node random test
class ebc_tb_rand_node_action;
  typedef enum int {
    ActChange,
    ActSegment,
    ActPast,
    ActMisaligned,
    ActDuplicate,
    ActBusy,
    ActCancel,
    ActCancelLate,
    ActStopStart,
    ActGap,
    ActLatency,
    ActStale,
    ActBackpressure,
    ActTable,
    ActRegisters,
    ActIngestReset,
    ActCoreReset
  } action_e;

  localparam int unsigned NumKinds = 17;

  action_e action;
  rand int unsigned ticket;
  rand int unsigned stream;
  rand int unsigned other;
  rand int unsigned lead_frames;
  rand int unsigned wait_chunks;
  rand int unsigned reset_cycles;
  rand int unsigned gap_offset;
  rand int unsigned gap_length;
  rand bit long_gap;
  rand int unsigned latency;
  int unsigned num_streams = 4;
  int unsigned max_latency = 12;
  bit allow_core_reset = 1'b1;

  // The first steps of a run take every kind once, in a random order
  bit forced = 1'b0;
  action_e forced_action;

  int unsigned ticket_limit;

  // Weight of each kind of step
  function int unsigned weight(int unsigned kind);
    if (!allow_core_reset && kind == int'(ActCoreReset)) return 0;
    case (action_e'(kind))
      ActChange: return 5;
      ActSegment, ActStopStart, ActGap, ActBackpressure: return 2;
      default: return 1;
    endcase
  endfunction

  // Draw a ticket over the summed weights and map it to a kind afterwards, because this
  // simulator solves a dist as a hard choice of one bucket, which the forced kind contradicts
  function void pre_randomize();
    ticket_limit = 0;
    for (int unsigned k = 0; k < NumKinds; k++) ticket_limit += weight(k);
  endfunction

  constraint c_ticket {ticket < ticket_limit;}
  constraint c_streams {
    stream inside {[0 : 3]};
    other inside {[0 : 3]};
    stream < num_streams;
    other < num_streams;
    other != stream;
  }
  constraint c_times {
    lead_frames inside {[0 : 3]};
    wait_chunks inside {[4 : 24]};
    reset_cycles inside {[20 : 200]};
  }

  // Short gaps and gaps past the loss-of-lock limit, off the chunk grid
  constraint c_gap {
    gap_offset inside {[1 : 1023]};
    !long_gap -> gap_length inside {[1 : 200]};
    long_gap -> gap_length inside {[ebc_pkg::LossOfLockDefault + 1 : 600]};
  }
  constraint c_latency {latency inside {[1 : max_latency]};}

  function void post_randomize();
    int unsigned left;
    if (forced) begin
      action = forced_action;
      return;
    end
    left = ticket;
    for (int unsigned k = 0; k < NumKinds; k++) begin
      if (left < weight(k)) begin
        action = action_e'(k);
        return;
      end
      left -= weight(k);
    end
  endfunction
endclass

class ebc_tb_test_random;
  localparam bit [15:0] RegStreamIngestBase = 16'h0380;
  localparam bit [15:0] StreamIngestStride = 16'h0010;

  ebc_tb_test test;
  ebc_tb_env env;
  string name;
  longint unsigned seed;
  int unsigned num_streams;
  int unsigned max_log2n;
  int unsigned steps = 9;
  bit wide = 1'b0;
  int wide_stream = -1;
  bit stopped = 1'b0;
  int unsigned playout;
  int unsigned absorbed;
  ebc_tb_rand_node_action::action_e kinds[$];

  ebc_tb_rand_wide_stream stream_rand;
  ebc_tb_rand_wide_stream wide_rand;
  ebc_tb_rand_backpressure backpressure;
  ebc_tb_rand_node_action step;

  // Drops of each stream since the last core reset
  longint unsigned stale_by_stream[4];
  longint unsigned window_by_stream[4];
  longint unsigned stale_total;
  longint unsigned window_total;

  function new(ebc_tb_test test, string name, longint unsigned seed, ebc_tb_env env,
               int unsigned num_streams, int unsigned max_log2n);
    this.test = test;
    this.name = name;
    this.seed = seed;
    this.env = env;
    this.num_streams = num_streams;
    this.max_log2n = max_log2n;
  endfunction

  static task run_random(ebc_tb_test test, string name, longint unsigned seed,
                         ebc_tb_env envs[$], int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_random random_test;
    if (envs.size() != 1) begin
      ebc_tb_log::error($sformatf("%s needs the single-node harness", name));
      return;
    end
    random_test = new(test, name, seed, envs[0], num_streams, max_log2n);
    random_test.body();
  endtask

  function longint unsigned nmax();
    return longint'(1) << max_log2n;
  endfunction

  task body();
    longint unsigned start;
    void'($value$plusargs("STEPS=%d", steps));
    void'($value$plusargs("WIDE=%d", wide));
    void'($value$plusargs("WIDE_STREAM=%d", wide_stream));
    if (wide || wide_stream >= int'(num_streams)) wide_stream = -1;
    process::self().srandom(int'(seed));
    stream_rand = new();
    stream_rand.max_log2n = max_log2n;
    backpressure = new();
    step = new();
    step.num_streams = num_streams;
    env.scoreboard.allow_drops = 1'b1;

    // Create the wide generator last, so that the other generators keep their seeds
    if (wide_stream >= 0) begin
      wide_rand = new();
      wide_rand.max_log2n = max_log2n;
      wide_rand.cross_at_largest = 1'b1;
      wide_rand.log_draws = 1'b1;
    end

    // Draw the playout from 8 to 48. The interface specification allows 2 to 48, but it bounds
    // the time from a beat's transfer to the head of the FIFO only for the lock packet, and every
    // later beat crosses through the data FIFO's synchronizers, so the tracker decides a beat
    // only when it is at least 8 samples inside the playout. Below 8 every beat is undecided.
    playout = 8 + int'(mix64(seed ^ 64'h700) % 41);

    // A latency step that the playout absorbs keeps that margin of 8, and 2 more samples, by
    // which the gateway can trail its schedule after a small step back
    absorbed = playout > 10 ? playout - 10 : 0;
    step.max_latency = absorbed > 0 ? absorbed : 1;
    ebc_tb_log::info($sformatf(
                     "%s: %0d steps, playout %0d, %s delays",
                     name,
                     steps,
                     playout,
                     wide ? "wide" : (wide_stream >= 0 ? $sformatf("banded, stream %0d wide",
                                                                  wide_stream) : "banded")
                     ));

    // Load every resampler phase for wide delays, which takes about 680,000 cycles, or else
    // the 48 phases around an integer. Steady delays then stay in phases 16 to 23 with slow
    // rates, and crossing ones start within 8 phases of the integer and move 250 to 400
    // units per step, so that they cross within about 34,000 samples.
    if (wide) begin
      env.first_phase = 0;
      env.last_phase  = ebc_pkg::ResamplerPhases - 1;
    end else begin
      env.first_phase = ebc_pkg::ResamplerPhases - 16;
      env.last_phase = 31;
      stream_rand.first_phase = 16;
      stream_rand.phase_span = 8;
      stream_rand.steady_rate_limit = 20;
      stream_rand.cross_margin = 8;
      stream_rand.cross_rate = 250;
      stream_rand.cross_rate_limit = 400;

      // One stream alone takes the whole table, about a quarter of the cost of a broadcast,
      // and draws delays over every phase with crossings at the largest first difference
      if (wide_stream >= 0) begin
        env.own_phases = 4'(1 << wide_stream);
        env.own_first_phase[wide_stream] = 0;
        env.own_last_phase[wide_stream] = ebc_pkg::ResamplerPhases - 1;
      end
    end
    if (max_log2n > 10) begin
      env.first_tap = 7;
      env.last_tap = 7;
      env.branches = 2048;
      env.gain_channels = 1024;
    end
    power_up();
    forget_counts();
    start_all(start);
    if (stopped) return;

    // Take every kind of step once first, from kind 9 on odd seeds, then draw freely, so that
    // two short seeds of nine steps each cover every kind
    kinds.delete();
    for (int k = 0; k <= int'(ebc_tb_rand_node_action::ActCoreReset); k++)
      kinds.push_back(ebc_tb_rand_node_action::action_e'((k + 9 * int'(seed % 2)) %
                                                          (int'(ebc_tb_rand_node_action::ActCoreReset) + 1)));
    if (steps < kinds.size())
      ebc_tb_log::info($sformatf("%0d steps leave %0d kinds of step out", steps,
                                 kinds.size() - steps));

    for (int unsigned index = 1; index <= steps; index++) begin
      longint unsigned stale_before;
      longint unsigned window_before;
      bit [3:0] steady_before;
      step.forced = index <= kinds.size();
      if (step.forced) step.forced_action = kinds[index-1];
      if (!drawn(step.randomize(), "step")) return;
      pick_streams();
      ebc_tb_log::info($sformatf(
                       "random step %0d of %0d: %s on stream %0d",
                       index,
                       steps,
                       step.action.name(),
                       step.stream
                       ));
      stale_before  = env.tracker.stale;
      window_before = env.tracker.out_of_window;
      steady_before = running_mask();
      case (step.action)
        ebc_tb_rand_node_action::ActChange: change(1'b0);
        ebc_tb_rand_node_action::ActSegment: change(1'b1);
        ebc_tb_rand_node_action::ActPast: arm_past();
        ebc_tb_rand_node_action::ActMisaligned: arm_misaligned();
        ebc_tb_rand_node_action::ActDuplicate: arm_duplicate();
        ebc_tb_rand_node_action::ActBusy: arm_busy();
        ebc_tb_rand_node_action::ActCancel: cancel_in_time();
        ebc_tb_rand_node_action::ActCancelLate: cancel_late();
        ebc_tb_rand_node_action::ActStopStart: stop_start();
        ebc_tb_rand_node_action::ActGap: gap();
        ebc_tb_rand_node_action::ActLatency: latency_step(1'b0);
        ebc_tb_rand_node_action::ActStale: begin
          settle_enables();
          steady_before = running_mask();
          latency_step(1'b1);
        end
        ebc_tb_rand_node_action::ActBackpressure: output_backpressure();
        ebc_tb_rand_node_action::ActTable: table_traffic();
        ebc_tb_rand_node_action::ActRegisters: register_traffic();
        ebc_tb_rand_node_action::ActIngestReset: begin
          settle_enables();
          steady_before = running_mask();
          env.ingest_reset(step.reset_cycles);
        end
        ebc_tb_rand_node_action::ActCoreReset: core_reset();
        default: ;
      endcase
      if (stopped) return;
      env.wait_count(env.tracker.time_base_estimate() + step.wait_chunks * ebc_pkg::ChunkSamples);
      if (step.action != ebc_tb_rand_node_action::ActCoreReset)
        attribute_drops(stale_before, window_before, steady_before);
    end

    env.wait_count(env.tracker.time_base_estimate() + 2 * nmax());
    env.finish(2, 0);
    sample_corners();
    compare_all_counters();
  endtask

  // Reset the node, write the playout before the first lock and load the tables
  task power_up();
    $assertoff;
    #1;
    env.assert_resets();
    repeat (4) @(posedge env.nif.clk_core);
    $asserton;
    env.sink.armed = 1'b1;
    env.tracker.playout = playout;
    env.power_on();
    env.restore_playout();
    env.bring_up();
  endtask

  // Start every stream with fresh random settings
  task start_all(output longint unsigned start);
    int unsigned streams[$];
    for (int s = 0; s < num_streams; s++) begin
      ebc_tb_rand_wide_stream settings;
      settings = rand_for(s);
      if (!drawn(settings.randomize(), "stream settings")) return;
      env.cp.write_stream(s, settings.wide_cfg());
      streams.push_back(s);
    end
    env.cp.start_streams(streams, start);
  endtask

  // The wide stream draws from its own generator
  function ebc_tb_rand_wide_stream rand_for(int unsigned stream);
    return wide_rand != null && int'(stream) == wide_stream ? wide_rand : stream_rand;
  endfunction

  // Streams that run with no arm that changes their enable
  function bit [3:0] running_mask();
    bit [3:0] mask;
    mask = '0;
    for (int s = 0; s < num_streams; s++)
      if (env.cp.cfg[s].enable && env.cp.commit.active_cfg(s).enable) mask[s] = 1'b1;
    return mask;
  endfunction

  // Wait for the starts and stops in flight, so that drops can be charged to streams
  task settle_enables();
    for (int s = 0; s < num_streams; s++)
      if (env.cp.cfg[s].enable != env.cp.commit.active_cfg(s).enable) env.cp.wait_released(s);
  endtask

  // Take up the releases that are due, then move the step to streams with no arm
  task pick_streams();
    longint unsigned now;
    env.cp.read_time(now);
    for (int s = 0; s < num_streams; s++) begin
      bit held;
      bit due;
      held = 1'b0;
      due  = 1'b1;
      foreach (env.cp.commit.arms[i]) begin
        if (!env.cp.commit.arms[i].streams[s]) continue;
        held = 1'b1;
        if (env.cp.commit.release_count(env.cp.commit.arms[i]) + 64 > now) due = 1'b0;
      end
      if (held && due) env.cp.wait_released(s);
    end
    step.stream = free_stream(step.stream, num_streams);
    step.other  = free_stream(step.other, step.stream);
  endtask

  // The first stream from preferred on that no arm holds, other than avoid
  function int unsigned free_stream(int unsigned preferred, int unsigned avoid);
    for (int k = 0; k < num_streams; k++) begin
      int unsigned stream;
      stream = (preferred + k) % num_streams;
      if (stream != avoid && !env.cp.commit.stream_locked(stream)) return stream;
    end
    for (int k = 0; k < num_streams; k++)
      if ((preferred + k) % num_streams != avoid) return (preferred + k) % num_streams;
    return preferred;
  endfunction

  // Charge the drops of a step to the streams that ran through all of it
  function void attribute_drops(longint unsigned stale_before, longint unsigned window_before,
                                bit [3:0] steady_before);
    longint unsigned stale;
    longint unsigned window;
    bit [3:0] steady_after;
    stale = env.tracker.stale - stale_before;
    window = env.tracker.out_of_window - window_before;
    steady_after = running_mask();
    if (stale == 0 && window == 0) return;
    for (int s = 0; s < num_streams; s++) begin
      if (steady_before[s] && steady_after[s]) begin
        stale_by_stream[s] += stale;
        window_by_stream[s] += window;
      end else if (steady_before[s] != steady_after[s]) begin
        ebc_tb_log::error($sformatf(
                          "stream %0d started or stopped during %0d stale and %0d early beats",
                          s,
                          stale,
                          window
                          ));
      end
    end
  endfunction

  // Start counting again from the core reset, which clears every counter of the node
  function void forget_counts();
    env.cp.arms_refused = 0;
    for (int s = 0; s < 4; s++) begin
      env.scoreboard.missing[s] = 0;
      stale_by_stream[s] = 0;
      window_by_stream[s] = 0;
    end
  endfunction

  // New settings for one stream, with a new segment or with the model running on
  task change(bit segment);
    ebc_pkg::stream_cfg_t cfg;
    ebc_pkg::stream_cfg_t old_cfg;
    ebc_tb_rand_wide_stream settings;
    longint unsigned at;
    longint unsigned grid;
    int unsigned reason;
    env.cp.wait_released(step.stream);
    old_cfg = env.cp.cfg[step.stream];
    settings = rand_for(step.stream);
    if (!drawn(settings.randomize(), "stream settings")) return;
    if (segment) begin
      cfg = old_cfg;
      cfg.delay_diff = settings.wide_cfg().delay_diff;
      cfg.phase_diff = settings.wide_cfg().phase_diff;
      cfg.epoch = settings.epoch;
      cfg.model_load = 1'b1;
    end else begin
      cfg = settings.wide_cfg();
      cfg.enable = old_cfg.enable;
      cfg.model_load = settings.dither;
    end
    grid = env.cp.landing_grid(old_cfg.log2n, cfg.log2n);
    env.cp.next_landing(grid, at);
    at = test.free_count(env, at + step.lead_frames * grid, grid);
    env.cp.change_stream(step.stream, cfg, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, segment ? "segment load" : "settings change");
  endtask

  // An arm in the past, refused and changing nothing
  task arm_past();
    longint unsigned now;
    int unsigned reason;
    env.cp.wait_released(step.stream);
    env.cp.read_time(now);
    env.cp.arm(4'(1 << step.stream), '0, next_multiple(now, 8192) - 8192 * (1 + step.lead_frames),
               reason);
    expect_reason(reason, ebc_ref_commit::ReasonPast, "arm in the past");
  endtask

  // An arm off the chunk grid, and an arm that names no target
  task arm_misaligned();
    longint unsigned at;
    int unsigned reason;
    env.cp.wait_released(step.stream);
    env.cp.next_landing(8192, at);
    env.cp.arm(4'(1 << step.stream), '0, at + 256, reason);
    expect_reason(reason, ebc_ref_commit::ReasonStreamAlign, "misaligned arm");
    env.cp.arm('0, '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonTargets, "arm without targets");
  endtask

  // Two streams asking for one count, the second refused
  task arm_duplicate();
    ebc_pkg::stream_cfg_t cfg;
    longint unsigned at;
    int unsigned reason;
    env.cp.wait_released(step.stream);
    env.cp.wait_released(step.other);
    cfg = env.cp.cfg[step.stream];
    cfg.epoch = cfg.epoch + 16'h0101;
    cfg.model_load = 1'b0;
    env.cp.write_stream(step.stream, cfg);
    env.cp.next_landing(8192, at);
    env.cp.arm(4'(1 << step.stream), '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "first arm");
    env.cp.arm(4'(1 << step.other), '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonDuplicate, "second arm at the same count");
  endtask

  // A second arm of a stream whose first arm is still pending
  task arm_busy();
    ebc_pkg::stream_cfg_t cfg;
    longint unsigned at;
    int unsigned reason;
    env.cp.wait_released(step.stream);
    cfg = env.cp.cfg[step.stream];
    cfg.epoch = cfg.epoch + 16'h0011;
    cfg.model_load = 1'b0;
    env.cp.write_stream(step.stream, cfg);
    env.cp.next_landing(8192, at);
    env.cp.arm(4'(1 << step.stream), '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "first arm");
    env.cp.arm(4'(1 << step.stream), '0, at + 8192, reason);
    expect_reason(reason, ebc_ref_commit::ReasonBusy, "arm of a locked stream");
  endtask

  // An arm that is cancelled in time, then a cancel that finds no arm
  task cancel_in_time();
    ebc_pkg::stream_cfg_t cfg;
    ebc_tb_rand_wide_stream settings;
    longint unsigned at;
    int unsigned reason;
    env.cp.wait_released(step.stream);
    settings = rand_for(step.stream);
    if (!drawn(settings.randomize(), "stream settings")) return;
    cfg = settings.wide_cfg();
    cfg.enable = env.cp.cfg[step.stream].enable;
    env.cp.write_stream(step.stream, cfg);
    env.cp.next_landing(8192, at);
    at = test.free_count(env, at + 8192, 8192);
    env.cp.arm(4'(1 << step.stream), '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "arm to cancel");
    env.cp.cancel(at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "cancel");
    env.cp.cancel(at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonNoArm, "second cancel");
  endtask

  // A cancel within 256 samples of the landing, refused, and the arm lands
  task cancel_late();
    ebc_pkg::stream_cfg_t cfg;
    longint unsigned at;
    int unsigned reason;
    env.cp.wait_released(step.stream);
    cfg = env.cp.cfg[step.stream];
    cfg.epoch = cfg.epoch + 16'h0021;
    cfg.model_load = 1'b0;
    env.cp.write_stream(step.stream, cfg);
    env.cp.next_landing(8192, at);
    env.cp.arm(4'(1 << step.stream), '0, at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonOk, "arm to cancel late");
    env.wait_count(at - 128);
    env.cp.cancel(at, reason);
    expect_reason(reason, ebc_ref_commit::ReasonTooLate, "late cancel");
  endtask

  // Stop a stream and start it again with new settings
  task stop_start();
    longint unsigned stop;
    longint unsigned start;
    ebc_tb_rand_wide_stream settings;
    settings = rand_for(step.stream);
    if (!env.cp.cfg[step.stream].enable) begin
      if (!drawn(settings.randomize(), "stream settings")) return;
      env.cp.start_stream(step.stream, settings.wide_cfg(), start);
      return;
    end
    env.cp.stop_stream(step.stream, stop);
    if (stop == '1) return;
    env.wait_count(stop + ebc_pkg::ChunkSamples * (1 + step.lead_frames));
    if (!drawn(settings.randomize(), "stream settings")) return;
    env.cp.start_stream(step.stream, settings.wide_cfg(), start);
  endtask

  // Leave out counts from inside a chunk, sometimes past the loss-of-lock limit
  task gap();
    longint unsigned from;
    from = env.gateway.due() + 256 + step.gap_offset;
    if (from % 256 == 0) from++;
    env.gateway.skip(from, from + step.gap_length);
    env.coverage.sample_impairment(0);
    env.coverage.sample_corner(2);
    ebc_tb_log::info($sformatf("gap of counts %0d to %0d", from, from + step.gap_length - 1));
    env.wait_count(from + step.gap_length + 64);
  endtask

  // A latency step that the playout absorbs, or one that makes beats stale for a while
  task latency_step(bit stale);
    int unsigned latency;
    if (!stale && absorbed == 0) begin
      ebc_tb_log::info($sformatf("playout %0d leaves no room for a latency step it absorbs",
                                 playout));
      return;
    end
    latency = stale ? playout + 20 : step.latency;
    env.coverage.sample_impairment(1);
    ebc_tb_log::info($sformatf("gateway latency steps to %0d samples", latency));
    env.gateway.latency = latency;
    env.wait_count(env.tracker.time_base_estimate() + (stale ? 100 : nmax()));
    env.gateway.latency = 0;
    env.wait_count(env.tracker.time_base_estimate() + 600);
  endtask

  task output_backpressure();
    int unsigned missing_before;
    if (!drawn(backpressure.randomize(), "backpressure")) return;

    // The first backpressure step of a run stalls long enough to drop
    if (step.forced && backpressure.stall < 20000) backpressure.stall += 20000;
    ebc_tb_log::info($sformatf(
                     "backpressure %0d%% for %0d cycles, stall %0d",
                     backpressure.low_percent,
                     backpressure.duration,
                     backpressure.stall
                     ));
    missing_before = env.total_missing();
    env.coverage.sample_impairment(backpressure.stall > 0 ? 4 : 3);
    env.sink.low_percent = backpressure.low_percent;
    if (backpressure.stall > 0) env.sink.stall(backpressure.stall);
    repeat (backpressure.duration + backpressure.stall) @(posedge env.nif.clk_core);
    env.sink.low_percent = 0;

    // Drops show once a later packet of the stream arrives
    env.wait_count(env.tracker.time_base_estimate() + 2 * nmax() + 2048);
    if (env.total_missing() > missing_before) env.coverage.sample_corner(4);
  endtask

  // Table traffic: the free gain bank is accepted, the static tables of a running stream refused
  task table_traffic();
    bit free_bank;
    int unsigned phase;
    free_bank = !env.cp.commit.active_cfg(step.stream).gain_bank;
    env.cp.load_gains(4'(1 << step.stream), free_bank, mix64(seed ^ 64'(step.gap_offset)),
                      env.gain_channels);
    phase = step.gap_offset;
    env.cp.load_resampler(4'(1 << step.stream), phase, phase);
    env.cp.load_prototype(4'(1 << step.stream), step.lead_frames, step.lead_frames, 8);
    if (env.cp.commit.static_table_refused(step.stream)) begin
      env.coverage.sample_refused(1);
      env.coverage.sample_refused(2);
    end
  endtask

  // Register traffic while the streams run, each read compared with the mirror
  task register_traffic();
    bit [31:0] value;
    bit [31:0] written;
    bit [31:0] banks;
    env.cp.read(RegNodeId, value);
    if (value != env.node) ebc_tb_log::error($sformatf("NODE_ID reads %0d", value));
    written = 32'(mix64(seed ^ 64'(step.gap_offset))) & 32'h0000_0FFF;
    env.cp.write(RegIrqMask, written);
    env.cp.read(RegIrqMask, value);
    if (value != written)
      ebc_tb_log::error($sformatf("IRQ_MASK reads 0x%08h, written 0x%08h", value, written));
    env.cp.write(RegIrqMask, 32'h0);
    env.cp.write_expect_error(RegIrqMask, 32'hFFFF_FFFF, 4'b0111);
    env.cp.read(RegIrqMask, value);
    if (value != 0) ebc_tb_log::error($sformatf("IRQ_MASK reads 0x%08h after a refused write", value));
    for (int s = 0; s < num_streams; s++) begin
      if (env.cp.commit.stream_locked(s)) continue;
      env.cp.check_shadow(s, "while the streams run");
    end
    env.cp.read(RegActiveBanks, banks);
    for (int s = 0; s < num_streams; s++)
      if (!env.cp.commit.stream_locked(s) && banks[s] != env.cp.commit.active[s])
        ebc_tb_log::error($sformatf("ACTIVE_BANKS bit %0d is %b", s, banks[s]));
    env.check_time();
  endtask

  // Core reset in traffic, an arm before the lock, then the bring-up again with the whole table
  task core_reset();
    longint unsigned start;
    int unsigned reason;

    // Take the crossings of the model that the reset replaces
    sample_corners();

    // Start no packet after the current one, so that the node stays unlocked after the reset
    env.gateway.pause_at(env.gateway.due() + 16);
    env.core_reset(step.reset_cycles);
    forget_counts();
    env.cp.poll(RegLock, 32'h2, 32'h2, 20000, "RAMs ready");
    env.cp.time_locked = 1'b0;
    env.cp.arm(4'(1 << step.stream), '0, 64'd65536, reason);
    env.cp.time_locked = 1'b1;
    expect_reason(reason, ebc_ref_commit::ReasonUnlocked, "arm before the lock");
    env.gateway.resume_at(env.gateway.due() + 1);
    env.bring_up();
    start_all(start);
  endtask

  // Integer crossings inside frames, from the model's own count
  function void sample_corners();
    for (int s = 0; s < num_streams; s++) begin
      ebc_tb_log::info($sformatf(
                       "stream %0d crossed %0d integers up and %0d down inside frames",
                       s,
                       env.model.streams[s].crossings_up,
                       env.model.streams[s].crossings_down
                       ));
      if (env.model.streams[s].crossings_up > 0) env.coverage.sample_corner(0);
      if (env.model.streams[s].crossings_down > 0) env.coverage.sample_corner(1);
    end
  endfunction

  // Every counter of the node against the model, the tracker and the mirrors
  task compare_all_counters();
    longint unsigned lost_lock;
    lost_lock = env.tracker.long_fill_runs(ebc_pkg::LossOfLockDefault);
    if (lost_lock > 0) env.coverage.sample_loss_of_lock(lost_lock);
    test.predict_counters(env, 0, 0, lost_lock);
    for (int s = 0; s < num_streams; s++) begin
      bit [15:0] base;
      longint unsigned fills;
      fills = 0;
      foreach (env.cp.runs[s][i])
        fills += env.tracker.fills_below(env.cp.runs[s][i].stop) -
            env.tracker.fills_below(env.cp.runs[s][i].start);
      base = RegStreamIngestBase + StreamIngestStride * 16'(s);
      test.predicted[base] = fills;
      test.predicted[base+16'h4] = stale_by_stream[s];
      test.predicted[base+16'h8] = window_by_stream[s];
    end
    ebc_tb_log::info($sformatf(
                     "predicted %0d fills, %0d stale, %0d early, %0d loss of lock, %0d refused",
                     env.tracker.fills_below('1),
                     env.tracker.stale,
                     env.tracker.out_of_window,
                     lost_lock,
                     env.cp.arms_refused
                     ));
    test.compare_counters(env, 1'b0, "at the end");
  endtask

  // A draw that fails to solve ends the test, because its fields were never drawn
  function bit drawn(int result, string what);
    if (result == 1) return 1'b1;
    ebc_tb_log::error($sformatf("%s failed to randomize, the test stops", what));
    stopped = 1'b1;
    return 1'b0;
  endfunction

  function void expect_reason(int unsigned seen, int unsigned expected, string what);
    if (seen != expected)
      ebc_tb_log::error($sformatf("%s returned reason %0d, expected %0d", what, seen, expected));
    if (seen == ebc_ref_commit::ReasonPast) env.coverage.sample_corner(3);
  endfunction
endclass
