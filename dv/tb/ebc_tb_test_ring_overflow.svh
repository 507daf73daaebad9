// Four-node receive queue overflow test

class ebc_tb_test_ring_overflow extends ebc_tb_test_ring;
  localparam int unsigned UnitCycles = 896;
  localparam int unsigned LostUnits = 8;
  localparam int unsigned SkipUnits = 3;
  localparam int unsigned ReleaseMargin = 50;

  // Links that took a burst, as 2 x sender + direction
  bit burst_links[8];

  // Node and direction pairs that end no beam in any layout, whose generated and skip
  // counters count only the packets on their output link
  bit never_tail[4][2];

  // Fault counters of every node at the end
  longint unsigned values[4][$];

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    super.new(name, seed, envs, num_streams, max_log2n);
    foreach (burst_links[i]) burst_links[i] = 1'b0;
    foreach (never_tail[n, d]) never_tail[n][d] = 1'b1;
  endfunction

  static task run_overflow(string name, longint unsigned seed, ebc_tb_env envs[$],
                           int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_ring_overflow test;
    test = new(name, seed, envs, num_streams, max_log2n);
    test.overflow_body();
  endtask

  // Roles of a beam whose head is a node, three hops in a direction
  static function string chain(int unsigned head, int unsigned dir);
    string letters;
    letters = "----";
    for (int k = 0; k < 4; k++) begin
      int unsigned node;
      node = dir == 0 ? (head + k) % 4 : (head + 4 - k) % 4;
      letters.putc(node, k == 0 ? "H" : k == 3 ? "T" : "M");
    end
    return letters;
  endfunction

  // Five beams each way, east from one head and west from another, launches drawn
  function void layout(int unsigned east_head, int unsigned west_head, int unsigned epoch);
    int unsigned slots[$];
    for (int k = 0; k < 5; k++) slots.push_back(k);
    slots.shuffle();
    for (int b = 0; b < 5; b++)
      add_beam(b, chain(east_head, 0), 0, b % 2, 150 + 100 * slots[b] + prng.below(30));
    slots.shuffle();
    for (int b = 5; b < ebc_pkg::NumBeams; b++)
      add_beam(b, chain(west_head, 1), 1, b % 2, 150 + 100 * slots[b-5] + prng.below(30));
    never_tail[(east_head + 3) % 4][0] = 1'b0;
    never_tail[(west_head + 1) % 4][1] = 1'b0;
    make_plan(epoch);
    check_plan();
  endfunction

  // Sample the sender's header on a link and keep the newest unit of each flow
  task sample_link(virtual ebc_tb_link_if vif, ref longint unsigned newest[int unsigned],
                   ref ebc_pkg::ring_hdr_t headers[int unsigned]);
    ebc_pkg::ring_hdr_t header;
    int unsigned flow;
    @(posedge envs[0].nif.clk_core);
    #1;
    if (vif.trace_valid !== 1'b1 || vif.trace_sop !== 1'b1) return;
    header = vif.trace_data;
    if (header.kind > 1) return;
    flow = 256 * int'(header.beam) + int'(header.stream);
    if (!newest.exists(flow) || header.timestamp > newest[flow]) newest[flow] = header.timestamp;
    headers[flow] = header;
  endtask

  // Skip packet of a flow with the settings and hop count of the sender's own packets
  function ebc_ref_ring_packet follow_skip(ebc_pkg::ring_hdr_t header, longint unsigned unit);
    ebc_ref_ring_packet packet;
    longint unsigned n;
    n = longint'(1) << header.log2n;
    packet = new();
    packet.kind = 1;
    packet.beam = header.beam;
    packet.stream = header.stream;
    packet.timestamp = unit;
    packet.log2n = header.log2n;
    packet.chunk = n >= 512 ? int'((unit % n) / 512) : 0;
    packet.beam_epoch = header.beam_epoch;
    packet.stream_epoch = header.stream_epoch;
    packet.contributors = 0;
    packet.flags = 1 << ebc_pkg::RingFlagSkip;
    packet.hops = header.hops;
    for (int c = 0; c < ebc_pkg::ChunkChannels; c++) begin
      packet.re[c] = 0;
      packet.im[c] = 0;
    end
    packet.seal();
    return packet;
  endfunction

  // Lose a long run of units of every flow on a link, so that each flow catches up for
  // long. Then one held unit of every flow arrives back to back with skip packets of
  // the next units right behind, one a cycle.
  task burst(int unsigned link);
    virtual ebc_tb_link_if vif;
    ebc_tb_link_agent agent;
    int unsigned sender;
    int unsigned receiver;
    string label;
    longint unsigned newest[int unsigned];
    ebc_pkg::ring_hdr_t headers[int unsigned];
    int unsigned flows[$];
    int unsigned waiting[$];
    longint unsigned unit;
    longint unsigned opening;
    int unsigned injected;
    int unsigned cycles;
    bit behind;
    sender = link / 2;
    receiver = ring.ring.downstream(sender, link % 2);
    label = $sformatf("link %0d%s", sender, link % 2 == 0 ? "E" : "W");
    vif = ring.link(sender, link % 2);
    agent = ring.agent(sender, link % 2);

    // Pick the held unit, whose packets no flow has sent yet
    unit = (ring.now(sender) / 512) * 512;
    while (ring.ring.nodes[receiver].ready(unit) < ring.now(sender) + LostUnits * 512) unit += 512;
    opening = ring.ring.nodes[receiver].ready(unit + SkipUnits * 512) + ReleaseMargin;
    ebc_tb_log::info($sformatf("%s: units lost up to %0d, which is held until %0d, then skip packets of the next %0d",
                               label, unit, opening, SkipUnits));

    // Drop every packet and learn the flows of the link
    vif.drop_percent = 100;
    while (ring.now(sender) + 100 < ring.ring.nodes[receiver].ready(unit))
      sample_link(vif, newest, headers);
    foreach (newest[flow]) flows.push_back(flow);
    flows.sort() with (launches[item / 256]);

    // Hold the unit of every flow, arming a slot again once its packet is taken
    waiting = flows;
    while (ring.now(receiver) < opening) begin
      for (int i = 0; i < 16 && waiting.size() > 0; i++) begin
        if (vif.hold_armed[i]) continue;
        vif.hold_beam[i] = waiting[0] / 256;
        vif.hold_stream[i] = waiting[0] % 256;
        vif.hold_unit[i] = unit;
        vif.hold_drop[i] = 1'b0;
        vif.hold_armed[i] = 1'b1;
        void'(waiting.pop_front());
      end
      sample_link(vif, newest, headers);
    end
    for (int i = 0; i < 16; i++) vif.hold_armed[i] = 1'b0;
    if (vif.held_packets != flows.size())
      ebc_tb_log::error($sformatf("%s: %0d of %0d flows held at unit %0d", label, vif.held_packets,
                                  flows.size(), unit));

    // Release the held units and put the skip packets right behind them
    vif.hold_release = 1'b1;
    injected = agent.injected;
    for (int k = 1; k <= SkipUnits; k++) begin
      foreach (flows[f]) begin
        ebc_ref_ring_packet skip;
        skip = follow_skip(headers[flows[f]], unit + 512 * k);
        vif.inject_flits[0] = skip.flits[0];
        vif.inject_length = 1;
        vif.inject_gap = 1;
        vif.inject_left = 1;
        injected++;
        for (cycles = 0; agent.injected != injected && cycles < 2000; cycles++)
          sample_link(vif, newest, headers);
        if (agent.injected != injected)
          ebc_tb_log::error($sformatf("%s: the skip packet of unit %0d was never injected", label,
                                      unit + 512 * k));
      end
    end
    ebc_tb_log::info($sformatf("%s: %0d held units released at %0d and %0d skip packets injected",
                               label, flows.size(), ring.now(receiver), SkipUnits * flows.size()));

    // Keep dropping until the sender is past the skipped units, so that none arrives twice
    for (cycles = 0; cycles < 4 * UnitCycles; cycles++) begin
      behind = 1'b0;
      foreach (flows[f]) if (newest[flows[f]] < unit + SkipUnits * 512) behind = 1'b1;
      if (!behind) break;
      sample_link(vif, newest, headers);
    end
    if (behind) ebc_tb_log::error($sformatf("%s: the sender never passed unit %0d", label,
                                            unit + SkipUnits * 512));
    vif.drop_percent = 0;
    burst_links[link] = 1'b1;
    repeat (4 * UnitCycles) @(posedge envs[0].nif.clk_core);
  endtask

  // Read the queue full count at the receiver of a link
  task read_full(int unsigned link, output longint unsigned value);
    int unsigned receiver;
    receiver = ring.ring.downstream(link / 2, link % 2);
    envs[receiver].cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(1 - link % 2) +
                                   LinkDropOffset[int'(ebc_pkg::DropOverflow)], value);
  endtask

  // Log the queue full drops of one burst
  task report_burst(int unsigned link, longint unsigned earlier);
    longint unsigned later;
    read_full(link, later);
    ebc_tb_log::info($sformatf("link %0d%s: %0d queue full drops at node %0d in this burst",
                               link / 2, link % 2 == 0 ? "E" : "W", later - earlier,
                               ring.ring.downstream(link / 2, link % 2)));
  endtask

  // Bursts on the three links of each direction whose receivers are members of every
  // beam of it, both directions side by side
  task burst_round(int unsigned east_head, int unsigned west_head);
    for (int k = 0; k < 3; k++) begin
      int unsigned east_link;
      int unsigned west_link;
      longint unsigned east_before;
      longint unsigned west_before;
      east_link = 2 * ((east_head + k) % 4);
      west_link = 2 * ((west_head + 4 - k) % 4) + 1;
      read_full(east_link, east_before);
      read_full(west_link, west_before);
      fork
        burst(east_link);
        burst(west_link);
      join
      report_burst(east_link, east_before);
      report_burst(west_link, west_before);
    end
  endtask

  task overflow_body();
    ebc_pkg::beam_cfg_t change[4][ebc_pkg::NumBeams];
    longint unsigned at;
    int unsigned first[2];
    int unsigned second[2];
    bring_up();
    log2n = 8;

    // Wait close to the delay limit at every member. The held unit arrives about 1,600
    // samples late, behind the ready count of the last skipped unit, and the lost units
    // that are not yet due then are caught up.
    deadline_base = 3000;
    deadline_step = 150;
    first[0] = prng.below(2);
    first[1] = 3 - prng.below(2);
    second[0] = first[0] + 2;
    second[1] = (first[1] + 2) % 4;
    layout(first[0], first[1], 16'h1D00);
    start();

    // Check every unit against the contributors it claims, because the model does not
    // predict which packets the queue drops
    foreach (ring.ring.nodes[n]) begin
      ring.ring.nodes[n].claim_from = beams_at;
      for (int f = 0; f < ebc_pkg::NumFlows; f++) ring.ring.nodes[n].beam_held[f] = 1'b1;
    end
    ring.check_counts = 1'b0;
    draining = 1'b1;
    fork
      drain_claims();
    join_none

    // Bursts in the first layout, then in the layout two nodes on
    wait_units(4);
    burst_round(first[0], first[1]);
    layout(second[0], second[1], 16'h1E00);
    for (int n = 0; n < 4; n++)
      for (int b = 0; b < ebc_pkg::NumBeams; b++) change[n][b] = plan[n][b];
    ring.land_beams(change, 10'h3FF, 0, at);

    // Start the in-order check of a flow at the switch unit on the links whose sender
    // joins it only there. The old tail of a direction sent its units to the output
    // packetizer and none on its output link.
    foreach (ring.agents[i])
      for (int f = 0; f < ebc_pkg::NumFlows; f++)
        if (!ring.agents[i].claim_any[f]) begin
          ring.agents[i].claim_any[f] = 1'b1;
          ring.agents[i].claim_last[f] = at - 512;
        end
    ebc_tb_log::info($sformatf("east beams from node %0d and west beams from node %0d land at %0d",
                               second[0], second[1], at));
    wait_all(ring.ring.nodes[0].ready(at + 4 * 512) + 2000);
    burst_round(second[0], second[1]);
    finish(0);
    draining = 1'b0;
    foreach (envs[n]) read_faults(n, values[n]);
    check_overflow();
  endtask

  // Queue full drops on every burst link, no drop of another fault, and counters that
  // agree with the packets on the wire
  task check_overflow();
    int unsigned per_link;
    per_link = ebc_pkg::NumDropCauses + 2;
    for (int link = 0; link < 8; link++) begin
      int unsigned sender;
      int unsigned dir;
      int unsigned receiver;
      int unsigned base;
      int unsigned full_index;
      int unsigned late_index;
      longint unsigned full;
      longint unsigned late;
      sender = link / 2;
      dir = link % 2;
      receiver = ring.ring.downstream(sender, dir);
      base = per_link * (1 - dir);
      full_index = base + int'(ebc_pkg::DropOverflow);
      late_index = base + int'(ebc_pkg::DropLate);
      full = values[receiver][full_index];
      late = values[receiver][late_index];
      ebc_tb_log::info($sformatf("link %0d%s: %0d arrivals, %0d queue full and %0d late drops at node %0d",
                                 sender, dir == 0 ? "E" : "W", ring.agent(sender, dir).arrivals, full,
                                 late, receiver));

      // Which queued packet is dropped is left open, so the count is bounded by the arrivals
      if (full + late > ring.agent(sender, dir).arrivals)
        ebc_tb_log::error($sformatf("link %0d%s: %0d drops for %0d arrivals", sender,
                                    dir == 0 ? "E" : "W", full + late,
                                    ring.agent(sender, dir).arrivals));
      if (full != 0) ring.coverage.sample_drop(link, int'(ebc_pkg::DropOverflow));
      else if (burst_links[link])
        ebc_tb_log::error($sformatf("link %0d%s: the burst gave no queue full drop at node %0d",
                                    sender, dir == 0 ? "E" : "W", receiver));
      for (int unsigned index = base; index < base + ebc_pkg::NumDropCauses; index++) begin
        longint unsigned count;
        count = values[receiver][index];
        if (index != full_index && index != late_index && count != 0)
          ebc_tb_log::error($sformatf("node%0d: %s counted %0d", receiver, fault_name(int'(index)),
                                      count));
      end
    end

    // The sinks hold TREADY high, and the ring document (Limits) has the output
    // drop a beam packet only under backpressure, so that a unit whose packet a
    // receive queue dropped still leaves its tail once
    foreach (envs[n]) begin
      for (int link = 0; link < 2; link++) begin
        longint unsigned dropped;
        dropped = values[n][per_link * link + ebc_pkg::NumDropCauses + 1];
        ebc_tb_log::info($sformatf("node%0d: link %0d counted %0d beam packets dropped at the output",
                                   n, link, dropped));
        if (dropped != 0)
          ebc_tb_log::error($sformatf("node%0d: link %0d dropped %0d beam packets at the output without backpressure",
                                      n, link, dropped));
      end
    end

    // Generated and skip counters of the nodes that end no beam in a direction
    foreach (envs[n]) begin
      for (int d = 0; d < 2; d++) begin
        longint unsigned generated;
        longint unsigned skips;
        int unsigned skip_index;
        if (!never_tail[n][d]) continue;
        skip_index = per_link * d + ebc_pkg::NumDropCauses;
        skips = values[n][skip_index];
        envs[n].cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(d) + LinkGenerated, generated);
        if (generated != ring.agent(n, d).sent_generated ||
            skips != ring.agent(n, d).sent_skips)
          ebc_tb_log::error($sformatf(
              "node%0d: link %0d counted %0d generated and %0d skips, the wire carried %0d and %0d",
              n, d, generated, skips,
              ring.agent(n, d).sent_generated, ring.agent(n, d).sent_skips));
      end
    end

    // Every claimed unit matched
    foreach (ring.agents[i])
      ebc_tb_log::info($sformatf("%s: %0d claimed units match, %0d differ", ring.agents[i].name,
                                 ring.agents[i].claim_matched, ring.agents[i].claim_differ));
    ebc_tb_log::info($sformatf(
        "tails: %0d claimed beam packets match (%0d combined, %0d generated, %0d skips, %0d empty), %0d differ",
        tail_claim_matched, tail_combined, tail_generated, tail_skips, tail_blank, tail_claim_differ));
    if (tail_claim_matched + tail_claim_differ == 0) ebc_tb_log::error("no tail sent a beam packet");
  endtask
endclass
