// Four-node ring fault tests

class ebc_tb_test_ring_faults extends ebc_tb_test_ring_random;
  // A rewritten timestamp this many units ahead is early at any deadline within the limit
  localparam int unsigned EarlyUnits = 30;
  localparam int unsigned FaultSpacing = 600;
  localparam int unsigned RewriteWait = 3000;

  // Rounds of link faults, set by +ROUNDS for the long form
  int unsigned rounds = 1;
  bit with_ingest_reset = 1'b0;
  bit with_skew_ded = 1'b0;
  bit with_core_reset = 1'b0;

  // What the faults did, for the hit checks
  int unsigned rewrites_done[NumRewrites];
  int unsigned rewrites_missed = 0;
  int unsigned cuts_done = 0;
  int unsigned used_links[$];
  longint unsigned faults_from;
  int unsigned ded_node;
  int unsigned ded_link;
  longint unsigned ded_blanks = 0;
  longint unsigned ded_crc = 0;

  // Drops that the core-reset node counted before its reset cleared them
  int reset_node = -1;
  longint unsigned reset_drops[2][ebc_pkg::NumDropCauses];

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    super.new(name, seed, envs, num_streams, max_log2n);
    foreach (rewrites_done[k]) rewrites_done[k] = 0;
  endfunction

  static task run_faults(string name, longint unsigned seed, ebc_tb_env envs[$],
                         int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_ring_faults test;
    test = new(name, seed, envs, num_streams, max_log2n);
    test.with_ingest_reset = name == "ring_faults_a";
    test.with_skew_ded = name == "ring_faults_b";
    test.with_core_reset = name == "ring_faults_c";
    test.faults_body();
  endtask

  // Keep every member's deadline below 6 Nmax - 512, so that no unit is decided
  // after the release of an arm's old bank (ring specification, Limits)
  function void clamp_deadlines(int unsigned beam, bit move_launch);
    int unsigned bound;
    bound = 6 * int'(nmax()) - 512;
    for (int attempt = 0; attempt < 16; attempt++) begin
      int unsigned longest;
      longest = 0;
      for (int n = 0; n < 4; n++) begin
        ebc_pkg::beam_cfg_t cfg;
        cfg = beam_setting(beam, n);
        if (cfg.role inside {ebc_pkg::RoleMiddle, ebc_pkg::RoleTail} && cfg.deadline > longest)
          longest = cfg.deadline;
      end
      if (longest < bound) return;
      if (move_launch && layouts[beam].launch_periods > 0) begin
        layouts[beam].launch_periods--;
        launches[beam] -= 512;
      end else if (layouts[beam].first_wait > 1) begin
        layouts[beam].first_wait--;
      end else begin
        break;
      end
    end
    ebc_tb_log::error($sformatf("beam %0d: no layout keeps the deadlines below %0d", beam, bound));
  endfunction

  // New layouts for some beams in the arm that changes one stream's length
  task joint_reconfigure();
    ebc_pkg::stream_cfg_t lengths[4][4];
    ebc_pkg::beam_cfg_t change[4][ebc_pkg::NumBeams];
    int unsigned picked;

    // Redraw the chosen beams in their own direction until a role changes
    picked = 0;
    while (picked < events.changed_beams) begin
      int unsigned beam;
      beam = prng.below(ebc_pkg::NumBeams);
      if (changed[beam]) continue;
      changed[beam] = 1'b1;
      picked++;
      for (int attempt = 0; attempt < 50; attempt++) begin
        ebc_tb_rand_beam fresh;
        bit differs;
        fresh = new(delay_limit);
        if (fresh.randomize() != 1) ebc_tb_log::error("beam randomize failed");
        fresh.dir = layouts[beam].dir;
        fresh.launch_periods = layouts[beam].launch_periods;
        differs = 1'b0;
        for (int n = 0; n < 4; n++) if (fresh.letter(n) != layouts[beam].letter(n)) differs = 1'b1;
        if (!differs) continue;
        layouts[beam] = fresh;

        // Launch as before, so that the first new unit cannot overtake the last old
        // one at a node of both chains
        clamp_deadlines(beam, 1'b0);
        break;
      end
    end
    fill_plan(changed);
    for (int n = 0; n < 4; n++)
      for (int b = 0; b < ebc_pkg::NumBeams; b++) change[n][b] = plan[n][b];

    // Length change with a new stream epoch on every node
    old_log2n = stream_log2n[events.length_stream];
    if (events.new_log2n == old_log2n) events.new_log2n = old_log2n == 8 ? 10 : old_log2n - 1;
    stream_log2n[events.length_stream] = events.new_log2n;
    stream_epochs[events.length_stream] ^= 16'h0100;
    for (int n = 0; n < 4; n++) begin
      for (int s = 0; s < 4; s++) lengths[n][s] = '0;
      lengths[n][events.length_stream] = random_stream_cfg(n, events.length_stream,
                                                           events.new_log2n);
      lengths[n][events.length_stream].model_load = 1'b0;
      lengths[n][events.length_stream].enable = 1'b1;
    end
    ring.land_beams_streams(change, changed, lengths, 4'(1 << events.length_stream), 0,
                            membership_at);
    length_at = membership_at;
    ring.coverage.sample_joint_change();
    ebc_tb_log::info($sformatf("beams 0x%03h change members and stream %0d goes from %0d to %0d points at %0d",
                               changed, events.length_stream, 1 << old_log2n,
                               1 << events.new_log2n, membership_at));
  endtask

  function string link_name(int unsigned link);
    return $sformatf("link %0d%s", link / 2, link % 2 == 0 ? "E" : "W");
  endfunction

  // Beams on a link whose receiver is a middle or tail node, or that the receiver heads
  // or runs the other way
  function void link_beams(int unsigned link, output int unsigned members[$],
                           output int unsigned foreign[$], output int unsigned carried[$]);
    int unsigned receiver;
    receiver = ring.ring.downstream(link / 2, link % 2);
    members.delete();
    foreign.delete();
    carried.delete();
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      byte role;
      role = layouts[b].letter(receiver);
      if (layouts[b].dir == link % 2 && layouts[b].position(link / 2) < layouts[b].hops)
        carried.push_back(b);
      if (layouts[b].dir == link % 2 && role inside {"M", "T"}) members.push_back(b);
      if (role == "H" || (layouts[b].dir != link % 2 && role inside {"M", "T"}))
        foreign.push_back(b);
    end
  endfunction

  // Rewrite one header field of the next data packet of a beam on a link
  task rewrite(int unsigned link, ebc_tb_rewrite_e field);
    virtual ebc_tb_link_if vif;
    int unsigned members[$], foreign[$], carried[$];
    bit [479:0] mask;
    longint add;
    int beam;
    int unsigned waited;
    vif = ring.link(link / 2, link % 2);
    link_beams(link, members, foreign, carried);
    mask = '0;
    add = 0;
    beam = -1;

    // Pick the beam and the change
    case (field)
      RewriteHops: mask[159:152] = 8'hF0;
      RewriteKind: mask[7:0] = 8'h02;
      RewriteStream: mask[23:16] = 8'h04;
      RewriteAlign: add = 16;
      RewriteBeam, RewriteRole: begin
        int unsigned target;
        if (carried.size() == 0) return;
        beam = int'(carried[prng.below(carried.size())]);
        if (field == RewriteBeam) begin
          target = ebc_pkg::NumBeams + prng.below(6);
        end else begin
          if (foreign.size() == 0) begin
            ebc_tb_log::info($sformatf("%s: no beam for a role mismatch at node %0d", link_name(link),
                                       ring.ring.downstream(link / 2, link % 2)));
            return;
          end
          target = foreign[prng.below(foreign.size())];
        end
        mask[15:8] = 8'(beam) ^ 8'(target);
      end
      default: begin
        if (members.size() == 0) begin
          ebc_tb_log::info($sformatf("%s: node %0d is a member of no beam the link carries, %s skipped",
                                     link_name(link), ring.ring.downstream(link / 2, link % 2),
                                     field.name()));
          return;
        end
        beam = int'(members[prng.below(members.size())]);
        case (field)
          RewriteLate: add = -512;
          RewriteEarly: add = 512 * EarlyUnits;
          RewriteBeamEpoch: mask[119:104] = 16'(1 + prng.below(16'hFFFF));
          RewriteStreamEpoch: mask[135:120] = 16'(1 + prng.below(16'hFFFF));
          RewriteLog2n: mask[95:88] = 8'h01;
          default: mask[103:96] = 8'h01;
        endcase
      end
    endcase

    // Arm the link and wait for a packet to take it
    vif.rewrite_beam = beam;
    vif.rewrite_from = faults_from;
    vif.rewrite_xor = mask;
    vif.rewrite_add = add;
    vif.rewrite_pending = 1'b1;
    waited = 0;
    while (vif.rewrite_pending === 1'b1 && waited < RewriteWait) begin
      @(posedge envs[0].nif.clk_core);
      waited++;
    end
    if (vif.rewrite_pending === 1'b1) begin
      vif.rewrite_pending = 1'b0;
      rewrites_missed++;
      ebc_tb_log::info($sformatf("%s: no data packet of beam %0d took the %s rewrite in %0d cycles",
                                 link_name(link), beam, field.name(), RewriteWait));
      return;
    end
    rewrites_done[field]++;
    ring.coverage.sample_rewrite(field);
    ebc_tb_log::info($sformatf("%s: %s rewrite applied to a packet of beam %0d", link_name(link),
                               field.name(), beam));
  endtask

  // CRC errors, a cut packet and every rewrite on one link, in random order
  task fault_link(int unsigned link);
    virtual ebc_tb_link_if vif;
    int unsigned order[$];
    vif = ring.link(link / 2, link % 2);
    for (int k = 0; k < NumRewrites + 2; k++) order.push_back(k);
    order.shuffle();
    foreach (order[i]) begin
      if (order[i] == NumRewrites) begin
        // Bit flips on the packets that start within 60 cycles
        vif.flip_percent = 100;
        repeat (60) @(posedge envs[0].nif.clk_core);
        vif.flip_percent = 0;
        ebc_tb_log::info($sformatf("%s: bit flips for 60 cycles", link_name(link)));
      end else if (order[i] == NumRewrites + 1) begin
        int unsigned waited;
        vif.cut_flit = 1 + prng.below(ebc_pkg::RingPacketFlits - 2);
        vif.cut_pending = 1'b1;
        waited = 0;
        while (vif.cut_pending === 1'b1 && waited < RewriteWait) begin
          @(posedge envs[0].nif.clk_core);
          waited++;
        end
        if (vif.cut_pending === 1'b1) begin
          vif.cut_pending = 1'b0;
          ebc_tb_log::info($sformatf("%s: no data packet to cut in %0d cycles", link_name(link),
                                     RewriteWait));
        end else begin
          cuts_done++;
          ebc_tb_log::info($sformatf("%s: packet cut after flit %0d", link_name(link), vif.cut_flit));
        end
      end else begin
        rewrite(link, ebc_tb_rewrite_e'(order[i]));
      end
      repeat (FaultSpacing) @(posedge envs[0].nif.clk_core);
    end
  endtask

  // One outage on a link that carries beams, as in the random test
  task outage();
    int unsigned link;
    link = pick_link();
    ebc_tb_log::info($sformatf("%s: outage for %0d cycles", link_name(link), events.outage_cycles));
    ring.link(link / 2, link % 2).outage = 1'b1;
    repeat (events.outage_cycles) @(posedge envs[0].nif.clk_core);
    ring.link(link / 2, link % 2).outage = 1'b0;
    outage_link = link;
  endtask

  // Single-bit errors in every word written to a RAM group of a node for a while.
  // They are corrected, so every packet still matches the model. A group keeps at most
  // 15 events of one kind (interface specification, Counters), so the count is only
  // bounded from below.
  task ram_single(int unsigned node, int unsigned group, int unsigned cycles);
    longint unsigned sec_before, sec_after, ded_before, ded_after;
    bit [31:0] inject;
    int unsigned bit_a;
    envs[node].cp.read_counter(16'h0300 + 16'(8 * group), sec_before);
    envs[node].cp.read_counter(16'h0304 + 16'(8 * group), ded_before);
    bit_a = prng.below(32);

    // Enable, group, double, bit_a and bit_b from bit 0 up
    inject = {6'h0, 10'd0, 10'(bit_a), 1'b0, 4'(group), 1'b1};
    envs[node].cp.write(16'(EBC_ECC_INJECT), inject);
    repeat (cycles) @(posedge envs[0].nif.clk_core);
    envs[node].cp.write(16'(EBC_ECC_INJECT), 32'h0);

    // Let every written word be read, the skew rows by their deadlines
    repeat (12000) @(posedge envs[0].nif.clk_core);
    envs[node].cp.read_counter(16'h0300 + 16'(8 * group), sec_after);
    envs[node].cp.read_counter(16'h0304 + 16'(8 * group), ded_after);
    ebc_tb_log::info($sformatf("node%0d: single-bit errors at bit %0d in group %0d for %0d cycles, %0d corrected, %0d double",
                               node, bit_a, group, cycles, sec_after - sec_before,
                               ded_after - ded_before));
    if (sec_after == sec_before)
      ebc_tb_log::error($sformatf("node%0d: group %0d counted no corrected error", node, group));
    if (ded_after != ded_before)
      ebc_tb_log::error($sformatf("node%0d: group %0d counted %0d double-bit errors for single-bit injection",
                                  node, group, ded_after - ded_before));
    ring.coverage.sample_ram(group, 1'b0);
  endtask

  // A node that heads, combines or ends some beam, other than the node of the
  // skew-buffer case, because one caller at a time may use a node's APB driver
  function int unsigned pick_member();
    int unsigned nodes[$];
    for (int n = 0; n < 4; n++) begin
      if (with_skew_ded && n == ded_node) continue;
      for (int b = 0; b < ebc_pkg::NumBeams; b++)
        if (layouts[b].letter(n) inside {"H", "M", "T"}) begin
          nodes.push_back(n);
          break;
        end
    end
    if (nodes.size() == 0) begin
      ebc_tb_log::error("no node heads, combines or ends a beam");
      return 0;
    end
    return nodes[prng.below(nodes.size())];
  endfunction

  // A node that is a middle or tail node of some beam in a direction
  function bit member_in(int unsigned node, int unsigned dir);
    for (int b = 0; b < ebc_pkg::NumBeams; b++)
      if (layouts[b].dir == dir && layouts[b].letter(node) inside {"M", "T"}) return 1'b1;
    return 1'b0;
  endfunction

  // Double-bit errors in the skew buffer of a member, with CRC errors on its input.
  // Fill flags from two gaps frame the injection window, so that its edges fall on
  // rows that are never read.
  function void pick_ded_node();
    int unsigned candidates[$];
    int unsigned pair;
    for (int n = 0; n < 4; n++)
      for (int d = 0; d < 2; d++) if (member_in(n, d)) candidates.push_back(2 * n + d);
    if (candidates.size() == 0) begin
      ebc_tb_log::error("no node is a middle or tail node of any beam");
      return;
    end
    pair = candidates[prng.below(candidates.size())];
    ded_node = pair / 2;
    ded_link = 2 * ring.ring.upstream(ded_node, pair % 2) + pair % 2;
  endfunction

  task skew_ded_crc();
    longint unsigned frame, gap1, gap2, flip_on, flip_off;
    longint unsigned on_unit, off_unit, row_lag;
    longint unsigned blanks_before, crc_before, ded_before, ded_after;
    virtual ebc_tb_link_if link;
    int unsigned dir;
    dir = ded_link % 2;
    link = ring.link(ded_link / 2, dir);
    blanks_before = 0;
    for (int s = 0; s < num_streams; s++) blanks_before += ring.ring.nodes[ded_node].blanks[s];
    crc_before = ring.ring.nodes[ded_node].drops[dir][ebc_pkg::DropCrc];
    envs[ded_node].cp.read_counter(16'h0304 + 16'(8 * int'(ebc_pkg::RamSkew)), ded_before);

    // Put each edge on row 16 of a unit whose samples hold a gap across their
    // middle. Every row that the model finds within its margin of the edge then
    // belongs to that unit, whose chunk carries a fill flag at every length, so
    // the model never has to call a row write next to an edge. Frame F + 8 of
    // the longest streams stays clean between the gaps.
    frame = ring.now(ded_node) / nmax() + 2;
    on_unit = frame * nmax() + 512;
    off_unit = (frame + 9) * nmax() + 512;
    gap1 = on_unit + 192;
    gap2 = off_unit + 192;
    row_lag = 2 * nmax() + ring.ring.nodes[ded_node].write_lag + 16 * 16;
    envs[ded_node].gateway.skip(gap1, gap1 + 128);
    ebc_tb_log::info($sformatf("node%0d: gaps at %0d and %0d, clean frame %0d, CRC errors on %s",
                               ded_node, gap1, gap2, (frame + 8) * nmax(), link_name(ded_link)));
    fork
      ring.inject_skew(ded_node, on_unit + row_lag, off_unit + row_lag);
      begin
        envs[ded_node].wait_count(gap1 + 256);
        envs[ded_node].gateway.skip(gap2, gap2 + 128);
      end
      begin
        flip_on = ring.ring.nodes[ded_node].ready((frame + 7) * nmax());
        flip_off = ring.ring.nodes[ded_node].ready((frame + 10) * nmax());
        envs[ded_node].wait_count(flip_on);
        link.flip_percent = 40;
        envs[ded_node].wait_count(flip_off);
        link.flip_percent = 0;
      end
    join
    // Wait until the last injected row is read at its deadline
    if (long_form) wait_all(ring.ring.nodes[0].ready((frame + 13) * nmax()) + 4000);
    else wait_all(ring.ring.nodes[0].ready(off_unit) + delay_limit + 1000);

    // Both faults must have met
    for (int s = 0; s < num_streams; s++) ded_blanks += ring.ring.nodes[ded_node].blanks[s];
    ded_blanks -= blanks_before;
    ded_crc = ring.ring.nodes[ded_node].drops[dir][ebc_pkg::DropCrc] - crc_before;
    envs[ded_node].cp.read_counter(16'h0304 + 16'(8 * int'(ebc_pkg::RamSkew)), ded_after);
    ebc_tb_log::info($sformatf("node%0d: %0d rows blanked, %0d double-bit errors counted, %0d CRC drops on %s",
                               ded_node, ded_blanks, ded_after - ded_before, ded_crc,
                               link_name(ded_link)));
    if (ded_blanks == 0) ebc_tb_log::error($sformatf("node%0d: no skew row was blanked", ded_node));
    if (ded_after == ded_before)
      ebc_tb_log::error($sformatf("node%0d: group 8 counted no double-bit error", ded_node));
    if (ded_crc == 0) ebc_tb_log::error($sformatf("node%0d: no CRC error reached it", ded_node));
    ring.coverage.sample_ram(int'(ebc_pkg::RamSkew), 1'b1);
    if (ded_blanks != 0 && ded_crc != 0) ring.coverage.sample_ded_with_crc();
  endtask

  // Core reset of one node in traffic between packets, with its input links down as in
  // ring_middle_reset, then the node loads its tables and its streams and beams land again
  task core_reset_node(output int unsigned node, output longint unsigned reset_count,
                       output longint unsigned at);
    ebc_pkg::beam_cfg_t node_cfg[ebc_pkg::NumBeams];
    longint unsigned now;
    bit [31:0] data;
    bit accepted;
    node = prng.below(4);

    // Hold the reset for 4,000 cycles with both inputs down
    wait_ring_idle(node);
    for (int d = 0; d < 2; d++) ring.link(ring.ring.upstream(node, d), d).outage = 1'b1;
    ring.ring.nodes[node].in_reset = 1'b1;
    envs[node].core_reset_assert();
    envs[node].coverage.sample_reset(1'b1);
    ring.coverage.sample_reset(node, 1'b1);
    reset_count = ring.now(node);
    ebc_tb_log::info($sformatf("node%0d: core reset near count %0d, its input links down", node,
                               reset_count));
    repeat (4000) @(posedge envs[node].nif.clk_core);

    // Release it, start its models over and bring its inputs back once the RAMs are clear
    reset_node = int'(node);
    foreach (reset_drops[d, c]) reset_drops[d][c] = ring.ring.nodes[node].drops[d][c];
    ring.reset_node(node);
    envs[node].core_reset_release(0);

    // Start the tail's in-order check over. The reset cleared every arm, so the
    // node's beams resume at their landing, which the model predicts from there
    // (interface specification, Resets and First access after reset).
    foreach (envs[node].scoreboard.beam_any[f]) envs[node].scoreboard.beam_any[f] = 1'b0;
    envs[node].model.ring = ring.ring.nodes[node];
    ring.ring.nodes[node].in_reset = 1'b0;
    for (int i = 0; i <= 20000; i++) begin
      envs[node].cp.read(RegLock, data);
      if (data[1]) break;
      if (i == 20000) ebc_tb_log::error($sformatf("node%0d: RAMs not ready 20000 reads after the core reset",
                                                  node));
    end

    // Read the time base again before the inputs come back, so that every
    // packet the node receives has an exact arrival count
    recalibrate(node);
    for (int d = 0; d < 2; d++) ring.link(ring.ring.upstream(node, d), d).outage = 1'b0;
    ebc_tb_log::info($sformatf("node%0d: RAMs ready, input links back at count %0d", node,
                               ring.now(node)));

    // Load the tables, then land every stream and beam of the node at one count
    envs[node].bring_up();
    for (int s = 0; s < num_streams; s++) begin
      ebc_pkg::stream_cfg_t cfg;
      cfg = random_stream_cfg(node, s, stream_log2n[s]);
      cfg.enable = 1'b1;
      envs[node].cp.write_stream(s, cfg);
    end
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      node_cfg[b] = plan[node][b];
      ring.write_beam(node, b, plan[node][b]);
    end
    envs[node].cp.read_time(now);
    at = next_multiple(now + StartLead + 2 * ArmMargin, StartGrid);
    ring.arm_beams(node, node_cfg, 10'h3FF, 4'((1 << num_streams) - 1), at, accepted);
    ring.last_arm = at;
    ebc_tb_log::info($sformatf("node%0d: streams and beams land again at %0d", node, at));
    wait_all(ring.ring.nodes[0].ready(at + 8 * nmax()) + span(1000, 4000));
  endtask

  // Link faults on every link that carries beams, all links at once
  task link_round(int unsigned round);
    ebc_tb_log::info($sformatf("faults: round %0d on %0d links", round, used_links.size()));
    fork
      begin
        foreach (used_links[i]) begin
          automatic int unsigned link = used_links[i];
          if (with_skew_ded && link == ded_link) continue;
          fork
            fault_link(link);
          join_none
        end
        wait fork;
      end
    join
  endtask

  task faults_body();
    int unsigned slacks[4];
    if (envs.size() != 4) begin
      ebc_tb_log::error($sformatf("%s needs the four-node harness", name));
      return;
    end
    void'($value$plusargs("ROUNDS=%d", rounds));
    process::self().srandom(int'(seed));
    bring_up();

    // Draw the beams and streams as the random test does, with the length change in
    // the arm that changes the membership
    draw_beams();
    for (int b = 0; b < ebc_pkg::NumBeams; b++) clamp_deadlines(b, 1'b1);
    events = new();
    events.num_streams = num_streams;
    if (events.randomize() != 1) ebc_tb_log::error("event randomize failed");
    events.joint = 1'b1;
    for (int s = 0; s < 4; s++) begin
      stream_log2n[s] = 8 + prng.below(3);
      stream_epochs[s] = 16'(prng.next64());
      for (int n = 0; n < 4; n++) stream_c4[n][s] = prng.chance(50);
    end
    fill_plan(10'h3FF);
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      dir_hits[layouts[b].dir]++;
      fmt_hits[layouts[b].out_c4]++;
    end
    for (int s = 0; s < num_streams; s++)
      ebc_tb_log::info($sformatf("stream %0d: %0d points, epoch 0x%04h", s, 1 << stream_log2n[s],
                                 stream_epochs[s]));
    for (int i = 0; i < 8; i++) if (link_used(i / 2, i % 2)) used_links.push_back(i);
    if (with_skew_ded) pick_ded_node();
    ebc_tb_log::info($sformatf("faults: %0d rounds on %0d links, outage of %0d cycles, %s, %s, %s",
                               rounds, used_links.size(), events.outage_cycles,
                               pick(with_ingest_reset, "ingest reset", "no ingest reset"),
                               pick(with_skew_ded, "skew-buffer double-bit errors", "no skew-buffer double-bit errors"),
                               pick(with_core_reset, "core reset", "no core reset")));
    random_start();

    // Fault the steady ring, rewriting only units that have settings before them
    faults_from = beams_at + 2 * 512;
    wait_all(ring.ring.nodes[0].ready(beams_at) + 2 * 512);
    fork
      begin
        for (int r = 0; r < rounds; r++) begin
          link_round(r);
          if (r == 0) outage();
          repeat (events.link_gap * 896) @(posedge envs[0].nif.clk_core);
        end
      end
      begin
        ram_single(pick_member(), int'(ebc_pkg::RamSkew), 2000);
        ram_single(pick_member(), int'(ebc_pkg::RamTxQueue), 1000);
      end
      if (with_skew_ded) skew_ded_crc();
    join

    // Ingest reset of one node in traffic
    if (with_ingest_reset) begin
      int unsigned node;
      node = prng.below(4);
      envs[node].ingest_reset(20 + prng.below(181));
      ring.coverage.sample_reset(node, 1'b0);
      repeat (4000) @(posedge envs[0].nif.clk_core);
    end

    // Core reset of one node, whose own books then miss the chunks until it is back
    slacks = '{40, 40, 40, 40};
    if (with_core_reset) begin
      int unsigned node;
      longint unsigned reset_count;
      longint unsigned at;
      core_reset_node(node, reset_count, at);
      slacks[node] = int'((at - reset_count) / 512) + 16;
    end

    // New members for some beams in the arm that changes a stream's length
    joint_reconfigure();
    wait_all(ring.ring.nodes[0].ready(membership_at) + 8 * 512);
    finish_nodes(slacks);
    check_faults();
  endtask

  // Drops of a node and input direction, with those that a core reset cleared.
  // Counters are 0 after a core reset (interface specification, Resets).
  function longint unsigned drops_seen(int unsigned node, int unsigned dir,
                                       ebc_pkg::ring_drop_e cause);
    drops_seen = ring.ring.nodes[node].drops[dir][cause];
    if (int'(node) == reset_node) drops_seen += reset_drops[dir][cause];
  endfunction

  // Every fault must have reached its drop counter on its link
  function void check_faults();
    foreach (rewrites_done[k]) begin
      ebc_tb_rewrite_e field;
      field = ebc_tb_rewrite_e'(k);
      ebc_tb_log::info($sformatf("hits: %0d %s rewrites", rewrites_done[k], field.name()));
    end
    ebc_tb_log::info($sformatf("hits: %0d cuts, %0d rewrites found no packet", cuts_done, rewrites_missed));
    foreach (used_links[i]) begin
      int unsigned link;
      int unsigned receiver;
      int unsigned members[$], foreign[$], carried[$];
      ebc_pkg::ring_drop_e causes[$];
      link = used_links[i];
      receiver = ring.ring.downstream(link / 2, link % 2);
      link_beams(link, members, foreign, carried);
      causes.push_back(ebc_pkg::DropCrc);
      if (with_skew_ded && link == ded_link) begin
        ebc_tb_log::info($sformatf("hits: %s carried the CRC errors of the skew-buffer case only",
                                   link_name(link)));
      end else begin
        causes.push_back(ebc_pkg::DropHops);
        causes.push_back(ebc_pkg::DropMismatch);
      end
      if (members.size() != 0 && !(with_skew_ded && link == ded_link)) begin
        causes.push_back(ebc_pkg::DropLate);
        causes.push_back(ebc_pkg::DropEarly);
      end
      foreach (causes[c])
        if (drops_seen(receiver, link % 2, causes[c]) == 0)
          ebc_tb_log::error($sformatf("hits: %s counted no %s drop at node %0d", link_name(link),
                                      causes[c].name(), receiver));
    end
    if (rewrites_done[RewriteHops] == 0 || rewrites_done[RewriteBeamEpoch] == 0 ||
        rewrites_done[RewriteLate] == 0 || rewrites_done[RewriteEarly] == 0)
      ebc_tb_log::error("hits: a rewrite that every layout allows was never applied");
    if (cuts_done == 0) ebc_tb_log::error("hits: no packet was cut");
    begin
      int unsigned combined;
      combined = 0;
      for (int b = 0; b < ebc_pkg::NumBeams; b++)
        if (changed[b])
          foreach (ring.ring.nodes[n])
            combined += ring.ring.nodes[n].combined(b * 4 + events.length_stream, events.new_log2n);
      ebc_tb_log::info($sformatf("hits: %0d units of stream %0d combined at %0d points in the changed beams 0x%03h",
                                 combined, events.length_stream, 1 << events.new_log2n, changed));
      if (combined == 0)
        ebc_tb_log::error("hits: no changed beam combined the stream at its new length");
    end
    ebc_tb_log::info($sformatf("hits: %s outage, %0d packets lost on it", link_name(outage_link),
                               ring.agent(outage_link / 2, outage_link % 2).lost));
  endfunction
endclass
