// Constrained-random four-node ring test

// Layout and timing of one beam
class ebc_tb_rand_beam;
  // Longest deadline of a layout at launch period 0
  localparam int unsigned LongestAtZero = 3151;

  int unsigned delay_limit;
  int unsigned max_periods;

  rand int unsigned head;
  rand int unsigned dir;
  rand int unsigned hops;
  rand bit [3:0] passing;
  rand int unsigned launch_periods;
  rand int unsigned launch_jitter;
  rand int unsigned first_wait;
  rand bit out_c4;
  rand bit [15:0] epoch;
  rand int unsigned spare_deadline;
  rand int unsigned head_deadline;
  rand int unsigned spare_launch;

  // Favour long chains with middle nodes, which combine the most
  constraint c_layout {
    head < 4;
    dir < 2;
    hops dist {
      1 := 1,
      2 := 2,
      3 := 3
    };
  }
  constraint c_passing {
    passing[1] dist {
      0 := 3,
      1 := 1
    };
    passing[2] dist {
      0 := 3,
      1 := 1
    };
  }
  constraint c_launch {
    launch_periods inside {[0 : max_periods]};
    launch_jitter inside {[0 : 30]};
  }
  constraint c_wait {first_wait inside {[1 : 2]};}
  constraint c_spare {
    spare_deadline inside {[0 : delay_limit]};
    head_deadline inside {[0 : 4000]};
    head_deadline <= delay_limit;
    spare_launch inside {[0 : 3000]};
    spare_launch <= delay_limit;
  }

  // Keep every deadline of the layout within the build's limit, at most
  // nine periods of launch delay
  function new(int unsigned delay_limit);
    this.delay_limit = delay_limit;
    max_periods = 9;
    if (delay_limit < LongestAtZero)
      ebc_tb_log::error($sformatf("the delay limit %0d leaves no room for a layout", delay_limit));
    else if ((delay_limit - LongestAtZero) / 512 < max_periods)
      max_periods = (delay_limit - LongestAtZero) / 512;
  endfunction

  // Position of a node along the beam's direction, 0 at the head
  function int unsigned position(int unsigned node);
    return dir == 0 ? (node + 4 - head) % 4 : (head + 4 - node) % 4;
  endfunction

  // Role letter of a node: head, middle, tail, passing off or outside
  function byte letter(int unsigned node);
    int unsigned where;
    where = position(node);
    if (where == 0) return "H";
    if (where == hops) return "T";
    if (where > hops) return "o";
    return passing[where] ? "p" : "M";
  endfunction
endclass

// Events of one run and their timing
class ebc_tb_rand_ring_events;
  rand bit joint;
  rand bit stop_late;
  rand bit outage_first;
  rand int unsigned changed_beams;
  rand int unsigned length_stream;
  rand int unsigned new_log2n;
  rand int unsigned crc_windows;
  rand int unsigned crc_cycles;
  rand int unsigned outage_cycles;
  rand int unsigned stop_frames;
  rand int unsigned link_lead;
  rand int unsigned link_gap;
  int unsigned num_streams = 4;

  constraint c_beams {changed_beams inside {[1 : 2]};}
  constraint c_length {
    length_stream < num_streams;
    new_log2n inside {[8 : 10]};
  }
  constraint c_crc {
    crc_windows inside {[2 : 4]};
    crc_cycles inside {[600 : 760]};
  }
  constraint c_outage {outage_cycles inside {[1500 : 6000]};}
  constraint c_timing {
    stop_frames inside {[1 : 6]};
    link_lead inside {[1 : 8]};
    link_gap inside {[2 : 6]};
  }
endclass

class ebc_tb_test_ring_random extends ebc_tb_test_ring;
  // Samples from a head's launch to the arrival at the next node, and per further hop.
  // Every member waits ArrivalSlack plus whole units past the expected arrival, so that
  // an arrival delayed by queueing stays clear of the deadline decisions.
  localparam int unsigned HeadLatency = 81;
  localparam int unsigned HopLatency = 86;
  localparam int unsigned ArrivalSlack = 270;
  localparam int unsigned CrcSpacing = 2700;

  ebc_tb_rand_beam layouts[ebc_pkg::NumBeams];
  ebc_tb_rand_ring_events events;
  int unsigned stream_log2n[4];
  bit stream_c4[4][4];
  int unsigned stream_epochs[4];
  bit [9:0] changed = '0;
  longint unsigned membership_at = '1;
  longint unsigned length_at = '1;
  int unsigned old_log2n;

  // Links and nodes the events used
  int unsigned crc_links[$];
  int unsigned outage_link;
  int unsigned stop_node;
  int unsigned stop_stream;
  longint unsigned stop_at = '1;
  longint unsigned restart_at = '1;

  // What each event did, for the hit checks
  longint unsigned crc_drops = 0;
  int unsigned outage_lost = 0;
  longint unsigned outage_generated = 0;
  longint unsigned outage_skips = 0;
  longint unsigned missing_before = 0;
  int unsigned role_hits[byte];
  int unsigned dir_hits[2];
  int unsigned fmt_hits[2];

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    super.new(name, seed, envs, num_streams, max_log2n);
  endfunction

  static task run_random(string name, longint unsigned seed, ebc_tb_env envs[$],
                         int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_ring_random test;
    test = new(name, seed, envs, num_streams, max_log2n);
    test.random_body();
  endtask

  // Draw ten beams, five per direction, with every role somewhere
  function void draw_beams();
    int unsigned east;
    int unsigned slots[2][$];
    for (int attempt = 0; attempt < 200; attempt++) begin
      bit seen[byte];
      east = 0;
      for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
        if (layouts[b] == null) layouts[b] = new(delay_limit);
        if (layouts[b].randomize() != 1) ebc_tb_log::error("beam randomize failed");
        if (layouts[b].dir == 0) east++;
        for (int n = 0; n < 4; n++) seen[layouts[b].letter(n)] = 1'b1;
      end
      if (east == 5 && seen.exists("H") && seen.exists("M") && seen.exists("T") &&
          seen.exists("p") && seen.exists("o"))
        break;
      if (attempt == 199) ebc_tb_log::error("no beam draw met the direction limit with every role");
    end

    // Spread the launches of each direction over the unit period, 100 samples apart
    for (int d = 0; d < 2; d++) begin
      for (int k = 0; k < 5; k++) slots[d].push_back(k);
      slots[d].shuffle();
    end
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      int unsigned d;
      d = layouts[b].dir;
      launches[b] = 150 + 100 * slots[d].pop_front() + layouts[b].launch_jitter +
          512 * layouts[b].launch_periods;
    end
  endfunction

  // Registers of one beam on one node from its layout
  function ebc_pkg::beam_cfg_t beam_setting(int unsigned beam, int unsigned node);
    ebc_pkg::beam_cfg_t cfg;
    ebc_tb_rand_beam layout;
    int unsigned wait_units;
    layout = layouts[beam];
    cfg = '0;
    cfg.dir = ebc_pkg::ring_dir_e'(layout.dir);
    cfg.out_fmt = layout.out_c4 ? ebc_pkg::FmtC4 : ebc_pkg::FmtC8;
    cfg.epoch = layout.epoch;
    cfg.launch_delay = 16'(layout.spare_launch);
    cfg.deadline = 16'(layout.spare_deadline);
    for (int s = 0; s < 4; s++) begin
      cfg.phase_step[s] = 32'(prng.next64());
      cfg.phase[s] = 32'(prng.next64());
    end
    case (layout.letter(node))
      "H": begin
        cfg.role = ebc_pkg::RoleHead;
        cfg.launch_delay = 16'(launches[beam]);
        cfg.deadline = 16'(layout.head_deadline);
      end
      "M", "T": begin
        cfg.role = layout.letter(node) == "T" ? ebc_pkg::RoleTail : ebc_pkg::RoleMiddle;

        // Each member waits one unit longer than the member before it
        wait_units = layout.first_wait;
        for (int unsigned where = 1; where < layout.position(node); where++)
          if (layout.letter(node_at(layout, where)) == "M") wait_units++;
        cfg.deadline = 16'(launches[beam] + HeadLatency + HopLatency * (layout.position(node) - 1) +
                           ArrivalSlack + 512 * wait_units);
        if (cfg.deadline > delay_limit)
          ebc_tb_log::error($sformatf("beam %0d: node %0d deadline %0d above the limit %0d", beam,
                                      node, cfg.deadline, delay_limit));
      end
      default: cfg.role = ebc_pkg::RoleOff;
    endcase
    return cfg;
  endfunction

  // Node at a position along a beam
  static function int unsigned node_at(ebc_tb_rand_beam layout, int unsigned where);
    return layout.dir == 0 ? (layout.head + where) % 4 : (layout.head + 4 - where) % 4;
  endfunction

  // Put every beam's layout into the plan and count the roles, directions and formats
  function void fill_plan(bit [9:0] beams);
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      string letters;
      if (!beams[b]) continue;
      letters = "----";
      for (int n = 0; n < 4; n++) begin
        byte role;
        plan[n][b] = beam_setting(b, n);
        role = layouts[b].letter(n);
        if (!role_hits.exists(role)) role_hits[role] = 0;
        role_hits[role]++;
        if (role inside {"H", "M", "T"}) letters.putc(n, role);
      end
      roles[b] = letters;
      dirs[b] = layouts[b].dir;
      formats[b] = layouts[b].out_c4;
      planned[b] = 1'b1;
      ebc_tb_log::info($sformatf(
          "beam %0d: nodes %s%s%s%s, %s, %s, launch %0d, deadlines %0d/%0d/%0d/%0d, epoch 0x%04h",
          b, layouts[b].letter(0), layouts[b].letter(1), layouts[b].letter(2), layouts[b].letter(3),
          pick(layouts[b].dir == 0, "east", "west"), pick(layouts[b].out_c4, "4+4", "8+8"),
          launches[b], plan[0][b].deadline, plan[1][b].deadline, plan[2][b].deadline,
          plan[3][b].deadline, layouts[b].epoch));
    end
  endfunction

  // Choose strings through a function, because a conditional pads the shorter one
  static function string pick(bit condition, string chosen, string other);
    return condition ? chosen : other;
  endfunction

  // Stream settings with a random length and format
  function ebc_pkg::stream_cfg_t random_stream_cfg(int unsigned node, int unsigned stream,
                                                   int unsigned length_log2n);
    ebc_pkg::stream_cfg_t cfg;
    cfg = envs[node].stream_cfg(stream, stream_c4[node][stream] ? ebc_pkg::FmtC4 : ebc_pkg::FmtC8,
                                stream_epochs[stream]);
    cfg.log2n = ebc_pkg::log2n_t'(length_log2n);
    cfg.fft_scale = '0;
    for (int unsigned k = 0; k < length_log2n - 4; k++) cfg.fft_scale[13-length_log2n+k] = 1'b1;
    return cfg;
  endfunction

  // Start every stream with its drawn length, then land the drawn beams
  task random_start();
    longint unsigned latest;
    latest = 0;
    foreach (envs[n]) begin
      int unsigned streams[$];
      longint unsigned at;
      for (int s = 0; s < num_streams; s++) begin
        envs[n].cp.write_stream(s, random_stream_cfg(n, s, stream_log2n[s]));
        streams.push_back(s);
      end
      envs[n].cp.start_streams(streams, at);
      starts.push_back(at);
      if (at > latest) latest = at;
    end
    ring.land_beams(plan, planned, latest, beams_at);
    ebc_tb_log::info($sformatf("streams start by %0d, beams land at %0d", latest, beams_at));
  endtask

  // A link carries a beam when its sender is the head or a node between head and tail
  function bit link_used(int unsigned node, int unsigned dir);
    for (int b = 0; b < ebc_pkg::NumBeams; b++)
      if (layouts[b].dir == dir && layouts[b].position(node) < layouts[b].hops) return 1'b1;
    return 1'b0;
  endfunction

  function int unsigned pick_link();
    int unsigned used[$];
    for (int i = 0; i < 8; i++) if (link_used(i / 2, i % 2)) used.push_back(i);
    return used[prng.below(used.size())];
  endfunction

  function longint unsigned generated_total();
    longint unsigned total;
    total = 0;
    foreach (ring.ring.nodes[n]) total += ring.ring.nodes[n].generated[0] + ring.ring.nodes[n].generated[1];
    return total;
  endfunction

  // CRC windows and one outage, on links that carry beams
  task link_events();
    wait_all(ring.ring.nodes[0].ready(beams_at) + 512 * events.link_lead);
    for (int round = 0; round < 2; round++) begin
      if ((round == 0) == events.outage_first) begin
        int unsigned receiver;
        int unsigned lost_before;
        longint unsigned generated_before;
        longint unsigned skips_before;
        outage_link = pick_link();
        receiver = ring.ring.downstream(outage_link / 2, outage_link % 2);
        lost_before = ring.agent(outage_link / 2, outage_link % 2).lost;
        generated_before = generated_total();
        skips_before = ring.ring.nodes[receiver].skips_sent[0] +
            ring.ring.nodes[receiver].skips_sent[1];
        ebc_tb_log::info($sformatf("link %0d%s: outage for %0d cycles", outage_link / 2,
                                   outage_link % 2 == 0 ? "E" : "W", events.outage_cycles));
        ring.link(outage_link / 2, outage_link % 2).outage = 1'b1;
        repeat (events.outage_cycles) @(posedge envs[0].nif.clk_core);
        ring.link(outage_link / 2, outage_link % 2).outage = 1'b0;
        repeat (6000) @(posedge envs[0].nif.clk_core);
        outage_lost = ring.agent(outage_link / 2, outage_link % 2).lost - lost_before;
        outage_generated = generated_total() - generated_before;
        outage_skips = ring.ring.nodes[receiver].skips_sent[0] +
            ring.ring.nodes[receiver].skips_sent[1] - skips_before;
        ebc_tb_log::info($sformatf("link %0d%s: %0d packets lost, the ring generated %0d units and node %0d skipped %0d since",
                                   outage_link / 2, outage_link % 2 == 0 ? "E" : "W", outage_lost,
                                   outage_generated, receiver, outage_skips));
      end else begin
        // Windows shorter than a unit period, CrcSpacing apart, never hit two
        // consecutive units of one flow
        for (int w = 0; w < events.crc_windows; w++) begin
          int unsigned link;
          int unsigned receiver;
          longint unsigned drops_before;
          link = pick_link();
          crc_links.push_back(link);
          receiver = ring.ring.downstream(link / 2, link % 2);
          drops_before = ring.ring.nodes[receiver].drops[link%2][ebc_pkg::DropCrc];
          ring.link(link / 2, link % 2).flip_percent = 100;
          repeat (events.crc_cycles) @(posedge envs[0].nif.clk_core);
          ring.link(link / 2, link % 2).flip_percent = 0;
          repeat (CrcSpacing) @(posedge envs[0].nif.clk_core);
          crc_drops += ring.ring.nodes[receiver].drops[link%2][ebc_pkg::DropCrc] - drops_before;
          ebc_tb_log::info($sformatf("link %0d%s: bit flips for %0d cycles, %0d CRC drops at node %0d",
                                     link / 2, link % 2 == 0 ? "E" : "W", events.crc_cycles,
                                     ring.ring.nodes[receiver].drops[link%2][ebc_pkg::DropCrc] -
                                     drops_before, receiver));
        end
      end
      repeat (events.link_gap * 896) @(posedge envs[0].nif.clk_core);
    end
  endtask

  // Stop a stream at a head or middle node of some beam
  task stop_member();
    int unsigned candidates[$];
    for (int n = 0; n < 4; n++) begin
      bit member;
      member = 1'b0;
      for (int b = 0; b < ebc_pkg::NumBeams; b++)
        if (layouts[b].letter(n) inside {"H", "M"}) member = 1'b1;
      if (member) candidates.push_back(n);
    end
    stop_node = candidates[prng.below(candidates.size())];
    stop_stream = (events.length_stream + 1 + prng.below(num_streams - 1)) % num_streams;
    missing_before = ring.ring.nodes[stop_node].missing_units[stop_stream];
    // Retry later when the count chosen is taken by a pending arm
    for (int attempt = 0; attempt < 4 && stop_at == '1; attempt++) begin
      if (attempt > 0) repeat (2000) @(posedge envs[0].nif.clk_core);
      envs[stop_node].cp.stop_stream(stop_stream, stop_at);
    end
    if (stop_at == '1) begin
      ebc_tb_log::error($sformatf("node%0d: stop of stream %0d refused", stop_node, stop_stream));
      return;
    end
    ebc_tb_log::info($sformatf("node%0d: stream %0d stops at %0d", stop_node, stop_stream,
                               stop_at));
  endtask

  task restart_member();
    if (stop_at == '1) return;
    envs[stop_node].wait_count(stop_at + events.stop_frames * nmax());
    for (int attempt = 0; attempt < 4 && restart_at == '1; attempt++) begin
      if (attempt > 0) repeat (2000) @(posedge envs[0].nif.clk_core);
      envs[stop_node].cp.start_stream(stop_stream, random_stream_cfg(stop_node, stop_stream,
                                                                     stream_log2n[stop_stream]),
                                      restart_at);
    end
    if (restart_at == '1)
      ebc_tb_log::error($sformatf("node%0d: restart of stream %0d refused", stop_node, stop_stream));
    ebc_tb_log::info($sformatf("node%0d: stream %0d restarts at %0d", stop_node, stop_stream,
                               restart_at));
  endtask

  // New layouts for some beams, and a length change of one stream with or without them
  task reconfigure();
    ebc_pkg::stream_cfg_t lengths[4][4];
    ebc_pkg::beam_cfg_t change[4][ebc_pkg::NumBeams];
    int unsigned picked;
    bit [3:0] stream_mask;
    longint unsigned after;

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

        // Launch no earlier than before, so that the first new unit cannot
        // overtake the last old one at a node of both chains
        if (fresh.launch_periods < layouts[beam].launch_periods)
          fresh.launch_periods = layouts[beam].launch_periods;
        differs = 1'b0;
        for (int n = 0; n < 4; n++) if (fresh.letter(n) != layouts[beam].letter(n)) differs = 1'b1;
        if (!differs) continue;
        launches[beam] = launches[beam] % 512 + 512 * fresh.launch_periods;
        layouts[beam] = fresh;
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
    stream_mask = 4'(1 << events.length_stream);
    for (int n = 0; n < 4; n++) begin
      for (int s = 0; s < 4; s++) lengths[n][s] = '0;
      lengths[n][events.length_stream] = random_stream_cfg(n, events.length_stream,
                                                           events.new_log2n);
      lengths[n][events.length_stream].model_load = 1'b0;
      lengths[n][events.length_stream].enable = 1'b1;
    end
    // Land after a pending stop, so that no two arms of a node share a count
    after = stop_at == '1 ? 0 : stop_at;
    if (events.joint) begin
      ring.land_beams_streams(change, changed, lengths, stream_mask, after, membership_at);
      length_at = membership_at;
    end else begin
      ring.land_beams_streams(change, 10'h000, lengths, stream_mask, after, length_at);
      ring.land_beams(change, changed, length_at, membership_at);
    end
    ebc_tb_log::info($sformatf("beams 0x%03h change members at %0d, stream %0d goes from %0d to %0d points at %0d",
                               changed, membership_at, events.length_stream, 1 << old_log2n,
                               1 << events.new_log2n, length_at));
  endtask

  // Arms in one sequence, because the nodes' APB drivers serve one caller at a time
  task arm_events();
    wait_all(beams_at + 512);
    if (!events.stop_late) stop_member();
    reconfigure();
    if (events.stop_late) stop_member();
    restart_member();
  endtask

  task random_body();
    int unsigned slacks[4];
    if (envs.size() != 4) begin
      ebc_tb_log::error($sformatf("%s needs the four-node harness", name));
      return;
    end
    process::self().srandom(int'(seed));
    bring_up();

    // Draw the beams, the streams and the events
    draw_beams();
    events = new();
    events.num_streams = num_streams;
    if (events.randomize() != 1) ebc_tb_log::error("event randomize failed");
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
    ebc_tb_log::info($sformatf(
        "events: %s membership change of %0d beams, stream %0d to %0d points, %0d CRC windows of %0d cycles, outage of %0d cycles %s, stop %s for %0d frames",
        pick(events.joint, "joint", "separate"), events.changed_beams, events.length_stream,
        1 << events.new_log2n, events.crc_windows, events.crc_cycles, events.outage_cycles,
        pick(events.outage_first, "first", "second"), pick(events.stop_late, "late", "early"),
        events.stop_frames));
    random_start();

    fork
      link_events();
      arm_events();
    join
    wait_all(ring.ring.nodes[0].ready(membership_at) + 16 * 512);

    slacks = '{40, 40, 40, 40};
    finish_nodes(slacks);
    check_hits();
  endtask

  // Print what the seed hit, and fail what it was meant to hit and did not
  function void check_hits();
    longint unsigned missing_after;
    int unsigned actions[string];
    int unsigned lengths_missing;
    bit new_tail_seen;
    foreach (ring.agents[i])
      foreach (ring.agents[i].actions[action]) begin
        if (!actions.exists(action)) actions[action] = 0;
        actions[action] += ring.agents[i].actions[action];
      end
    foreach (role_hits[role])
      ebc_tb_log::info($sformatf("hits: role %s on %0d beam-nodes", role, role_hits[role]));
    ebc_tb_log::info($sformatf("hits: %0d beams east, %0d west, %0d in 8+8, %0d in 4+4",
                               dir_hits[0], dir_hits[1], fmt_hits[0], fmt_hits[1]));
    foreach (actions[action])
      ebc_tb_log::info($sformatf("hits: %0d packets checked on the links by action %s", actions[action],
                                 action));
    foreach (ring.agents[i])
      ebc_tb_log::info($sformatf("hits: %s %0d packets matched with their contributions checked",
                                 ring.agents[i].name, ring.agents[i].matched));

    // Roles and directions, by the packets that show them
    if (!role_hits.exists("H") || !role_hits.exists("M") || !role_hits.exists("T") ||
        !role_hits.exists("p") || !role_hits.exists("o"))
      ebc_tb_log::error("hits: the draw left a role out");
    if (!actions.exists("launch") || !actions.exists("combine") || !actions.exists("forward, off"))
      ebc_tb_log::error("hits: no launched, combined or passed-on packet was checked");
    if (dir_hits[0] == 0 || dir_hits[1] == 0) ebc_tb_log::error("hits: one direction has no beam");
    if (fmt_hits[0] == 0 || fmt_hits[1] == 0) ebc_tb_log::error("hits: one beam format is unused");

    // Every length that a stream ran was combined somewhere
    lengths_missing = 0;
    for (int s = 0; s < num_streams; s++) begin
      int unsigned ran[$];
      ran.push_back(s == events.length_stream ? old_log2n : stream_log2n[s]);
      if (s == events.length_stream) ran.push_back(stream_log2n[s]);
      foreach (ran[i]) begin
        int unsigned combined;
        combined = 0;
        foreach (ring.ring.nodes[n])
          for (int b = 0; b < ebc_pkg::NumBeams; b++)
            combined += ring.ring.nodes[n].combined(b * 4 + s, ran[i]);
        ebc_tb_log::info($sformatf("hits: stream %0d at %0d points, %0d units combined", s,
                                   1 << ran[i], combined));
        if (combined == 0) lengths_missing++;
      end
    end
    if (lengths_missing != 0)
      ebc_tb_log::error($sformatf("hits: %0d lengths were never combined on the ring", lengths_missing));

    // Events
    new_tail_seen = 1'b1;
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      int unsigned tail;
      if (!changed[b]) continue;
      tail = node_at(layouts[b], layouts[b].hops);
      for (int s = 0; s < num_streams; s++) begin
        ebc_tb_scoreboard board;
        board = envs[tail].scoreboard;
        if (!board.beam_any[b*4+s] || board.beam_last[b*4+s] < membership_at + 4 * 512) begin
          new_tail_seen = 1'b0;
          ebc_tb_log::error($sformatf("hits: new tail node%0d sent no beam %0d stream %0d unit after the change",
                                      tail, b, s));
        end
      end
    end
    ebc_tb_log::info($sformatf("hits: membership change at %0d, new tails %s", membership_at,
                               pick(new_tail_seen, "sent", "missing")));
    ebc_tb_log::info($sformatf("hits: %0d CRC drops, outage lost %0d packets, then %0d generated and %0d skips",
                               crc_drops, outage_lost, outage_generated, outage_skips));
    if (crc_drops == 0) ebc_tb_log::error("hits: no CRC error was counted");
    if (outage_lost == 0 || outage_generated == 0)
      ebc_tb_log::error("hits: the outage lost no packet or generated no unit");
    missing_after = ring.ring.nodes[stop_node].missing_units[stop_stream];
    ebc_tb_log::info($sformatf("hits: node%0d stream %0d stopped from %0d to %0d, %0d units of it sent without local data",
                               stop_node, stop_stream, stop_at, restart_at,
                               missing_after - missing_before));
    if (stop_at == '1 || missing_after == missing_before)
      ebc_tb_log::error("hits: the stopped stream left no unit without local data");

    // Least margin of an accepted packet to its deadline, against the design's ArrivalSlack
    foreach (ring.ring.nodes[n])
      if (ring.ring.nodes[n].deadline_slack != '1)
        ebc_tb_log::info($sformatf("hits: node%0d accepted its packets at least %0d samples before their deadlines",
                                   n, ring.ring.nodes[n].deadline_slack));
  endfunction
endclass
