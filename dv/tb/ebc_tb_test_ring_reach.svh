// Four-node reset and RAM error test

class ebc_tb_test_ring_reach extends ebc_tb_test_ring_faults;
  // What the resets did, for the hit checks
  bit ingest_done[4];
  bit core_done[4];
  bit core_inside[4];
  bit cut_any[4];
  longint unsigned reset_counts[4];
  longint unsigned land_counts[4];
  bit [9:0] tails_at_reset[4];

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    super.new(name, seed, envs, num_streams, max_log2n);
    foreach (ingest_done[n]) begin
      ingest_done[n] = 1'b0;
      core_done[n] = 1'b0;
      core_inside[n] = 1'b0;
      cut_any[n] = 1'b0;
      tails_at_reset[n] = '0;
    end
  endfunction

  static task run_reach(string name, longint unsigned seed, ebc_tb_env envs[$],
                        int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_ring_reach test;
    test = new(name, seed, envs, num_streams, max_log2n);
    test.reach_body();
  endtask

  // Wait until a ring output of a node is inside a data packet with more flits to come,
  // three time units after an edge
  task wait_output_inside(int unsigned node, output bit found);
    virtual ebc_tb_node_if nif;
    int unsigned left[2];
    nif = envs[node].nif;
    left = '{0, 0};
    found = 1'b0;
    for (int cycle = 0; cycle < 200000; cycle++) begin
      bit valid[2];
      bit sop[2];
      bit [7:0] kind[2];
      @(posedge nif.clk_core);
      #3;
      valid = '{nif.east_valid === 1'b1, nif.west_valid === 1'b1};
      sop = '{nif.east_sop === 1'b1, nif.west_sop === 1'b1};
      kind = '{nif.east_data[7:0], nif.west_data[7:0]};
      for (int d = 0; d < 2; d++) begin
        if (valid[d] && sop[d]) left[d] = kind[d] == 8'd1 ? 0 : ebc_pkg::RingPacketFlits - 1;
        else if (valid[d] && left[d] > 0) left[d]--;
        else if (!valid[d]) left[d] = 0;
        if (valid[d] && !sop[d] && left[d] > 1) found = 1'b1;
      end
      if (found) return;
    end
    ebc_tb_log::error($sformatf("node%0d: never sent inside a data packet", node));
  endtask

  // Ingest reset of every node in traffic, at staggered times. Then wait until
  // the units that the fill flags reach are past on every node, because their
  // skew rows are never read (ring document, Skew buffer), so that the RAM
  // errors injected next are read and counted.
  task ingest_all();
    int unsigned delays[4];
    int unsigned lengths[4];
    longint unsigned fills_end[4];
    longint unsigned clean;
    foreach (delays[n]) begin
      delays[n] = prng.below(1800);
      lengths[n] = 20 + prng.below(181);
    end
    fork
      begin
        foreach (envs[n]) begin
          automatic int node = n;
          fork
            begin
              repeat (delays[node]) @(posedge envs[0].nif.clk_core);
              ebc_tb_log::info($sformatf("node%0d: ingest reset for %0d ingest cycles", node,
                                         lengths[node]));
              envs[node].ingest_reset(lengths[node]);
              fills_end[node] = ring.now(node);
              ring.coverage.sample_reset(node, 1'b0);
              ingest_done[node] = 1'b1;
            end
          join_none
        end
        wait fork;
      end
    join

    // Skip the last flagged frame, seven frames of the longest length after the last fill
    clean = 0;
    foreach (fills_end[n]) if (fills_end[n] + 8 * nmax() > clean) clean = fills_end[n] + 8 * nmax();
    clean = (clean + 511) / 512 * 512;
    ebc_tb_log::info($sformatf("reach: fill flags end before unit %0d, waiting for its rows", clean));
    wait_all(ring.ring.nodes[0].ready(clean));
  endtask

  // Single-bit errors in group 8 and group 9, on two different members at once
  task ram_errors();
    int unsigned skew_node;
    int unsigned queue_node;
    skew_node = pick_member();
    queue_node = pick_member();
    for (int attempt = 0; attempt < 16 && queue_node == skew_node; attempt++)
      queue_node = pick_member();
    if (queue_node == skew_node) begin
      ram_single(skew_node, int'(ebc_pkg::RamSkew), 2000);
      ram_single(queue_node, int'(ebc_pkg::RamTxQueue), 1000);
      return;
    end
    fork
      ram_single(skew_node, int'(ebc_pkg::RamSkew), 2000);
      ram_single(queue_node, int'(ebc_pkg::RamTxQueue), 1000);
    join
  endtask

  // Core reset of one node in traffic, between packets or inside a packet on its outputs.
  // Its input links are down until its RAMs are clear, then it loads its tables and its
  // streams and beams land again at one count.
  task core_reset_at(int unsigned node, bit in_packet);
    ebc_pkg::beam_cfg_t node_cfg[ebc_pkg::NumBeams];
    longint unsigned now;
    longint unsigned at;
    bit [31:0] data;
    bit accepted;
    bit found;
    bit cut[2];

    // Note the beams the node ends, whose beam packets must resume after the landing
    for (int b = 0; b < ebc_pkg::NumBeams; b++)
      tails_at_reset[node][b] = layouts[b].letter(node) == "T";

    // Assert the reset at the chosen point with both inputs down
    if (in_packet) begin
      wait_output_inside(node, found);
      if (!found) return;
    end else begin
      wait_ring_idle(node);
    end
    for (int d = 0; d < 2; d++) ring.link(ring.ring.upstream(node, d), d).outage = 1'b1;
    ring.ring.nodes[node].in_reset = 1'b1;
    envs[node].core_reset_assert();
    envs[node].coverage.sample_reset(1'b1);
    ring.coverage.sample_reset(node, 1'b1);
    reset_counts[node] = ring.now(node);
    core_inside[node] = in_packet;
    ebc_tb_log::info($sformatf("node%0d: core reset %s near count %0d, its input links down", node,
                               pick(in_packet, "inside a packet", "between packets"),
                               reset_counts[node]));

    // Close the packets that the reset cut on the outputs
    repeat (4) @(posedge envs[node].nif.clk_core);
    for (int d = 0; d < 2; d++) begin
      cut[d] = ring.agent(node, d).open != null;
      cut_sender(node, d);
    end
    cut_any[node] = cut[0] || cut[1];
    if (in_packet && !cut_any[node])
      ebc_tb_log::error($sformatf("node%0d: the reset cut no packet on its outputs", node));
    repeat (3996) @(posedge envs[node].nif.clk_core);

    // Release it, start its models over and bring its inputs back once the RAMs are clear
    ring.reset_node(node);
    envs[node].core_reset_release(0);

    // Restart the tail's in-order check, because the beams resume at the landing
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
    if (at > ring.last_arm) ring.last_arm = at;
    land_counts[node] = at;
    core_done[node] = accepted;
    ebc_tb_log::info($sformatf("node%0d: streams and beams land again at %0d", node, at));
    wait_all(ring.ring.nodes[0].ready(at + 8 * nmax()) + span(1000, 4000));
  endtask

  // Core resets of the two pairs of opposite nodes, one of each pair inside a packet
  task core_all();
    int unsigned first_pair;
    first_pair = prng.below(2);
    for (int p = 0; p < 2; p++) begin
      int unsigned low;
      bit low_in_packet;
      low = p == 0 ? first_pair : 1 - first_pair;
      low_in_packet = prng.chance(50);
      fork
        core_reset_at(low, low_in_packet);
        core_reset_at(low + 2, !low_in_packet);
      join
    end
  endtask

  task reach_body();
    int unsigned slacks[4];
    if (envs.size() != 4) begin
      ebc_tb_log::error($sformatf("%s needs the four-node harness", name));
      return;
    end
    process::self().srandom(int'(seed));
    bring_up();

    // Draw the beams and streams as the fault tests do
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
    random_start();
    wait_all(ring.ring.nodes[0].ready(beams_at) + 2 * 512);

    // Resets of every node in both domains, and RAM errors between them
    ebc_tb_log::info("reach: ingest resets of every node");
    ingest_all();
    ebc_tb_log::info("reach: single-bit RAM errors in groups 8 and 9");
    ram_errors();
    ebc_tb_log::info("reach: core resets of every node");
    core_all();

    // New members for some beams in the arm that changes a stream's length
    joint_reconfigure();
    wait_all(ring.ring.nodes[0].ready(membership_at) + 8 * 512);

    // Each reset node's own books may miss the chunks from its reset to its landing
    slacks = '{40, 40, 40, 40};
    foreach (slacks[n])
      if (core_done[n]) slacks[n] = int'((land_counts[n] - reset_counts[n]) / 512) + 40;
    finish_nodes(slacks);
    check_reach();
  endtask

  // Every node was reset in both domains and came back, and the joint change took
  function void check_reach();
    int unsigned combined;
    foreach (envs[n]) begin
      ebc_tb_log::info($sformatf("hits: node%0d ingest reset %s, core reset %s%s", n,
                                 pick(ingest_done[n], "done", "missing"),
                                 pick(core_done[n], "done", "missing"),
                                 pick(core_inside[n], " inside a packet", " between packets")));
      if (!ingest_done[n]) ebc_tb_log::error($sformatf("hits: node%0d had no ingest reset", n));
      if (!core_done[n]) ebc_tb_log::error($sformatf("hits: node%0d had no core reset", n));

      // The beams that the node ended before its reset resume at its output
      for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
        if (!tails_at_reset[n][b]) continue;
        for (int s = 0; s < num_streams; s++) begin
          ebc_tb_scoreboard board;
          board = envs[n].scoreboard;
          if (!board.beam_any[b*4+s] || board.beam_last[b*4+s] < land_counts[n] + 4 * 512)
            ebc_tb_log::error($sformatf("hits: node%0d sent no beam %0d stream %0d unit after its landing",
                                        n, b, s));
        end
      end
    end

    combined = 0;
    for (int b = 0; b < ebc_pkg::NumBeams; b++)
      if (changed[b])
        foreach (ring.ring.nodes[n])
          combined += ring.ring.nodes[n].combined(b * 4 + events.length_stream, events.new_log2n);
    ebc_tb_log::info($sformatf("hits: %0d units of stream %0d combined at %0d points in the changed beams 0x%03h",
                               combined, events.length_stream, 1 << events.new_log2n, changed));
    if (combined == 0)
      ebc_tb_log::error("hits: no changed beam combined the stream at its new length");
  endfunction
endclass
