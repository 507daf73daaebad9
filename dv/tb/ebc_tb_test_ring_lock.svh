// Four-node loss of lock and relock test

class ebc_tb_test_ring_lock extends ebc_tb_test_ring_faults;
  localparam int unsigned GapSamples = 400;
  localparam int unsigned LatencyStep = 100;
  // The model's flow state is read this many samples before the loss-of-lock pulse
  localparam int unsigned PendingLead = 64;
  localparam int unsigned IngestPeriod = 28;
  localparam bit [15:0] StreamBookOffsets[4] = '{CntClamp, CntJump, CntFftOverflow, CntRequantSat};

  int unsigned lost_node;
  longint unsigned gap_from;
  longint unsigned lol_count;
  longint unsigned pending_units[2][ebc_pkg::NumFlows][$];
  int unsigned pending_total;
  longint unsigned stop_count = '1;
  longint unsigned relock_count;
  longint unsigned old_count_at_lock;
  longint unsigned lock_count;
  longint unsigned restart_count = '1;
  longint unsigned combined_before;
  longint unsigned missing_before;
  longint unsigned lol_after_gap;

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    super.new(name, seed, envs, num_streams, max_log2n);
  endfunction

  static task run_lock(string name, longint unsigned seed, ebc_tb_env envs[$],
                       int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_ring_lock test;
    test = new(name, seed, envs, num_streams, max_log2n);
    test.lock_body();
  endtask

  // The node that is a middle node of the most beams, then a member of the most
  function int unsigned pick_middle();
    int unsigned best;
    int unsigned best_score;
    best = 0;
    best_score = 0;
    for (int n = 0; n < 4; n++) begin
      int unsigned score;
      score = 0;
      for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
        if (layouts[b].letter(n) == "M") score += 16;
        if (layouts[b].letter(n) inside {"H", "T"}) score++;
      end
      if (score > best_score) begin
        best = n;
        best_score = score;
      end
    end
    if (best_score < 16) ebc_tb_log::error("the draw has no middle node");
    return best;
  endfunction

  // Member units of the node that are undecided, ready at count and not yet due then
  function void find_pending(longint unsigned count);
    ebc_ref_ring_node node;
    node = ring.ring.nodes[lost_node];
    pending_total = 0;
    for (int d = 0; d < 2; d++)
      for (int unsigned flow = 0; flow < ebc_pkg::NumFlows; flow++) begin
        pending_units[d][flow].delete();
        if (flow % 4 >= num_streams) continue;
        for (longint unsigned t = node.next[d][flow]; node.ready(t) <= count; t += 512) begin
          ebc_pkg::beam_cfg_t cfg;
          longint unsigned due;
          cfg = node.beam_at(flow / 4, t);
          if (!node.member(d, cfg)) continue;
          due = node.ready(t) + (cfg.role == ebc_pkg::RoleHead ? cfg.launch_delay : cfg.deadline);
          if (due <= count) continue;
          pending_units[d][flow].push_back(t);
          pending_total++;
        end
      end
  endfunction

  // A gateway gap longer than the loss-of-lock limit gives one run of fills and
  // one loss-of-lock pulse, at the fill of count gap_from + limit. T runs on.
  task lose_lock();
    longint unsigned now;

    // Let every beam run for a few units
    wait_all(ring.ring.nodes[0].ready(beams_at) + 3 * 512);

    // Leave the gap
    now = ring.now(lost_node);
    gap_from = (now + 4 * 512) / 512 * 512;
    lol_count = gap_from + ebc_pkg::LossOfLockDefault;
    envs[lost_node].gateway.skip(gap_from, gap_from + GapSamples);
    envs[lost_node].coverage.sample_impairment(0);
    ebc_tb_log::info($sformatf("node%0d: gateway gap from %0d to %0d, loss of lock expected at the fill of %0d",
                               lost_node, gap_from, gap_from + GapSamples, lol_count));

    // Note what the node still owes just before the pulse
    envs[lost_node].wait_count(lol_count - PendingLead);
    find_pending(lol_count);
    ebc_tb_log::info($sformatf("node%0d: %0d member units are undecided, ready and not yet due at the loss of lock",
                               lost_node, pending_total));
    envs[lost_node].wait_count(gap_from + GapSamples + 2000);

    // One pulse, and the lock stays
    envs[lost_node].cp.read_counter(16'(EBC_CNT_LOSS_OF_LOCK), lol_after_gap);
    if (lol_after_gap != 1)
      ebc_tb_log::error($sformatf("node%0d: CNT_LOSS_OF_LOCK reads %0d after a gap of %0d samples, expected 1",
                                  lost_node, lol_after_gap, GapSamples));
    begin
      bit [31:0] value;
      envs[lost_node].cp.read(RegStatus, value);
      if (!value[EBC_STATUS_LOSS_OF_LOCK_SHIFT])
        ebc_tb_log::error($sformatf("node%0d: STATUS.loss_of_lock is clear after the gap", lost_node));
      envs[lost_node].cp.read(RegLock, value);
      if (!value[EBC_LOCK_LOCKED_SHIFT])
        ebc_tb_log::error($sformatf("node%0d: LOCK reads 0x%08h after the loss of lock, it must stay locked",
                                    lost_node, value));
    end
    envs[lost_node].coverage.sample_loss_of_lock(lol_after_gap);
  endtask

  // Stop every stream of the node by arm and wait until the stop is released and drained
  task stop_all();
    int unsigned streams[$];
    int unsigned waited;
    for (int s = 0; s < num_streams; s++) streams.push_back(s);
    envs[lost_node].cp.stop_streams(streams, stop_count);
    if (stop_count == '1) begin
      ebc_tb_log::error($sformatf("node%0d: stop of every stream refused", lost_node));
      return;
    end
    ebc_tb_log::info($sformatf("node%0d: every stream stops at %0d", lost_node, stop_count));
    for (int s = 0; s < num_streams; s++) envs[lost_node].cp.wait_released(s);

    // The beam arms of the landing are long released, and the mirror must know it
    ring.release_beams(lost_node, 10'h3FF);
    waited = 0;
    while ((envs[lost_node].tracker.next_push <= stop_count + 2 * nmax() ||
            envs[lost_node].scoreboard.pending() > 0) && waited < 200000) begin
      @(posedge envs[lost_node].nif.clk_core);
      waited++;
    end
  endtask

  // Counters that the node's books count from the relock on
  task clear_node_counters();
    ebc_tb_cp cp;
    cp = envs[lost_node].cp;
    cp.write(RegCntFilled, 32'h0);
    for (int s = 0; s < num_streams; s++)
      foreach (StreamBookOffsets[k])
        cp.write(RegStreamCntBase + StreamCntStride * 16'(s) + StreamBookOffsets[k], 32'h0);
  endtask

  // A fresh node model from the relock on, because T moves back and counts repeat.
  // The tables stay loaded in the node, so the model keeps its mirrors of them.
  function void fresh_model();
    ebc_ref_node old_model;
    ebc_ref_node model;
    ebc_tb_env env;
    env = envs[lost_node];
    old_model = env.model;
    model = new(num_streams, max_log2n, lost_node);
    foreach (model.streams[s]) begin
      for (int k = 0; k < 8; k++) model.streams[s].prototype[k] = old_model.streams[s].prototype[k];
      model.streams[s].resampler_coef = old_model.streams[s].resampler_coef;
      for (int b = 0; b < 2; b++) begin
        model.streams[s].gain_re[b] = old_model.streams[s].gain_re[b];
        model.streams[s].gain_im[b] = old_model.streams[s].gain_im[b];
      end
    end
    model.ring = ring.ring.nodes[lost_node];
    env.scoreboard.cut(model);
    env.model = model;
    env.cp.model = model;
    env.tracker.restart(model, $time);
    for (int s = 0; s < num_streams; s++) begin
      env.scoreboard.latency_min[s] = '1;
      env.scoreboard.latency_max[s] = 0;
      env.scoreboard.latency_samples[s] = 0;
    end

    // The tail's units start over at the relock
    foreach (env.scoreboard.beam_any[f]) env.scoreboard.beam_any[f] = 1'b0;
  endfunction

  // Relock with every stream stopped and the node's links down, while the
  // gateway falls LatencyStep samples behind, so that T moves back. The
  // gateway's schedule moves with it, so that its beats are on time again
  // from the new lock on and the latency is measured as before.
  task relock();
    ebc_tb_env env;
    longint unsigned relock_time;
    bit [31:0] unused;
    bit error;
    int unsigned waited;
    env = envs[lost_node];

    // Take the node off the ring between its packets, so that every packet it
    // receives has an exact arrival count
    wait_ring_idle(lost_node);
    for (int d = 0; d < 2; d++) begin
      ring.link(ring.ring.upstream(lost_node, d), d).outage = 1'b1;
      ring.link(lost_node, d).outage = 1'b1;
    end
    repeat (600) @(posedge env.nif.clk_core);

    // Relock in the middle of a gateway packet, so that the next packet is the first live start
    while (env.gateway.lowest_future() % 64 < 12 || env.gateway.lowest_future() % 64 > 24)
      @(posedge env.nif.clk_core);
    env.cp.read_time(relock_count);
    env.cp.settle(relock_count);
    if (env.cp.commit.relock_refused(relock_count)) begin
      ebc_tb_log::error($sformatf("node%0d: the commit model refuses the relock, the case cannot run",
                                  lost_node));
      links_back();
      return;
    end
    env.cp.transfer(1'b1, RegRelock, 32'h1, 4'hF, unused, error);
    env.gateway.base -= LatencyStep;
    relock_time = $time;
    if (error) begin
      ebc_tb_log::error($sformatf("node%0d: RELOCK returned PSLVERR with every stream stopped",
                                  lost_node));
      links_back();
      return;
    end
    if (env.cp.commit.relock() != 0)
      ebc_tb_log::error($sformatf("node%0d: an arm was pending at the relock", lost_node));
    env.coverage.sample_impairment(1);
    ebc_tb_log::info($sformatf("node%0d: relock near count %0d, gateway %0d samples later from now",
                               lost_node, relock_count, LatencyStep));

    // The ring model waits for the new lock, and the time base must be read again
    ring.ring.nodes[lost_node].relock();
    ring.exact[lost_node] = null;
    for (int d = 0; d < 2; d++) ring.agent(ring.ring.upstream(lost_node, d), d).exact = null;
    fresh_model();

    // The next packet locks, with T behind the old time base
    waited = 0;
    while (!env.tracker.locked && waited < 20000) begin
      @(posedge env.nif.clk_core);
      waited++;
    end
    if (!env.tracker.locked) begin
      ebc_tb_log::error($sformatf("node%0d: no gateway packet for the lock after the relock", lost_node));
      links_back();
      return;
    end
    lock_count = env.tracker.lock_count;
    old_count_at_lock = relock_count + ($time - relock_time) / IngestPeriod;
    ebc_tb_log::info($sformatf("node%0d: locks to count %0d, where the old time base would read about %0d",
                               lost_node, lock_count, old_count_at_lock));
    if (lock_count >= old_count_at_lock)
      ebc_tb_log::error($sformatf("node%0d: the relock did not move T back", lost_node));

    // Flows restart at the lock. The lock count is 32 past a packet start, far from readiness.
    ring.ring.nodes[lost_node].lock(lock_count);
    recalibrate(lost_node);
    env.check_time();
    links_back();
  endtask

  function void links_back();
    for (int d = 0; d < 2; d++) begin
      ring.link(ring.ring.upstream(lost_node, d), d).outage = 1'b0;
      ring.link(lost_node, d).outage = 1'b0;
    end
    ebc_tb_log::info($sformatf("node%0d: links back", lost_node));
  endfunction

  // Restart every stream once the window and the filter history hold no count from before the relock
  task restart_all();
    int unsigned streams[$];
    envs[lost_node].wait_count(lock_count + 8 * nmax() + 512);
    for (int s = 0; s < num_streams; s++) begin
      envs[lost_node].cp.write_stream(s, random_stream_cfg(lost_node, s, stream_log2n[s]));
      streams.push_back(s);
    end
    envs[lost_node].cp.start_streams(streams, restart_count);
    if (restart_count == '1) begin
      ebc_tb_log::error($sformatf("node%0d: restart of the streams refused", lost_node));
      return;
    end
    if (restart_count > ring.last_arm) ring.last_arm = restart_count;
    combined_before = ring.ring.nodes[lost_node].data_units;
    ebc_tb_log::info($sformatf("node%0d: every stream restarts at %0d", lost_node, restart_count));
  endtask

  task lock_body();
    int unsigned slacks[4];
    if (envs.size() != 4) begin
      ebc_tb_log::error($sformatf("%s needs the four-node harness", name));
      return;
    end
    process::self().srandom(int'(seed));
    bring_up();

    // Beams and streams drawn as in the fault tests
    draw_beams();
    for (int b = 0; b < ebc_pkg::NumBeams; b++) clamp_deadlines(b, 1'b1);
    for (int s = 0; s < 4; s++) begin
      stream_log2n[s] = 8 + prng.below(3);
      stream_epochs[s] = 16'(prng.next64());
      for (int n = 0; n < 4; n++) stream_c4[n][s] = prng.chance(50);
    end
    fill_plan(10'h3FF);
    for (int s = 0; s < num_streams; s++)
      ebc_tb_log::info($sformatf("stream %0d: %0d points, epoch 0x%04h", s, 1 << stream_log2n[s],
                                 stream_epochs[s]));
    lost_node = pick_middle();
    ebc_tb_log::info($sformatf("node%0d: loses lock and relocks, roles %s%s%s%s%s%s%s%s%s%s",
                               lost_node, layouts[0].letter(lost_node),
                               layouts[1].letter(lost_node), layouts[2].letter(lost_node),
                               layouts[3].letter(lost_node), layouts[4].letter(lost_node),
                               layouts[5].letter(lost_node), layouts[6].letter(lost_node),
                               layouts[7].letter(lost_node), layouts[8].letter(lost_node),
                               layouts[9].letter(lost_node)));
    random_start();

    // Loss of lock in traffic, then a relock with the streams stopped, then a restart
    lose_lock();
    missing_before = 0;
    for (int s = 0; s < num_streams; s++)
      missing_before += ring.ring.nodes[lost_node].missing_units[s];
    stop_all();
    clear_node_counters();
    relock();
    restart_all();
    wait_all(ring.ring.nodes[0].ready(restart_count + 8 * nmax()) + 4 * 512);

    // The node's own books miss the chunks from the gap to the restart
    slacks = '{40, 40, 40, 40};
    slacks[lost_node] = int'((restart_count - gap_from) / 512) + 40;
    finish_nodes(slacks);
    check_lock_hits();
  endtask

  // What the run must show
  task check_lock_hits();
    longint unsigned combined_after;
    longint unsigned missing_after;
    int unsigned owed_missed;
    int unsigned actions[string];
    foreach (ring.agents[i])
      foreach (ring.agents[i].actions[action]) begin
        if (!actions.exists(action)) actions[action] = 0;
        actions[action] += ring.agents[i].actions[action];
      end
    foreach (actions[action])
      ebc_tb_log::info($sformatf("hits: %0d packets checked on the links by action %s",
                                 actions[action], action));

    // The node combines again after the restart
    combined_after = ring.ring.nodes[lost_node].data_units;
    ebc_tb_log::info($sformatf("hits: node%0d combined %0d units after the restart at %0d",
                               lost_node, combined_after - combined_before, restart_count));
    if (combined_after == combined_before && role_hits_of(lost_node, "M") > 0)
      ebc_tb_log::error($sformatf("hits: node%0d combined no unit after the restart", lost_node));
    missing_after = 0;
    for (int s = 0; s < num_streams; s++) missing_after += ring.ring.nodes[lost_node].missing_units[s];
    ebc_tb_log::info($sformatf("hits: node%0d forwarded %0d units without local data from the stop on",
                               lost_node, missing_after - missing_before));
    if (missing_after == missing_before)
      ebc_tb_log::error($sformatf("hits: node%0d forwarded no unit without local data", lost_node));

    // The flows went on through the loss of lock
    if (pending_total == 0)
      ebc_tb_log::error($sformatf("hits: node%0d owed no member unit at the loss of lock", lost_node));
    owed_missed = 0;
    for (int d = 0; d < 2; d++)
      foreach (pending_units[d][flow])
        foreach (pending_units[d][flow][i])
          if (!sent_unit(d, flow, pending_units[d][flow][i])) begin
            owed_missed++;
            ebc_tb_log::error($sformatf("hits: node%0d never sent flow %0d unit %0d as the model predicts, which was ready but not yet due at the loss of lock",
                                        lost_node, flow, pending_units[d][flow][i]));
          end
    ebc_tb_log::info($sformatf("hits: node%0d sent %0d of the %0d member units it owed at the loss of lock as the model predicts",
                               lost_node, pending_total - owed_missed, pending_total));

    // Loss of lock counted once, on this node only
    foreach (envs[n]) begin
      longint unsigned value;
      envs[n].cp.read_counter(16'(EBC_CNT_LOSS_OF_LOCK), value);
      envs[n].compare_counter("loss of lock", value, n == lost_node ? 1 : 0);
    end

    // Every tail kept sending past the restart
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      int unsigned tail;
      tail = node_at(layouts[b], layouts[b].hops);
      for (int s = 0; s < num_streams; s++) begin
        ebc_tb_scoreboard board;
        board = envs[tail].scoreboard;
        if (!board.beam_any[b*4+s] || board.beam_last[b*4+s] < restart_count + 4 * 512)
          ebc_tb_log::error($sformatf("hits: tail node%0d sent no beam %0d stream %0d unit 4 units past the restart",
                                      tail, b, s));
      end
    end
  endtask

  // A unit of the node matched the model on its ring link, or in a beam packet at a tail
  function bit sent_unit(int unsigned d, int unsigned flow, longint unsigned t);
    if (ring.ring.nodes[lost_node].beam_at(flow / 4, t).role == ebc_pkg::RoleTail)
      return envs[lost_node].scoreboard.beam_matched_units[flow].exists(t);
    return ring.agent(lost_node, d).matched_units[flow].exists(t);
  endfunction

  function int unsigned role_hits_of(int unsigned node, byte role);
    role_hits_of = 0;
    for (int b = 0; b < ebc_pkg::NumBeams; b++) if (layouts[b].letter(node) == role) role_hits_of++;
  endfunction
endclass
