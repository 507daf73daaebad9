// Output stream backpressure tests

class ebc_tb_test_output extends ebc_tb_test_ring;
  localparam int unsigned TailDeadline = 200;
  localparam int unsigned ChunkCycles = ebc_pkg::ChunkSamples * 7 / 4;

  // The packetizer specification gives 2,560 cycles of TREADY low without
  // loss for four streams in 8+8 and no beams, at any phase of the chunk
  localparam int unsigned AbsorbCycles = 2560;
  localparam int unsigned AbsorbTrials = 16;

  // A dump region holds two dump packets of every stream, which is one whole
  // dump at 1,024 points, so a stall must span two dumps to drop one
  localparam int unsigned DumpPeriodCycles = ebc_pkg::SpecMinSamples * 7 / 4;

  // An antenna header can wait behind a dump turn and a beam turn for each
  // earlier packet of its chunk, so the latency spread allows both
  localparam int unsigned TailSpread = 8 + 4 * (ebc_pkg::SpecBeatsFull + 1) +
      4 * (ebc_pkg::AntennaBeatsC8 + 1);

  ebc_tb_test_spectrometer spec;
  ebc_tb_env env;

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    super.new(name, seed, envs, num_streams, max_log2n);
    env  = envs[0];
    spec = new(name, seed, envs, num_streams, max_log2n);
  endfunction

  static task run_output(string name, longint unsigned seed, ebc_tb_env envs[$],
                         int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_output test;
    test = new(name, seed, envs, num_streams, max_log2n);
    if (name == "ring_output_ready") begin
      if (envs.size() != 4 || num_streams != 4)
        ebc_tb_log::error($sformatf("%s needs the four-node harness with four streams", name));
      else test.test_ring_ready();
      return;
    end
    if (envs.size() != 1 || num_streams != 4) begin
      ebc_tb_log::error($sformatf("%s needs the single-node harness with four streams", name));
      return;
    end
    case (name)
      "top_output_absorb": test.test_absorb();
      "top_output_ready": test.test_ready();
      "top_output_spec_drop": test.test_spec_drop();
      "top_output_mixed": test.test_mixed();
      default: ebc_tb_log::error($sformatf("no output test named %s", name));
    endcase
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge env.nif.clk_core);
  endtask

  // Read STATUS.out_drop and compare it with what the drops seen so far require
  task expect_out_drop(bit expected, string when);
    bit [31:0] status;
    env.cp.read(RegStatus, status);
    if (status[EBC_STATUS_OUT_DROP_SHIFT] != expected)
      ebc_tb_log::error($sformatf("STATUS.out_drop reads %0d %s, expected %0d",
                                  status[EBC_STATUS_OUT_DROP_SHIFT], when, expected));
  endtask

  task check_irq(bit expected, string when);
    wait_cycles(2);
    if (env.cp.vif.irq !== expected)
      ebc_tb_log::error($sformatf("irq_o is %b %s, expected %b", env.cp.vif.irq, when, expected));
  endtask

  // The set bit raises irq_o only with its enable, and a W1C write clears both
  task check_out_drop_irq(string what);
    expect_out_drop(1'b1, $sformatf("after %s", what));
    check_irq(1'b0, $sformatf("after %s with IRQ_MASK clear", what));
    env.cp.write(RegIrqMask, EBC_IRQ_MASK_OUT_DROP_MASK);
    check_irq(1'b1, $sformatf("after %s with IRQ_MASK.out_drop set", what));
    env.cp.write(RegStatus, EBC_STATUS_OUT_DROP_MASK);
    expect_out_drop(1'b0, $sformatf("after the W1C write that follows %s", what));
    check_irq(1'b0, $sformatf("after the W1C write that follows %s", what));
    env.cp.write(RegIrqMask, 32'h0);
  endtask

  function int unsigned antenna_missing();
    return env.total_missing();
  endfunction

  function int unsigned dumps_missing();
    int unsigned total;
    total = 0;
    for (int s = 0; s < num_streams; s++) total += env.scoreboard.spec_missing[s];
    return total;
  endfunction

  function int unsigned dumps_matched();
    int unsigned total;
    total = 0;
    for (int s = 0; s < num_streams; s++) total += env.scoreboard.spec_matched[s];
    return total;
  endfunction

  // Beam units missing at the sink, by the link of their engine
  function void beams_missing(output int unsigned dropped[2]);
    dropped = '{0, 0};
    for (int f = 0; f < ebc_pkg::NumFlows; f++) begin
      if (!planned[f/4] || f % 4 >= num_streams) continue;
      dropped[int'(plan[0][f/4].dir)] += env.scoreboard.beam_dropped[f].size();
    end
  endfunction

  // Counters of the packet kinds that the test must not drop
  task expect_counter_zero(bit [15:0] address, string what);
    longint unsigned value;
    env.cp.read_counter(address, value);
    env.compare_counter(what, value, 0);
  endtask

  // At least two chunk boundaries of four streams in 8+8 (120 beats) are
  // complete when a stall of the stated length ends, and the specification
  // sends them back to back at one beat per cycle
  localparam int unsigned BacklogBeats = 100;

  task check_back_to_back(int unsigned trial);
    int unsigned beats;
    while (env.sink.vif.tready !== 1'b1) wait_cycles(1);
    beats = 0;
    while (beats < BacklogBeats) begin
      wait_cycles(1);
      if (env.sink.vif.tvalid === 1'b1 && env.sink.vif.tready === 1'b1) begin
        beats++;
        continue;
      end
      ebc_tb_log::error($sformatf(
                        "stall %0d: TVALID %b TREADY %b after %0d beats of the backlog",
                        trial, env.sink.vif.tvalid, env.sink.vif.tready, beats));
      return;
    end
  endtask

  // Four streams in 8+8 take every stall of the stated length at 16 phases of
  // the chunk, and a longer stall then drops antenna packets alone
  task test_absorb();
    longint unsigned start;
    int unsigned stalls;
    int unsigned matched_before;
    bring_up();
    env.sink.check_antenna_order = 1'b1;
    env.start_all(ebc_pkg::FmtC8, 16'h0E80, start);
    starts.push_back(start);
    env.wait_matched(4 * num_streams);
    env.cp.write(RegIrqMask, 32'h0);
    expect_out_drop(1'b0, "before any stall");

    // Stall at phases 56 cycles apart, each stall followed by 1,080 ready cycles
    matched_before = env.scoreboard.total_matched();
    for (stalls = 0; stalls < AbsorbTrials; stalls++) begin
      env.sink.stall(AbsorbCycles);
      wait_cycles(AbsorbCycles);
      check_back_to_back(stalls);
      wait_cycles(4 * ChunkCycles + ChunkCycles / AbsorbTrials - AbsorbCycles - BacklogBeats);
    end
    wait_cycles(2 * ChunkCycles);
    ebc_tb_log::info($sformatf(
                     "%0d stalls of %0d cycles (%0.2f us), %0d packets matched during them, %0d missing",
                     stalls, AbsorbCycles, real'(AbsorbCycles) / 437.5,
                     env.scoreboard.total_matched() - matched_before, antenna_missing()));
    expect_out_drop(1'b0, "after the stalls of the stated length");

    // A stall of 6,000 cycles runs past the fourth chunk boundary at every phase
    ebc_tb_log::info("holding TREADY low for 6000 cycles with antenna packets alone");
    env.scoreboard.allow_drops = 1'b1;
    env.sink.stall(6000);
    wait_cycles(6000 + 4 * ChunkCycles);
    ebc_tb_log::info($sformatf("%0d antenna packets missing after the long stall",
                               antenna_missing()));
    if (antenna_missing() == 0) ebc_tb_log::error("the long stall dropped no antenna packet");
    check_out_drop_irq("antenna drops alone");

    env.finish(4, 0);
    for (int s = 0; s < num_streams; s++)
      expect_counter_zero(ebc_tb_test_spectrometer::RegSpecCntBase +
                          ebc_tb_test_spectrometer::SpecCntStride * 16'(s) +
                          ebc_tb_test_spectrometer::CntSpecDrop,
                          $sformatf("stream %0d CNT_SPEC_DROP", s));
    for (int link = 0; link < 2; link++)
      expect_counter_zero(RegLinkCntBase + LinkCntStride * 16'(link) + LinkBeamOutDrop,
                          $sformatf("link %0d CNT_LINK_BEAM_OUT_DROP", link));
    if (env.sink.cut_packets != 0)
      ebc_tb_log::error($sformatf("%0d packets were cut", env.sink.cut_packets));
  endtask

  // One TREADY pattern of the walk
  typedef struct {
    ebc_tb_sink::ready_pattern_e pattern;
    int unsigned low_percent;
    int unsigned period;
    int unsigned hold_max;
    int unsigned run_max;
  } ready_step_t;

  task walk_patterns();
    ready_step_t steps[$];
    steps = '{
        '{ebc_tb_sink::ReadySingleLow, 10, 0, 0, 0},
        '{ebc_tb_sink::ReadySingleLow, 60, 0, 0, 0},
        '{ebc_tb_sink::ReadyEveryNth, 0, 2, 0, 0},
        '{ebc_tb_sink::ReadyEveryNth, 0, 3, 0, 0},
        '{ebc_tb_sink::ReadyEveryNth, 0, 5, 0, 0},
        '{ebc_tb_sink::ReadyEveryNth, 0, 8, 0, 0},
        '{ebc_tb_sink::ReadyLowAtLast, 0, 0, 1, 0},
        '{ebc_tb_sink::ReadyLowAtLast, 0, 0, 9, 0},
        '{ebc_tb_sink::ReadyLowAtFirst, 0, 0, 1, 0},
        '{ebc_tb_sink::ReadyLowAtFirst, 0, 0, 9, 0},
        '{ebc_tb_sink::ReadyLowAtBoth, 0, 0, 3, 0},
        '{ebc_tb_sink::ReadyLowAtBoth, 40, 0, 2, 0},
        '{ebc_tb_sink::ReadyRuns, 0, 0, 0, 3},
        '{ebc_tb_sink::ReadyRuns, 0, 0, 0, 12},
        '{ebc_tb_sink::ReadyRuns, 0, 0, 0, 200},
        '{ebc_tb_sink::ReadyRandom, 50, 0, 0, 0}
    };
    foreach (steps[i]) begin
      env.sink.pattern = steps[i].pattern;
      env.sink.low_percent = steps[i].low_percent;
      env.sink.period = steps[i].period;
      env.sink.hold_max = steps[i].hold_max;
      env.sink.run_max = steps[i].run_max;
      ebc_tb_log::info($sformatf(
                       "TREADY %s, low %0d%%, period %0d, hold up to %0d, runs up to %0d",
                       steps[i].pattern.name(), steps[i].low_percent, steps[i].period,
                       steps[i].hold_max, steps[i].run_max));
      wait_cycles(4 * ChunkCycles);
    end
    env.sink.pattern = ebc_tb_sink::ReadyRandom;
    env.sink.low_percent = 0;
  endtask

  // Antenna packets of both formats, dumps at the shortest integration and
  // four tail beams under every TREADY pattern, then one stall that drops
  // every kind
  task test_ready();
    longint unsigned start;
    int unsigned streams[$];
    int unsigned walk_beams[2];
    int unsigned stall_beams[2];
    int unsigned walk_antenna;
    int unsigned walk_dumps;
    int unsigned stall_cycles;
    env.scoreboard.allow_drops = 1'b1;
    env.scoreboard.allow_beam_drops = 1'b1;
    bring_up();
    env.sink.check_antenna_order = 1'b1;

    // Tails in both directions and formats
    add_beam(0, "T", 0, 0, 0);
    add_beam(1, "T", 0, 1, 0);
    add_beam(2, "T", 1, 0, 0);
    add_beam(3, "T", 1, 1, 0);
    deadline_base = TailDeadline;
    make_plan(16'h0F00);
    for (int s = 0; s < num_streams; s++) begin
      spec.write_settings(s, spec.spec_cfg(s, max_log2n, s % 2 == 1 ? ebc_pkg::FmtC4 :
                                           ebc_pkg::FmtC8, 16'h0F10 + s, 0));
      streams.push_back(s);
    end
    env.cp.start_streams(streams, start);
    starts.push_back(start);
    check_plan();
    ring.land_beams(plan, planned, start, beams_at);
    ebc_tb_log::info($sformatf("streams start at %0d, beams land at %0d", start, beams_at));
    env.cp.write(RegIrqMask, 32'h0);

    // Wait for two units of every flow
    for (int unsigned cycle = 0; env.scoreboard.beam_matched < 8 * num_streams; cycle++) begin
      if (cycle == 200000) begin
        ebc_tb_log::error("fewer than two beam packets of every flow after 200000 cycles");
        return;
      end
      wait_cycles(1);
    end
    expect_out_drop(1'b0, "before any backpressure");

    // Walk the patterns, then let a whole dump period pass with TREADY high so
    // that every drop of the walk is known to the scoreboard
    walk_patterns();
    wait_cycles(DumpPeriodCycles + 4 * ChunkCycles);
    walk_antenna = antenna_missing();
    walk_dumps = dumps_missing();
    beams_missing(walk_beams);
    ebc_tb_log::info($sformatf(
                     "after the patterns: %0d antenna, %0d dump and %0d + %0d beam packets missing, %0d boundary beats held, %0d dumps matched",
                     walk_antenna, walk_dumps, walk_beams[0], walk_beams[1],
                     env.sink.boundary_holds, dumps_matched()));
    if (env.sink.boundary_holds == 0) ebc_tb_log::error("no boundary beat was held");
    if (dumps_matched() == 0) ebc_tb_log::error("no dump packet left during the patterns");
    if (walk_antenna + walk_dumps + walk_beams[0] + walk_beams[1] > 0)
      check_out_drop_irq("drops under the patterns");
    else expect_out_drop(1'b0, "after the patterns without a drop");

    // A stall that spans two whole dumps at any phase
    stall_cycles = 2 * DumpPeriodCycles + 2 * ChunkCycles;
    ebc_tb_log::info($sformatf("holding TREADY low for %0d cycles", stall_cycles));
    env.sink.stall(stall_cycles);
    wait_cycles(stall_cycles + DumpPeriodCycles + 4 * ChunkCycles);
    beams_missing(stall_beams);
    ebc_tb_log::info($sformatf(
                     "after the stall: %0d antenna, %0d dump and %0d + %0d beam packets missing",
                     antenna_missing() - walk_antenna, dumps_missing() - walk_dumps,
                     stall_beams[0] - walk_beams[0], stall_beams[1] - walk_beams[1]));
    if (antenna_missing() == walk_antenna) ebc_tb_log::error("the stall dropped no antenna packet");
    if (dumps_missing() == walk_dumps) ebc_tb_log::error("the stall dropped no dump packet");
    for (int link = 0; link < 2; link++)
      if (stall_beams[link] == walk_beams[link])
        ebc_tb_log::error($sformatf("the stall dropped no beam packet of link %0d", link));
    check_out_drop_irq("drops of every kind");

    // Beams off with the drops counted per link, then the streams and dumps
    for (int link = 0; link < 2; link++) ring.beam_out_drops[0][link] = stall_beams[link];
    ring.finish();
    env.finish(0, TailSpread);
    spec.check_spectrometer(2, 1'b1);
    if (env.scoreboard.beam_matched == 0) ebc_tb_log::error("no beam packet matched");
  endtask

  // Antenna packets of four streams in 8+8, dumps of every stream at the
  // shortest integration and two tail beams, one each way, under the TREADY
  // patterns and then under stalls of the stated absorb length. Every kind
  // must keep its order, and after each stall the antenna backlog alone must
  // leave back to back whatever the reader interleaves with it.
  localparam int unsigned MixedTrials = 8;

  task test_mixed();
    longint unsigned start;
    int unsigned streams[$];
    int unsigned walk_beams[2];
    int unsigned stall_beams[2];
    int unsigned antenna_before;
    int unsigned dumps_before;
    int unsigned trial;
    env.scoreboard.allow_drops = 1'b1;
    env.scoreboard.allow_beam_drops = 1'b1;
    bring_up();
    env.sink.check_antenna_order = 1'b1;
    env.sink.check_dump_order = 1'b1;
    env.sink.check_beam_order = 1'b1;

    // Tails of both directions on one deadline
    add_beam(0, "T", 0, 0, 0);
    add_beam(1, "T", 1, 1, 0);
    deadline_base = TailDeadline;
    make_plan(16'h1F40);
    for (int b = 0; b < ebc_pkg::NumBeams; b++) env.sink.beam_engine[b] = int'(plan[0][b].dir);
    for (int s = 0; s < num_streams; s++) begin
      spec.write_settings(s, spec.spec_cfg(s, max_log2n, ebc_pkg::FmtC8, 16'h1F50, 0));
      streams.push_back(s);
    end
    env.cp.start_streams(streams, start);
    starts.push_back(start);
    check_plan();
    ring.land_beams(plan, planned, start, beams_at);
    ebc_tb_log::info($sformatf("streams start at %0d, beams land at %0d", start, beams_at));
    env.cp.write(RegIrqMask, 32'h0);

    // Wait for two units of every flow
    for (int unsigned cycle = 0; env.scoreboard.beam_matched < 4 * num_streams; cycle++) begin
      if (cycle == 200000) begin
        ebc_tb_log::error("fewer than two beam packets of every flow after 200000 cycles");
        return;
      end
      wait_cycles(1);
    end

    // Patterns, then a dump period with TREADY high so that every drop is known
    walk_patterns();
    wait_cycles(DumpPeriodCycles + 4 * ChunkCycles);
    beams_missing(walk_beams);
    antenna_before = antenna_missing();
    dumps_before = dumps_missing();
    ebc_tb_log::info($sformatf(
                     "after the patterns: %0d antenna, %0d dump and %0d + %0d beam packets missing",
                     antenna_before, dumps_before, walk_beams[0], walk_beams[1]));

    // The antenna region is drained before every stall and has its own
    // space, so the stated absorb length loses no antenna packet
    for (trial = 0; trial < MixedTrials; trial++) begin
      env.sink.stall(AbsorbCycles);
      wait_cycles(AbsorbCycles);
      check_back_to_back(trial);
      wait_cycles(4 * ChunkCycles + ChunkCycles / MixedTrials - AbsorbCycles - BacklogBeats);
    end
    wait_cycles(DumpPeriodCycles + 4 * ChunkCycles);
    beams_missing(stall_beams);
    ebc_tb_log::info($sformatf(
                     "%0d stalls of %0d cycles: %0d antenna, %0d dump and %0d + %0d beam packets missing",
                     trial, AbsorbCycles, antenna_missing() - antenna_before,
                     dumps_missing() - dumps_before, stall_beams[0] - walk_beams[0],
                     stall_beams[1] - walk_beams[1]));
    if (antenna_missing() != antenna_before)
      ebc_tb_log::error($sformatf("stalls of %0d cycles dropped %0d antenna packets",
                                  AbsorbCycles, antenna_missing() - antenna_before));
    ebc_tb_log::info($sformatf("order checked on %0d dump and %0d beam packets",
                               env.sink.dumps_ordered, env.sink.beams_ordered));
    if (env.sink.dumps_ordered == 0 || env.sink.beams_ordered == 0)
      ebc_tb_log::error("the order of dump or beam packets was never checked");

    for (int link = 0; link < 2; link++) ring.beam_out_drops[0][link] = stall_beams[link];
    ring.finish();
    env.finish(0, TailSpread);
    spec.check_spectrometer(2, 1'b0);
    if (env.scoreboard.beam_matched == 0) ebc_tb_log::error("no beam packet matched");
  endtask

  // The same walk and stall at the output of a tail node in the ring, whose
  // four tail beams arrive from both sides next to a beam that passes it
  localparam int unsigned TailNode = 3;

  task test_ring_ready();
    ebc_tb_env tail_envs[$];
    ebc_tb_test_spectrometer tail_spec;
    longint unsigned latest;
    int unsigned walk_beams[2];
    int unsigned stall_beams[2];
    int unsigned walk_antenna;
    int unsigned walk_dumps;
    int unsigned stall_cycles;
    int unsigned min_chunks;
    env = envs[TailNode];
    tail_envs.push_back(env);
    tail_spec = new(name, seed, tail_envs, num_streams, max_log2n);
    spec = tail_spec;
    env.scoreboard.allow_drops = 1'b1;
    env.scoreboard.allow_beam_drops = 1'b1;
    bring_up();
    env.sink.check_antenna_order = 1'b1;

    // Tails at node 3 from the west and the east in both formats, and a beam through it
    add_beam(0, "HMMT", 0, 0, 150);
    add_beam(1, "-HMT", 0, 1, 200);
    add_beam(2, "MH-T", 1, 0, 150);
    add_beam(3, "H--T", 1, 1, 200);
    add_beam(4, "THMM", 0, 0, 336);
    make_plan(16'h0F40);

    // Every stream of every node, with the dumps of node 3 at the shortest integration
    latest = 0;
    foreach (envs[n]) begin
      int unsigned streams[$];
      longint unsigned at;
      for (int s = 0; s < num_streams; s++) begin
        ebc_pkg::stream_cfg_t cfg;
        cfg = stream_cfg(n, s);
        if (n == TailNode) begin
          cfg.spec_enable = 1'b1;
          cfg.spec_frames = 16'd0;
          tail_spec.write_settings(s, cfg);
        end else begin
          envs[n].cp.write_stream(s, cfg);
        end
        streams.push_back(s);
      end
      envs[n].cp.start_streams(streams, at);
      starts.push_back(at);
      if (at > latest) latest = at;
    end
    check_plan();
    ring.land_beams(plan, planned, latest, beams_at);
    ebc_tb_log::info($sformatf("streams start by %0d, beams land at %0d", latest, beams_at));
    env.cp.write(RegIrqMask, 32'h0);
    wait_units(2);
    expect_out_drop(1'b0, "at the tail before any backpressure");

    // Walk the patterns at the tail and let a dump period pass with TREADY high
    walk_patterns();
    wait_cycles(DumpPeriodCycles + 4 * ChunkCycles);
    walk_antenna = antenna_missing();
    walk_dumps = dumps_missing();
    beams_missing(walk_beams);
    ebc_tb_log::info($sformatf(
                     "tail after the patterns: %0d antenna, %0d dump and %0d + %0d beam packets missing, %0d boundary beats held, %0d dumps matched",
                     walk_antenna, walk_dumps, walk_beams[0], walk_beams[1],
                     env.sink.boundary_holds, dumps_matched()));
    if (env.sink.boundary_holds == 0) ebc_tb_log::error("no boundary beat was held");
    if (dumps_matched() == 0) ebc_tb_log::error("no dump packet left during the patterns");
    if (walk_antenna + walk_dumps + walk_beams[0] + walk_beams[1] > 0)
      check_out_drop_irq("drops under the patterns");
    else expect_out_drop(1'b0, "after the patterns without a drop");

    // A stall at the tail that spans two whole dumps
    stall_cycles = 2 * DumpPeriodCycles + 2 * ChunkCycles;
    ebc_tb_log::info($sformatf("holding TREADY of node %0d low for %0d cycles", TailNode,
                               stall_cycles));
    env.sink.stall(stall_cycles);
    wait_cycles(stall_cycles + DumpPeriodCycles + 4 * ChunkCycles);
    beams_missing(stall_beams);
    ebc_tb_log::info($sformatf(
                     "tail after the stall: %0d antenna, %0d dump and %0d + %0d beam packets missing",
                     antenna_missing() - walk_antenna, dumps_missing() - walk_dumps,
                     stall_beams[0] - walk_beams[0], stall_beams[1] - walk_beams[1]));
    if (antenna_missing() == walk_antenna) ebc_tb_log::error("the stall dropped no antenna packet");
    if (dumps_missing() == walk_dumps) ebc_tb_log::error("the stall dropped no dump packet");
    for (int link = 0; link < 2; link++)
      if (stall_beams[link] == walk_beams[link])
        ebc_tb_log::error($sformatf("the stall dropped no beam packet of link %0d", link));
    check_out_drop_irq("drops of every kind at the tail");

    // The other nodes never saw backpressure and must have lost nothing
    for (int link = 0; link < 2; link++) ring.beam_out_drops[TailNode][link] = stall_beams[link];
    ring.finish();
    min_chunks = chunks_until(ring.end_unit) > 2 ? chunks_until(ring.end_unit) - 2 : 0;
    fork
      begin
        foreach (envs[i]) begin
          automatic int index = i;
          fork
            envs[index].finish(index == TailNode ? 0 : min_chunks,
                               index == TailNode ? TailSpread : 8);
          join_none
        end
        wait fork;
      end
    join
    tail_spec.check_spectrometer(2, 1'b1);
    if (env.scoreboard.beam_matched == 0) ebc_tb_log::error("no beam packet matched at the tail");
  endtask

  // Dumps of every frame at 8,192 points and a stall shorter than the stated
  // figure drop dump packets and no antenna packet
  task test_spec_drop();
    longint unsigned start;
    int unsigned streams[$];
    int unsigned stall_cycles;
    if (max_log2n != 13) begin
      ebc_tb_log::error($sformatf("%s needs MaxLog2N 13", name));
      return;
    end
    env.scoreboard.allow_spec_drops = 1'b1;
    bring_up();
    env.sink.check_antenna_order = 1'b1;
    for (int s = 0; s < num_streams; s++) begin
      spec.write_settings(s, spec.spec_cfg(s, max_log2n, ebc_pkg::FmtC8, 16'h0E90 + s, 1));
      streams.push_back(s);
    end
    env.cp.start_streams(streams, start);
    starts.push_back(start);
    env.cp.write(RegIrqMask, 32'h0);

    // Wait for the dumps of every stream to flow
    for (int unsigned cycle = 0; dumps_matched() < 8; cycle++) begin
      if (cycle == 300000) begin
        ebc_tb_log::error("fewer than eight dump packets after 300000 cycles");
        return;
      end
      wait_cycles(1);
    end
    expect_out_drop(1'b0, "before the stall");

    // Four streams dump four packets per chunk period, and the dump region holds eight
    stall_cycles = 2000;
    ebc_tb_log::info($sformatf("holding TREADY low for %0d cycles while every stream dumps",
                               stall_cycles));
    env.sink.stall(stall_cycles);
    wait_cycles(stall_cycles + 6 * ChunkCycles);
    ebc_tb_log::info($sformatf("%0d dump packets and %0d antenna packets missing",
                               dumps_missing(), antenna_missing()));
    if (dumps_missing() == 0) ebc_tb_log::error("the stall dropped no dump packet");
    check_out_drop_irq("dump drops alone");

    env.finish(4, 0);
    spec.check_spectrometer(1, 1'b1);
    for (int link = 0; link < 2; link++)
      expect_counter_zero(RegLinkCntBase + LinkCntStride * 16'(link) + LinkBeamOutDrop,
                          $sformatf("link %0d CNT_LINK_BEAM_OUT_DROP", link));
  endtask
endclass
