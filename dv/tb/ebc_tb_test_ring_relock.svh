// Four-node relock tests with the links up

class ebc_tb_test_ring_relock extends ebc_tb_test_ring_lock;
  // Outcome of a received packet, a drop cause or a forward
  localparam int unsigned Forward = ebc_pkg::NumDropCauses;

  // Samples the gateway leaves out after the relock, and the move of T
  int unsigned unlocked_samples;
  longint time_step;
  bit with_injection;

  // Whether the packets that arrive unlocked must be decided before the lock,
  // and whether the node waits for its first lock after a core reset
  bit decide_unlocked;
  bit after_reset = 1'b0;

  // Gateway counts of the gap that holds the node unlocked
  longint unsigned gap_start;
  longint unsigned gap_end;

  // First next of every flow after the lock
  longint unsigned first_next;
  bit watching = 1'b0;
  int unsigned low_units = 0;

  // Counters of the node when the inputs come up to the unlocked node, before
  // the lock with the inputs down again, and after the lock with the inputs still down
  longint unsigned drops_before[2][ebc_pkg::NumDropCauses];
  longint unsigned drops_unlocked[2][ebc_pkg::NumDropCauses];
  longint unsigned drops_after[2][ebc_pkg::NumDropCauses];
  longint unsigned made_before[2];
  longint unsigned made_unlocked[2];
  longint unsigned made_after[2];
  int unsigned forwarded_before[2];
  int unsigned forwarded_unlocked[2];
  int unsigned forwarded_after[2];
  int unsigned sent_before[2];
  int unsigned sent_unlocked[2];
  int unsigned sent_after[2];

  // Packets put on the node's inputs while it was unlocked, by expected outcome
  int unsigned injected_outcomes[int unsigned];

  // Catch-up work on the ring from the relock on
  int unsigned skips_at_relock;
  int unsigned catch_ups_at_relock;
  int unsigned headers_at_relock;

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    super.new(name, seed, envs, num_streams, max_log2n);
  endfunction

  static task run_relock(string name, longint unsigned seed, ebc_tb_env envs[$],
                         int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_ring_relock test;
    test = new(name, seed, envs, num_streams, max_log2n);
    if (name == "ring_relock_unlocked") begin
      test.unlocked_samples = 6144;
      test.time_step = -100;
      test.with_injection = 1'b1;
      test.decide_unlocked = 1'b1;
    end else if (name == "ring_first_lock_unlocked") begin
      test.unlocked_samples = 6144;
      test.time_step = 0;
      test.with_injection = 1'b1;
      test.decide_unlocked = 1'b1;
      test.after_reset = 1'b1;
    end else begin
      test.unlocked_samples = 1536;
      test.time_step = 120;
      test.with_injection = 1'b0;
      test.decide_unlocked = 1'b0;
    end
    if (test.after_reset) test.first_lock_body();
    else test.relock_body();
  endtask

  // Wait until the sender of one input of the node is between packets, then take the link down
  task input_down(int unsigned node, int unsigned dir);
    virtual ebc_tb_node_if nif;
    int unsigned sender;
    bit known;
    int unsigned left;
    sender = ring.ring.upstream(node, dir);
    nif = envs[sender].nif;
    known = 1'b0;
    left = 0;
    forever begin
      bit valid;
      bit sop;
      bit [7:0] kind;
      @(posedge nif.clk_core);
      #3;
      if (known && left == 0) break;
      valid = dir == 0 ? nif.east_valid === 1'b1 : nif.west_valid === 1'b1;
      sop = dir == 0 ? nif.east_sop === 1'b1 : nif.west_sop === 1'b1;
      kind = dir == 0 ? nif.east_data[7:0] : nif.west_data[7:0];
      if (valid && sop) begin
        known = 1'b1;
        left = kind == 8'd1 ? 0 : ebc_pkg::RingPacketFlits - 1;
      end else if (valid) begin
        if (left > 0) left--;
      end else begin
        known = 1'b1;
        left = 0;
      end
    end
    ring.link(sender, dir).outage = 1'b1;
  endtask

  // Take both inputs down between packets, so that no packet is cut
  task inputs_down();
    fork
      input_down(lost_node, 0);
      input_down(lost_node, 1);
    join
  endtask

  function void inputs_up();
    for (int d = 0; d < 2; d++) ring.link(ring.ring.upstream(lost_node, d), d).outage = 1'b0;
    ebc_tb_log::info($sformatf("node%0d: input links up", lost_node));
  endfunction

  // A member unit of the node falls due within a few counts of now
  function bit due_near(longint unsigned now);
    ebc_ref_ring_node node;
    node = ring.ring.nodes[lost_node];
    for (int d = 0; d < 2; d++)
      for (int unsigned flow = 0; flow < ebc_pkg::NumFlows; flow++) begin
        ebc_pkg::beam_cfg_t cfg;
        longint unsigned t;
        longint unsigned due;
        if (flow % 4 >= num_streams) continue;
        t = node.next[d][flow];
        cfg = node.beam_at(flow / 4, t);
        if (!node.member(d, cfg)) continue;
        due = node.ready(t) + (cfg.role == ebc_pkg::RoleHead ? cfg.launch_delay : cfg.deadline);
        if (due + 4 >= now && due <= now + 12) return 1'b1;
      end
    return 1'b0;
  endfunction

  // Ring counters of the node that the unlocked window must explain
  task read_window(output longint unsigned drops[2][ebc_pkg::NumDropCauses],
                   output longint unsigned made[2], output int unsigned forwarded[2],
                   output int unsigned sent[2]);
    ebc_tb_cp cp;
    cp = envs[lost_node].cp;
    for (int d = 0; d < 2; d++) begin
      longint unsigned skips;
      longint unsigned generated;
      bit [15:0] input_link;
      bit [15:0] output_link;
      input_link = RegLinkCntBase + LinkCntStride * 16'(1 - d);
      output_link = RegLinkCntBase + LinkCntStride * 16'(d);
      for (int c = 0; c < ebc_pkg::NumDropCauses; c++)
        cp.read_counter(input_link + LinkDropOffset[c], drops[d][c]);
      cp.read_counter(output_link + LinkSkipSent, skips);
      cp.read_counter(output_link + LinkGenerated, generated);
      made[d] = skips + generated;
      forwarded[d] = ring.agent(lost_node, d).sent_forwarded;
      sent[d] = ring.agent(lost_node, d).sent_generated + ring.agent(lost_node, d).sent_skips;
    end
  endtask

  // Skip packet of a unit with its header fields taken from the plan
  function ebc_ref_ring_packet crafted_skip(int unsigned beam, longint unsigned unit,
                                            int unsigned hops);
    ebc_ref_ring_packet packet;
    packet = new();
    packet.kind = 1;
    packet.beam = beam;
    packet.stream = 0;
    packet.timestamp = unit;
    packet.log2n = stream_log2n[0];
    packet.chunk = stream_log2n[0] >= 9 ? int'((unit % (longint'(1) << stream_log2n[0])) / 512) : 0;
    packet.beam_epoch = plan[lost_node][beam].epoch;
    packet.stream_epoch = stream_epochs[0];
    packet.contributors = 0;
    packet.flags = 1 << ebc_pkg::RingFlagSkip;
    packet.hops = hops;
    for (int c = 0; c < ebc_pkg::ChunkChannels; c++) begin
      packet.re[c] = 0;
      packet.im[c] = 0;
    end
    packet.seal();
    return packet;
  endfunction

  task inject_one(int unsigned dir, ebc_ref_ring_packet packet, int unsigned outcome, string what);
    virtual ebc_tb_link_if link;
    int unsigned waited;
    link = ring.link(ring.ring.upstream(lost_node, dir), dir);
    link.inject_flits[0] = packet.flits[0];
    link.inject_length = 1;
    link.inject_gap = 1;
    link.inject_left = 1;
    waited = 0;
    while (link.inject_left > 0 && waited < 5000) begin
      @(posedge envs[0].nif.clk_core);
      waited++;
    end
    if (link.inject_left > 0) begin
      link.inject_left = 0;
      ebc_tb_log::error($sformatf("node%0d: the %s packet found no packet boundary on its input",
                                  lost_node, what));
      return;
    end
    if (!injected_outcomes.exists(outcome)) injected_outcomes[outcome] = 0;
    injected_outcomes[outcome]++;
    ebc_tb_log::info($sformatf("node%0d: %s skip packet of beam %0d unit %0d with %0d hops put on its %s input",
                               lost_node, what, packet.beam, packet.timestamp, packet.hops,
                               dir == 0 ? "west" : "east"));
    repeat (200) @(posedge envs[0].nif.clk_core);
  endtask

  // Packets that a locked node would decide otherwise: a unit long past the
  // delay limit of a beam the node is off for, and of a beam it is a member
  // of, a packet of a beam the node heads and one at the hop limit
  task inject_unlocked();
    longint unsigned old_unit;
    longint unsigned others_now;
    old_unit = next_multiple(beams_at, 512) + 512;
    others_now = ring.now(ring.ring.upstream(lost_node, 0));
    if (ring.ring.nodes[lost_node].ready(old_unit) + delay_limit + 1000 > others_now)
      ebc_tb_log::error($sformatf("node%0d: unit %0d is not yet past the delay limit at count %0d",
                                  lost_node, old_unit, others_now));
    for (int d = 0; d < 2; d++) begin
      int off_beam;
      int member_beam;
      int head_beam;
      off_beam = -1;
      member_beam = -1;
      head_beam = -1;
      for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
        byte letter;
        letter = layouts[b].letter(lost_node);
        if (letter inside {"p", "o"} && off_beam < 0) off_beam = b;
        if (letter inside {"M", "T"} && layouts[b].dir == d && member_beam < 0) member_beam = b;
        if (letter == "H" && head_beam < 0) head_beam = b;
      end
      if (after_reset) begin
        if (member_beam >= 0) off_beam = member_beam;
        if (off_beam < 0) continue;
        inject_one(d, crafted_skip(off_beam, old_unit, 1), Forward, "late-unit reset-beam");
        inject_one(d, crafted_skip(off_beam, old_unit + 512, ebc_pkg::HopLimitDefault),
                   ebc_pkg::DropHops, "hop-limit reset-beam");
        continue;
      end
      if (off_beam >= 0)
        inject_one(d, crafted_skip(off_beam, old_unit, 1), Forward, "late-unit off-beam");
      if (member_beam >= 0) begin
        inject_one(d, crafted_skip(member_beam, old_unit, 1), ebc_pkg::DropEarly,
                   "late-unit member");
        inject_one(d, crafted_skip(member_beam, old_unit + 512, ebc_pkg::HopLimitDefault),
                   ebc_pkg::DropHops, "hop-limit member");
      end
      if (head_beam >= 0)
        inject_one(d, crafted_skip(head_beam, old_unit, 1), ebc_pkg::DropMismatch, "head-beam");
    end
    if (!injected_outcomes.exists(Forward) ||
        (!after_reset && !injected_outcomes.exists(ebc_pkg::DropEarly)))
      ebc_tb_log::error($sformatf("node%0d: the draw gives no off beam or no member beam for the late-unit packets",
                                  lost_node));
  endtask

  // Outcome of a packet that arrived while the time base was unlocked. No
  // unit is due or ready then, so the first late check passes and a member
  // drops the packet as early.
  function int unsigned unlocked_outcome(int unsigned dir, ebc_tb_flight flight);
    ebc_pkg::ring_hdr_t header;
    ebc_pkg::beam_cfg_t cfg;
    header = flight.flits[0];
    if (flight.delivered < flight.length || flight.flipped || flight.tx_error)
      return ebc_pkg::DropCrc;
    if (header.hops >= ebc_pkg::HopLimitDefault) return ebc_pkg::DropHops;
    if (header.kind > 1 || header.beam >= ebc_pkg::NumBeams || header.stream >= num_streams ||
        header.timestamp % 512 != 0)
      return ebc_pkg::DropMismatch;
    cfg = '0;
    if (header.timestamp >= beams_at && !after_reset) cfg = plan[lost_node][header.beam];
    if (cfg.role == ebc_pkg::RoleOff) return Forward;
    if (!(cfg.role inside {ebc_pkg::RoleMiddle, ebc_pkg::RoleTail}) || int'(cfg.dir) != dir)
      return ebc_pkg::DropMismatch;
    return ebc_pkg::DropEarly;
  endfunction

  // Every packet that arrived unlocked against the counters and the forwards of the window
  function void check_unlocked_window();
    int unsigned total;
    total = 0;
    for (int d = 0; d < 2; d++) begin
      longint unsigned expected[ebc_pkg::NumDropCauses + 1];
      ebc_tb_flight arrivals[$];
      arrivals = ring.unlocked_arrivals[lost_node][d];
      foreach (expected[k]) expected[k] = 0;
      foreach (arrivals[i]) expected[unlocked_outcome(d, arrivals[i])]++;
      total += arrivals.size();
      ebc_tb_log::info($sformatf("node%0d: %0d packets arrived on its %s input while unlocked: %0d forwarded, drops crc %0d late %0d early %0d mismatch %0d hops %0d full %0d",
                                 lost_node, arrivals.size(),
                                 d == 0 ? "west" : "east", expected[Forward], expected[0],
                                 expected[1], expected[2], expected[3], expected[4], expected[5]));

      // Outcomes by cause, once every packet has been decided
      for (int c = 0; c < ebc_pkg::NumDropCauses; c++)
        if (drops_after[d][c] - drops_before[d][c] != expected[c])
          ebc_tb_log::error($sformatf("node%0d: link %0d drop cause %0d counted %0d for the packets that arrived unlocked, the receive rules give %0d",
                                      lost_node, 1 - d, c, drops_after[d][c] - drops_before[d][c],
                                      expected[c]));
      if (forwarded_after[d] - forwarded_before[d] != expected[Forward])
        ebc_tb_log::error($sformatf("node%0d: forwarded %0d of the packets that arrived unlocked on link %s, the receive rules give %0d",
                                    lost_node, forwarded_after[d] - forwarded_before[d],
                                    d == 0 ? "E" : "W", expected[Forward]));

      // Decisions wait only behind other decisions, so all of them are made
      // before the lock, 300 cycles after the last arrival
      if (decide_unlocked) begin
        for (int c = 0; c < ebc_pkg::NumDropCauses; c++)
          if (drops_unlocked[d][c] - drops_before[d][c] != expected[c])
            ebc_tb_log::error($sformatf("node%0d: link %0d drop cause %0d counted %0d before the lock, the receive rules give %0d",
                                        lost_node, 1 - d, c, drops_unlocked[d][c] - drops_before[d][c],
                                        expected[c]));
        if (forwarded_unlocked[d] - forwarded_before[d] != expected[Forward])
          ebc_tb_log::error($sformatf("node%0d: forwarded %0d packets on link %s before the lock, the receive rules give %0d",
                                      lost_node, forwarded_unlocked[d] - forwarded_before[d],
                                      d == 0 ? "E" : "W", expected[Forward]));
      end

      // No unit is due while unlocked, so nothing is generated or skipped
      if (made_unlocked[d] != made_before[d] || sent_unlocked[d] != sent_before[d])
        ebc_tb_log::error($sformatf("node%0d: link %s generated or skipped units while unlocked (counters %0d, packets seen %0d)",
                                    lost_node, d == 0 ? "E" : "W", made_unlocked[d] - made_before[d],
                                    sent_unlocked[d] - sent_before[d]));
    end
    if (total == 0)
      ebc_tb_log::error($sformatf("node%0d: no packet arrived while it was unlocked", lost_node));
  endfunction

  // After the lock the node sends no unit of a member flow below the first next
  task watch_member_units();
    virtual ebc_tb_node_if nif;
    nif = envs[lost_node].nif;
    watching = 1'b1;
    while (watching) begin
      @(posedge nif.clk_core);
      #1;
      for (int d = 0; d < 2; d++) begin
        ebc_pkg::ring_hdr_t header;
        bit valid;
        bit sop;
        valid = d == 0 ? nif.east_valid === 1'b1 : nif.west_valid === 1'b1;
        sop = d == 0 ? nif.east_sop === 1'b1 : nif.west_sop === 1'b1;
        if (!valid || !sop) continue;
        header = d == 0 ? nif.east_data : nif.west_data;
        if (header.beam >= ebc_pkg::NumBeams) continue;
        if (!(layouts[header.beam].letter(lost_node) inside {"H", "M", "T"}) ||
            layouts[header.beam].dir != d || header.timestamp >= first_next)
          continue;
        low_units++;
        ebc_tb_log::error($sformatf("node%0d: sent beam %0d stream %0d unit %0d on link %s after the lock, below the first next %0d",
                                    lost_node, header.beam, header.stream, header.timestamp,
                                    d == 0 ? "E" : "W", first_next));
      end
    end
  endtask

  // Relock with the links up. The gateway leaves out a gap after the relock,
  // so that the node stays unlocked while packets arrive, and the inputs go
  // down around the relock and the lock, so that every arrival falls clearly
  // on one side of each.
  task relock_live();
    ebc_tb_env env;
    longint unsigned relock_time;
    longint unsigned estimate;
    bit [31:0] unused;
    bit error;
    int unsigned waited;
    env = envs[lost_node];

    // Take the inputs down and pick a relock instant in the middle of a
    // gateway packet, clear of every member deadline
    inputs_down();
    repeat (300) @(posedge env.nif.clk_core);
    while (env.gateway.lowest_future() % 64 < 12 || env.gateway.lowest_future() % 64 > 24 ||
           due_near(ring.now(lost_node)))
      @(posedge env.nif.clk_core);
    env.cp.read_time(relock_count);
    env.cp.settle(relock_count);
    if (env.cp.commit.relock_refused(relock_count)) begin
      ebc_tb_log::error($sformatf("node%0d: the commit model refuses the relock, the case cannot run",
                                  lost_node));
      inputs_up();
      return;
    end

    // Leave out the gateway counts from the next packet on
    gap_start = (env.gateway.lowest_future() / 64 + 1) * 64;
    gap_end = gap_start + 64 * ((longint'(unlocked_samples) + (time_step > 0 ? time_step : 0)) / 64 + 1);
    env.gateway.skip(gap_start, gap_end);
    env.cp.transfer(1'b1, RegRelock, 32'h1, 4'hF, unused, error);
    if (time_step < 0) env.gateway.base -= longint'(-time_step);
    else env.gateway.base += longint'(time_step);
    relock_time = $time;
    if (error) begin
      ebc_tb_log::error($sformatf("node%0d: RELOCK returned PSLVERR with every stream stopped",
                                  lost_node));
      inputs_up();
      return;
    end
    if (env.cp.commit.relock() != 0)
      ebc_tb_log::error($sformatf("node%0d: an arm was pending at the relock", lost_node));
    env.coverage.sample_impairment(1);
    ebc_tb_log::info($sformatf("node%0d: relock near count %0d, gateway gap from %0d to %0d, gateway %0d samples %s",
                               lost_node, relock_count, gap_start, gap_end,
                               time_step < 0 ? -time_step : time_step,
                               time_step < 0 ? "later" : "earlier"));

    // The model takes every arrival from here on as unlocked
    ring.ring.nodes[lost_node].relock();
    ring.exact[lost_node] = null;
    for (int d = 0; d < 2; d++) ring.agent(ring.ring.upstream(lost_node, d), d).exact = null;
    ring.relocking[lost_node] = 1'b1;
    for (int d = 0; d < 2; d++) ring.unlocked_arrivals[lost_node][d].delete();
    fresh_model();
    skips_at_relock = action_total("skip") - action_total("skip,");
    catch_ups_at_relock = action_total("catch-up");
    headers_at_relock = 0;
    foreach (envs[n]) headers_at_relock += envs[n].scoreboard.beam_headers_matched;

    // Let queued jobs leave, then open the inputs to the unlocked node
    repeat (600) @(posedge env.nif.clk_core);
    read_window(drops_before, made_before, forwarded_before, sent_before);
    inputs_up();
    if (with_injection) inject_unlocked();

    // Close the inputs well before the gateway comes back
    while (env.gateway.lowest_future() + 400 < gap_end) @(posedge env.nif.clk_core);
    inputs_down();
    repeat (300) @(posedge env.nif.clk_core);
    read_window(drops_unlocked, made_unlocked, forwarded_unlocked, sent_unlocked);
    if (env.tracker.locked)
      ebc_tb_log::error($sformatf("node%0d: the tracker locked before the unlocked window was read",
                                  lost_node));

    // The first packet after the gap locks
    waited = 0;
    while (!env.tracker.locked && waited < 20000) begin
      @(posedge env.nif.clk_core);
      waited++;
    end
    if (!env.tracker.locked) begin
      ebc_tb_log::error($sformatf("node%0d: no gateway packet for the lock after the relock", lost_node));
      inputs_up();
      return;
    end
    lock_count = env.tracker.lock_count;
    estimate = relock_count + ($time - relock_time) / IngestPeriod;
    old_count_at_lock = estimate;
    ebc_tb_log::info($sformatf("node%0d: locks to count %0d, where the old time base would read about %0d",
                               lost_node, lock_count, estimate));
    if (time_step < 0 && lock_count >= estimate) ebc_tb_log::error($sformatf("node%0d: the relock did not move T back", lost_node));
    if (time_step > 0 && lock_count <= estimate) ebc_tb_log::error($sformatf("node%0d: the relock did not move T forward", lost_node));

    // Flows restart at the first unit that is not ready at the lock
    first_next = (lock_count - 2 * nmax() - ebc_pkg::RingReadyMargin) / 512 * 512 + 512;
    ring.ring.nodes[lost_node].lock(lock_count);
    ring.relock_value[lost_node] = lock_count;
    ebc_tb_log::info($sformatf("node%0d: every flow restarts at unit %0d", lost_node, first_next));
    fork
      watch_member_units();
    join_none

    // A tail flow of the node must go on unit by unit from there
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      if (layouts[b].letter(lost_node) != "T") continue;
      for (int s = 0; s < num_streams; s++) begin
        env.scoreboard.beam_any[b*4+s] = 1'b1;
        env.scoreboard.beam_last[b*4+s] = first_next - 512;
      end
      ebc_tb_log::info($sformatf("node%0d: beam %0d must leave its output from unit %0d on, unit by unit",
                                 lost_node, b, first_next));
    end
    recalibrate(lost_node);
    env.check_time();
    if (ring.relocking[lost_node])
      ebc_tb_log::error($sformatf("node%0d: its time base could not be read after the lock", lost_node));

    // Let the row path send every forward before the inputs come back
    repeat (3000) @(posedge env.nif.clk_core);
    read_window(drops_after, made_after, forwarded_after, sent_after);
    check_unlocked_window();
    inputs_up();
  endtask

  // Packets matched on every link whose action starts with a name
  function int unsigned action_total(string action);
    action_total = 0;
    foreach (ring.agents[i])
      foreach (ring.agents[i].actions[name])
        if (name.substr(0, action.len() - 1) == action) action_total += ring.agents[i].actions[name];
  endfunction

  task relock_body();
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
    lost_node = pick_middle();
    ebc_tb_log::info($sformatf("node%0d: loses lock and relocks with its links up, roles %s%s%s%s%s%s%s%s%s%s",
                               lost_node, layouts[0].letter(lost_node),
                               layouts[1].letter(lost_node), layouts[2].letter(lost_node),
                               layouts[3].letter(lost_node), layouts[4].letter(lost_node),
                               layouts[5].letter(lost_node), layouts[6].letter(lost_node),
                               layouts[7].letter(lost_node), layouts[8].letter(lost_node),
                               layouts[9].letter(lost_node)));
    random_start();

    // Loss of lock, stop, relock with the links up, restart
    lose_lock();
    missing_before = 0;
    for (int s = 0; s < num_streams; s++)
      missing_before += ring.ring.nodes[lost_node].missing_units[s];
    stop_all();
    clear_node_counters();
    relock_live();
    restart_all();
    wait_all(ring.ring.nodes[0].ready(restart_count + 8 * nmax()) + 4 * 512);

    // The node's own books miss the chunks from the gap to the restart
    slacks = '{40, 40, 40, 40};
    slacks[lost_node] = int'((restart_count - gap_from) / 512) + 40;
    finish_nodes(slacks);
    watching = 1'b0;
    check_lock_hits();
    check_relock_hits();
  endtask

  // Core reset of the node with its gateway held off after the RAM clear, so
  // that it waits for its first lock while its inputs are up. Every beam of
  // the node is off after the reset, so it forwards what arrives.
  task reset_unlocked(output longint unsigned reset_count);
    ebc_tb_env env;
    bit [31:0] data;
    env = envs[lost_node];

    // Assert the reset between output packets with the inputs down, and hold
    // off the gateway from its next packet
    inputs_down();
    wait_ring_idle(lost_node);
    reset_count = ring.now(lost_node);
    ring.ring.nodes[lost_node].in_reset = 1'b1;
    env.core_reset_assert();
    env.coverage.sample_reset(1'b1);
    ring.coverage.sample_reset(lost_node, 1'b1);
    gap_start = (env.gateway.lowest_future() / 64 + 1) * 64;
    env.gateway.pause_at(gap_start);
    ebc_tb_log::info($sformatf("node%0d: core reset near count %0d, inputs down, gateway held from %0d",
                               lost_node, reset_count, gap_start));
    repeat (4000) @(posedge env.nif.clk_core);

    // Release it and start its models over, with every arrival unlocked until the lock
    ring.reset_node(lost_node);
    ring.relocking[lost_node] = 1'b1;
    for (int d = 0; d < 2; d++) ring.unlocked_arrivals[lost_node][d].delete();
    env.core_reset_release(0);
    foreach (env.scoreboard.beam_any[f]) env.scoreboard.beam_any[f] = 1'b0;
    env.model.ring = ring.ring.nodes[lost_node];
    ring.ring.nodes[lost_node].in_reset = 1'b0;
    for (int i = 0; i <= 20000; i++) begin
      env.cp.read(RegLock, data);
      if (data[1]) break;
      if (i == 20000)
        ebc_tb_log::error($sformatf("node%0d: RAMs not ready 20000 reads after the core reset", lost_node));
    end
    if (data[0]) ebc_tb_log::error($sformatf("node%0d: locked with its gateway held off", lost_node));

    // Open the inputs to the unlocked node for the window
    read_window(drops_before, made_before, forwarded_before, sent_before);
    inputs_up();
    inject_unlocked();
    repeat (unlocked_samples * 7 / 4) @(posedge env.nif.clk_core);

    // Close the inputs, read the window and let the gateway start a packet
    inputs_down();
    repeat (300) @(posedge env.nif.clk_core);
    read_window(drops_unlocked, made_unlocked, forwarded_unlocked, sent_unlocked);
    env.cp.read(RegLock, data);
    if (data[0]) ebc_tb_log::error($sformatf("node%0d: locked before the window was read", lost_node));
    gap_end = (env.gateway.lowest_future() / 64 + 2) * 64;
    env.gateway.resume_at(gap_end);
    for (int i = 0; i < 20000 && !env.tracker.locked; i++) @(posedge env.nif.clk_core);
    if (!env.tracker.locked) begin
      ebc_tb_log::error($sformatf("node%0d: no gateway packet for the lock after the reset", lost_node));
      inputs_up();
      return;
    end
    lock_count = env.tracker.lock_count;
    ring.ring.nodes[lost_node].lock(lock_count);
    ring.relock_value[lost_node] = lock_count;
    ebc_tb_log::info($sformatf("node%0d: first lock after the reset at count %0d", lost_node, lock_count));
    recalibrate(lost_node);
    env.check_time();
    if (ring.relocking[lost_node])
      ebc_tb_log::error($sformatf("node%0d: its time base could not be read after the lock", lost_node));
    repeat (3000) @(posedge env.nif.clk_core);
    read_window(drops_after, made_after, forwarded_after, sent_after);
    check_unlocked_window();
    inputs_up();
  endtask

  task first_lock_body();
    int unsigned slacks[4];
    longint unsigned reset_count;
    longint unsigned at;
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
    lost_node = pick_middle();
    random_start();
    wait_all(ring.ring.nodes[0].ready(beams_at) + 3 * 512);

    // Reset, unlocked window and first lock, then the node joins again
    reset_unlocked(reset_count);
    envs[lost_node].bring_up();
    for (int s = 0; s < num_streams; s++) begin
      ebc_pkg::stream_cfg_t cfg;
      cfg = random_stream_cfg(lost_node, s, stream_log2n[s]);
      cfg.enable = 1'b1;
      envs[lost_node].cp.write_stream(s, cfg);
    end
    begin
      ebc_pkg::beam_cfg_t node_cfg[ebc_pkg::NumBeams];
      longint unsigned now;
      bit accepted;
      for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
        node_cfg[b] = plan[lost_node][b];
        ring.write_beam(lost_node, b, plan[lost_node][b]);
      end
      envs[lost_node].cp.read_time(now);
      at = next_multiple(now + StartLead + 2 * ArmMargin, StartGrid);
      ring.arm_beams(lost_node, node_cfg, 10'h3FF, 4'((1 << num_streams) - 1), at, accepted);
      ring.last_arm = at;
    end
    ebc_tb_log::info($sformatf("node%0d: streams and beams land again at %0d", lost_node, at));
    wait_all(ring.ring.nodes[0].ready(at + 8 * nmax()) + 4 * 512);

    // The node's own books miss the chunks from the reset to its landing
    slacks = '{40, 40, 40, 40};
    slacks[lost_node] = int'((at - reset_count) / 512) + 16;
    finish_nodes(slacks);
    foreach (injected_outcomes[k])
      ebc_tb_log::info($sformatf("hits: %0d packets injected while unlocked with outcome %0d",
                                 injected_outcomes[k], k));
  endtask

  // The relock must have made the ring catch up, and the tails must show it
  function void check_relock_hits();
    int unsigned skips;
    int unsigned catch_ups;
    int unsigned headers;
    skips = action_total("skip") - action_total("skip,") - skips_at_relock;
    catch_ups = action_total("catch-up") - catch_ups_at_relock;
    headers = 0;
    foreach (envs[n]) headers += envs[n].scoreboard.beam_headers_matched;
    headers -= headers_at_relock;
    foreach (injected_outcomes[k])
      ebc_tb_log::info($sformatf("hits: %0d packets injected while unlocked with outcome %0d",
                                 injected_outcomes[k], k));
    ebc_tb_log::info($sformatf("hits: from the relock on, %0d skip packets and %0d catch-up packets matched on the links, %0d header-only beam packets at the tails, %0d units below the first next",
                               skips, catch_ups, headers, low_units));
    if (skips == 0 && headers == 0) ebc_tb_log::error("hits: no unit was skipped after the relock");
  endfunction
endclass
