// Four-node tests of the ring rules

class ebc_tb_test_ring_rules extends ebc_tb_test_ring;
  // Wait of a due unit for its job (ring specification, Limits), and the row path's
  // 82 cycles to the last flit of the packet plus one packet ahead in the transmit queue
  localparam longint unsigned WaitBound = 1715;
  localparam longint unsigned SendBound = (82 + 33) * 4 / 7;

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    super.new(name, seed, envs, num_streams, max_log2n);
  endfunction

  static task run_rules(string name, longint unsigned seed, ebc_tb_env envs[$],
                        int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_ring_rules test;
    test = new(name, seed, envs, num_streams, max_log2n);
    test.rules_body();
  endtask

  task rules_body();
    if (envs.size() != 4) begin
      ebc_tb_log::error($sformatf("%s needs the four-node harness", name));
      return;
    end
    case (name)
      "ring_late_across_arm": test_late_across_arm();
      "ring_arrival_instant": test_arrival_instant();
      "ring_hold_dropped": test_hold_dropped();
      "ring_outage_longest_deadline": test_outage_longest_deadline();
      "ring_tx_ded": test_tx_ded();
      default: ebc_tb_log::error($sformatf("no ring rule test named %s", name));
    endcase
  endtask

  // First unit that is ready at least a number of samples after a node's count
  function longint unsigned unit_after(int unsigned node, longint unsigned ahead);
    longint unsigned at;
    at = ring.now(node) + ahead;
    return ((at - 2 * nmax() - ebc_pkg::RingReadyMargin) / 512 + 1) * 512;
  endfunction

  // Hold back or drop the packet of one unit of a flow on a link
  function void hold_packet(virtual ebc_tb_link_if link, int unsigned beam, int unsigned stream,
                            longint unsigned unit, bit drop);
    for (int i = 0; i < 16; i++) begin
      if (link.hold_armed[i]) continue;
      link.hold_beam[i] = beam;
      link.hold_stream[i] = stream;
      link.hold_unit[i] = unit;
      link.hold_drop[i] = drop;
      link.hold_armed[i] = 1'b1;
      ebc_tb_log::info($sformatf("link: %s beam %0d stream %0d unit %0d", drop ? "drops" : "holds",
                                 beam, stream, unit));
      return;
    end
    ebc_tb_log::error("the link has no free hold entry");
  endfunction

  // Header of a packet on a node's output, with the node's count when it left
  task wait_header_out(int unsigned node, int unsigned dir, int unsigned beam, int unsigned stream,
                       longint unsigned unit, longint unsigned give_up, output bit found,
                       output longint unsigned count);
    ebc_pkg::ring_hdr_t header;
    found = 1'b0;
    count = 0;
    while (ring.now(node) < give_up) begin
      logic valid;
      logic sop;
      @(posedge envs[0].nif.clk_core);
      #1;
      valid = dir == 0 ? envs[node].nif.east_valid : envs[node].nif.west_valid;
      sop = dir == 0 ? envs[node].nif.east_sop : envs[node].nif.west_sop;
      header = dir == 0 ? envs[node].nif.east_data : envs[node].nif.west_data;
      if (valid !== 1'b1 || sop !== 1'b1) continue;
      if (header.beam != 8'(beam) || header.stream != 8'(stream) || header.timestamp != unit) continue;
      found = 1'b1;
      count = ring.now(node);
      return;
    end
  endtask

  // Skip packet of a flow with a hop count, sealed with a good CRC
  function ebc_ref_ring_packet skip_packet(int unsigned beam, int unsigned stream,
                                           longint unsigned unit, int unsigned hops);
    ebc_ref_ring_packet packet;
    packet = new();
    packet.kind = 1;
    packet.beam = beam;
    packet.stream = stream;
    packet.timestamp = unit;
    packet.log2n = log2n;
    packet.chunk = int'((unit % nmax()) / 512);
    packet.beam_epoch = plan[0][beam].epoch;
    packet.stream_epoch = stream_epoch + stream;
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

  // A packet of the last unit before a beam arm's count reaches a node that the
  // arm takes out of the beam after the old bank is released. Lateness comes
  // from the unit and T before any bank is read, so it is dropped as late.
  task test_late_across_arm();
    ebc_pkg::beam_cfg_t change[4][ebc_pkg::NumBeams];
    virtual ebc_tb_link_if link;
    longint unsigned at;
    longint unsigned unit;
    longint unsigned late_before;
    longint unsigned arrival;
    int unsigned released;
    bring_up();
    add_beam(0, "HMMT", 0, 0, 150);
    add_beam(5, "TMMH", 1, 0, 150);
    make_plan(16'h2100);
    start();
    wait_units(4);

    // Take node 2 out of beam 0 at C, and hold node 1's packet of unit C - 512 of stream 0
    change = plan;
    foreach (change[n]) change[n][0].epoch = 16'h2180;
    change[2][0].role = ebc_pkg::RoleOff;
    ring.land_beams(change, 10'h001, 0, at);
    unit = at - 512;
    link = ring.link(1, 0);
    if (ring.now(1) + 1024 > ring.ring.nodes[1].ready(unit))
      ebc_tb_log::error($sformatf("node1: count %0d is too close to unit %0d to hold it", ring.now(1), unit));
    hold_packet(link, 0, 0, unit, 1'b0);
    late_before = ring.ring.nodes[2].drops[0][ebc_pkg::DropLate];
    released = ring.agent(1, 0).released;

    // Send it on once node 2 has released the old bank at C + 8 Nmax
    envs[2].wait_count(at + 8 * nmax() + 256);
    if (link.held_packets != 1)
      ebc_tb_log::error($sformatf("link 1E holds %0d packets, expected unit %0d of beam 0 stream 0",
                                  link.held_packets, unit));
    link.hold_release = 1'b1;
    for (int cycle = 0; ring.agent(1, 0).released == released; cycle++) begin
      if (cycle == 2000) begin
        ebc_tb_log::error("link 1E never sent the held packet");
        break;
      end
      @(posedge envs[0].nif.clk_core);
    end
    arrival = ring.now(2);
    repeat (200) @(posedge envs[0].nif.clk_core);
    ebc_tb_log::info($sformatf("node2: unit %0d of beam 0 stream 0 arrived at about %0d, %0d after the release count %0d",
                               unit, arrival, arrival - at - 8 * nmax(), at + 8 * nmax()));
    if (ring.ring.nodes[2].drops[0][ebc_pkg::DropLate] != late_before + 1)
      ebc_tb_log::error($sformatf("node2: the model counts %0d late drops for the held packet, expected 1",
                                  ring.ring.nodes[2].drops[0][ebc_pkg::DropLate] - late_before));
    wait_all(at + 8 * nmax() + span(2048, 8192));
    finish(0);
  endtask

  // A packet one count before and one count at its deadline, behind a packet
  // of another flow whose catch-up is in progress. The decision is made at the
  // arrival count, however late the engine takes the packet.
  task test_arrival_instant();
    bring_up();
    if (!ring.clocked(1)) return;
    for (int d = 0; d < 2; d++) ring.agent(ring.ring.upstream(1, d), d).keep_arrivals = 1'b1;

    // Beam 0 ends at node 1 with a long deadline, beam 1 passes it with a short one
    add_beam(0, "HT--", 0, 0, 150);
    add_beam(1, "HMMT", 0, 0, 250);
    make_plan(16'h2200);
    plan[1][0].deadline = 3200;
    plan[1][1].deadline = 1600;
    plan[2][1].deadline = 2400;
    plan[3][1].deadline = 3200;
    start();
    wait_units(6);
    arrival_case(1'b1);
    wait_all(ring.now(0) + 4 * 512);
    arrival_case(1'b0);
    wait_all(ring.now(0) + span(4096, 16384));
    finish(0);
  endtask

  // Lose units q - 1,536 to q - 512 of beam 0 stream 0 and hold unit q of it and of
  // beam 1 stream 1 on link 0E. Release both so that the second arrives one count
  // before or after the deadline of its unit, while node 1 catches up on the
  // first. Units q + 512 and q + 1,024 of both flows are lost as well, because
  // they would otherwise arrive before the release and take unit q.
  task arrival_case(bit early);
    virtual ebc_tb_link_if link;
    ebc_tb_link_agent agent;
    longint unsigned q;
    longint unsigned target;
    longint unsigned start_time;
    longint unsigned release_time;
    longint unsigned seen_time;
    longint unsigned arrival;
    longint unsigned late_before;
    longint unsigned skips_before;
    longint unsigned generated_before;
    ebc_pkg::ring_hdr_t header;
    int unsigned left;
    bit seen;
    ebc_tb_exact_time clock;
    clock = ring.exact[1];
    link = ring.link(0, 0);
    q = unit_after(1, 1536 + 150 + 600);
    for (int k = 3; k >= 1; k--) hold_packet(link, 0, 0, q - 512 * k, 1'b1);
    hold_packet(link, 0, 0, q, 1'b0);
    hold_packet(link, 1, 1, q, 1'b0);
    for (int k = 1; k <= 2; k++) begin
      hold_packet(link, 0, 0, q + 512 * k, 1'b1);
      hold_packet(link, 1, 1, q + 512 * k, 1'b1);
    end
    target = ring.ring.nodes[1].ready(q) + plan[1][1].deadline;
    target = early ? target - 1 : target + 1;
    late_before = ring.ring.nodes[1].drops[0][ebc_pkg::DropLate];
    skips_before = ring.ring.nodes[1].skips_sent[0];
    generated_before = ring.ring.nodes[1].generated[0];
    ebc_tb_log::info($sformatf("node1: unit %0d of beam 1 stream 1 is to arrive at %0d, its deadline %0d",
                               q, target, ring.ring.nodes[1].ready(q) + plan[1][1].deadline));

    // Wait for both held packets
    for (int cycle = 0; link.held_packets < 2; cycle++) begin
      if (cycle == 20000) begin
        ebc_tb_log::error($sformatf("link 0E holds %0d of the 2 packets of unit %0d", link.held_packets, q));
        return;
      end
      @(posedge envs[0].nif.clk_core);
    end

    // Find a cycle of T equal to the target, with the same T in the cycle after it
    // (one count early) or before it (one count late), so that an arrival one
    // cycle off still falls on the same side of the deadline. Release so that
    // the last flit is at node 1's input two cycles before that cycle.
    @(posedge envs[0].nif.clk_core);
    start_time = $time;
    seen = 1'b0;
    for (longint unsigned t = start_time + CorePeriod; t < start_time + 20000 * CorePeriod; t += CorePeriod) begin
      if (clock.count_at(t) == target &&
          clock.count_at(early ? t + CorePeriod : t - CorePeriod) == target) begin
        release_time = t - 2 * CorePeriod - CorePeriod * (longint'(link.latency) + 2 * ebc_pkg::RingPacketFlits - 1);
        seen = 1'b1;
        break;
      end
    end
    if (!seen || release_time <= start_time + 2 * CorePeriod) begin
      ebc_tb_log::error($sformatf("node1: no release time places unit %0d at count %0d", q, target));
      return;
    end
    while ($time + CorePeriod < release_time) @(posedge envs[0].nif.clk_core);
    #1;
    link.hold_release = 1'b1;

    // Find the last flit of beam 1's packet at node 1's input
    seen = 1'b0;
    left = 0;
    for (int cycle = 0; cycle < 400 && !seen; cycle++) begin
      @(posedge envs[0].nif.clk_core);
      #1;
      if (link.out_valid !== 1'b1) continue;
      if (link.out_sop === 1'b1) begin
        header = link.out_data;
        left = header.beam == 8'd1 && header.stream == 8'd1 && header.timestamp == q ?
            ebc_pkg::RingPacketFlits : 0;
      end
      if (left > 0) begin
        left--;
        if (left == 0) begin
          seen = 1'b1;
          seen_time = $time - 1;
        end
      end
    end
    if (!seen) begin
      ebc_tb_log::error($sformatf("node1: unit %0d of beam 1 stream 1 never reached its input", q));
      return;
    end
    arrival = clock.count_at(seen_time + 2 * CorePeriod);
    ebc_tb_log::info($sformatf("node1: unit %0d of beam 1 stream 1 arrived at %0d, deadline %0d",
                               q, arrival, ring.ring.nodes[1].ready(q) + plan[1][1].deadline));
    if (arrival != target)
      ebc_tb_log::error($sformatf("node1: unit %0d of beam 1 stream 1 arrived at %0d, not at %0d",
                                  q, arrival, target));

    // The model must have taken the same count, then the catch-up and the decision as designed
    repeat (20) @(posedge envs[0].nif.clk_core);
    seen = 1'b0;
    agent = ring.agent(0, 0);
    foreach (agent.exact_arrivals[i]) begin
      ebc_tb_flight flight;
      flight = agent.exact_arrivals[i];
      header = flight.flits[0];
      if (header.beam != 8'd1 || header.stream != 8'd1 || header.timestamp != q) continue;
      seen = 1'b1;
      if (flight.arrival_count != arrival)
        ebc_tb_log::error($sformatf("link 0E: the model took unit %0d at count %0d, it arrived at %0d",
                                    q, flight.arrival_count, arrival));
    end
    if (!seen) ebc_tb_log::error($sformatf("link 0E: the model never took unit %0d of beam 1 stream 1", q));
    agent.exact_arrivals.delete();
    if (ring.ring.nodes[1].skips_sent[0] != skips_before + 2)
      ebc_tb_log::error($sformatf("node1: the model sent %0d skip units in the catch-up of beam 0 stream 0, expected 2",
                                  ring.ring.nodes[1].skips_sent[0] - skips_before));
    if (ring.ring.nodes[1].drops[0][ebc_pkg::DropLate] != late_before + (early ? 0 : 1))
      ebc_tb_log::error($sformatf("node1: the model counts %0d late drops for unit %0d, expected %0d",
                                  ring.ring.nodes[1].drops[0][ebc_pkg::DropLate] - late_before, q,
                                  early ? 0 : 1));
    ebc_tb_log::info($sformatf("node1: the model generated %0d units and skipped %0d around unit %0d",
                               ring.ring.nodes[1].generated[0] - generated_before,
                               ring.ring.nodes[1].skips_sent[0] - skips_before, q));
    wait_all(ring.ring.nodes[1].ready(q) + plan[1][0].deadline + 1024);
  endtask

  // Skip packets of one flow at the hop limit arrive at node 1 every few cycles
  // across the deadlines of six units of that flow lost on link 0E. Each is
  // dropped before the due check, and every lost unit must still leave node 1
  // within the wait bound of its deadline.
  task test_hold_dropped();
    virtual ebc_tb_link_if link;
    ebc_ref_ring_packet skip;
    longint unsigned unit;
    longint unsigned first_deadline;
    longint unsigned last_deadline;
    longint unsigned sent[6];
    bit found[6];
    longint unsigned hops_before;
    int unsigned gap;
    int unsigned count;
    int unsigned injected;
    bring_up();
    add_beam(0, "HMMT", 0, 0, 150);
    add_beam(5, "TMMH", 1, 0, 150);
    make_plan(16'h2300);

    // Node 1 waits 400 samples past the launch, so that a lost unit falls due
    // before the next packet of its flow arrives. Node 2 and the tail wait long
    // enough to combine node 1's units when they leave as late as the bound allows.
    plan[1][0].deadline = 16'(launches[0] + 400);
    plan[2][0].deadline = 16'(plan[1][0].deadline + 2200);
    plan[3][0].deadline = 16'(plan[2][0].deadline + 500);
    start();
    wait_units(4);

    gap = 3;
    void'($value$plusargs("HOLD_GAP=%d", gap));
    link = ring.link(0, 0);
    unit = unit_after(1, 1536);
    for (int k = 0; k < 6; k++) hold_packet(link, 0, 1, unit + 512 * k, 1'b1);
    first_deadline = ring.ring.nodes[1].ready(unit) + plan[1][0].deadline;
    last_deadline = first_deadline + 5 * 512;
    skip = skip_packet(0, 1, unit, ebc_pkg::HopLimitDefault);
    foreach (skip.flits[f]) link.inject_flits[f] = skip.flits[f];
    link.inject_length = 1;
    link.inject_gap = gap;
    count = int'((last_deadline - first_deadline + 200 + WaitBound + 300) * 7 / 4 / gap);
    hops_before = ring.ring.nodes[1].drops[0][ebc_pkg::DropHops];
    injected = ring.agent(0, 0).injected;

    // Inject from 200 samples before the first deadline until past the bound of the last
    envs[1].wait_count(first_deadline - 200);
    link.inject_left = count;
    ebc_tb_log::info($sformatf("link 0E: %0d skip packets of beam 0 stream 1 at the hop limit, one every %0d cycles, across the deadlines %0d to %0d of units %0d to %0d",
                               count, gap, first_deadline, last_deadline, unit, unit + 5 * 512));

    // Every lost unit must leave node 1 within the bound of its deadline
    foreach (found[k]) found[k] = 1'b0;
    while (ring.now(1) < last_deadline + WaitBound + SendBound + 600) begin
      ebc_pkg::ring_hdr_t header;
      @(posedge envs[0].nif.clk_core);
      #1;
      if (envs[1].nif.east_valid !== 1'b1 || envs[1].nif.east_sop !== 1'b1) continue;
      header = envs[1].nif.east_data;
      if (header.beam != 8'd0 || header.stream != 8'd1 || header.timestamp < unit ||
          header.timestamp >= unit + 6 * 512)
        continue;
      found[(header.timestamp - unit) / 512] = 1'b1;
      sent[(header.timestamp - unit) / 512] = ring.now(1);
    end
    for (int k = 0; k < 6; k++) begin
      longint unsigned deadline;
      deadline = first_deadline + 512 * k;
      if (!found[k])
        ebc_tb_log::error($sformatf("node1: unit %0d of beam 0 stream 1 was not sent by %0d, its deadline %0d and the bound %0d",
                                    unit + 512 * k, ring.now(1), deadline, WaitBound + SendBound));
      else if (sent[k] > deadline + WaitBound + SendBound)
        ebc_tb_log::error($sformatf("node1: unit %0d of beam 0 stream 1 left at %0d, %0d after its deadline, bound %0d",
                                    unit + 512 * k, sent[k], sent[k] - deadline, WaitBound + SendBound));
      else
        ebc_tb_log::info($sformatf("node1: unit %0d of beam 0 stream 1 left at %0d, %0d after its deadline, bound %0d",
                                   unit + 512 * k, sent[k], longint'(sent[k]) - longint'(deadline),
                                   WaitBound + SendBound));
    end
    for (int cycle = 0; link.inject_left > 0; cycle++) begin
      if (cycle == 40000) begin
        ebc_tb_log::error("link 0E never finished its injection");
        break;
      end
      @(posedge envs[0].nif.clk_core);
    end
    wait_all(ring.now(0) + span(2048, 8192));
    finish(0);

    // Every injected packet reached node 1 and the model dropped it at the hop limit
    if (ring.agent(0, 0).injected - injected != count)
      ebc_tb_log::error($sformatf("link 0E injected %0d packets, expected %0d",
                                  ring.agent(0, 0).injected - injected, count));
    if (ring.ring.nodes[1].drops[0][ebc_pkg::DropHops] - hops_before != count)
      ebc_tb_log::error($sformatf("node1: the model counts %0d hop-limit drops for %0d injected packets",
                                  ring.ring.nodes[1].drops[0][ebc_pkg::DropHops] - hops_before, count));
  endtask

  // Beams that end at node 1 at the largest deadline of the build, and link 0E down
  // long enough that every flow comes back with a long catch-up. No row may be blanked.
  task test_outage_longest_deadline();
    longint unsigned skips;
    bring_up();

    // A packet reaches node 1 80 to 160 samples after its launch. The launches
    // keep every arrival clear of the deadlines, which fall 332 samples after a
    // unit's ready count modulo the unit period.
    add_beam(0, "HT--", 0, 0, 300);
    add_beam(1, "HT--", 0, 1, 400);
    add_beam(2, "HT--", 0, 0, 500);
    add_beam(5, "TMMH", 1, 0, 150);
    make_plan(16'h2400);

    // The limit min(15,000, 16 SkewRows - 1,800, 6 Nmax - 2,228) of the ring specification
    ebc_tb_log::info($sformatf("ring: deadline limit %0d at Nmax %0d and 1,024 skew rows", delay_limit, nmax()));
    for (int b = 0; b < 3; b++) plan[1][b].deadline = 16'(delay_limit);
    start();
    wait_units(10);
    outage_link_0e(span(8750, 43750));
    wait_all(ring.now(0) + span(6144, 24576));
    finish(0);

    // Each of the 12 flows should come back with one generated unit and about six skips
    skips = ring.ring.nodes[1].skips_sent[0];
    ebc_tb_log::info($sformatf("node1: the model skipped %0d units and generated %0d after the outage",
                               skips, ring.ring.nodes[1].generated[0]));
    if (skips < 12 * 5)
      ebc_tb_log::error($sformatf("node1: the model skipped only %0d units, so the catch-ups were short", skips));
  endtask

  // Double-bit errors in transmit-queue writes of node 0 while one packet is
  // written. That packet must leave with a bad CRC, node 1 drops it and catches up.
  task test_tx_ded();
    ebc_tb_link_agent agent;
    longint unsigned unit;
    longint unsigned sent;
    longint unsigned value;
    longint unsigned crc_before;
    bit [31:0] capture;
    bit [31:0] inject;
    bit [19:0] address;
    bit found;
    bring_up();

    // Node 0 heads beam 0 and receives nothing, so only its east engine writes group 9
    add_beam(0, "HMMT", 0, 0, 150);
    make_plan(16'h2500);
    start();
    wait_units(4);
    agent = ring.agent(0, 0);
    envs[0].cp.read(16'(EBC_ECC_CAPTURE), capture);
    if (capture[31])
      ebc_tb_log::error($sformatf("node0: ECC_CAPTURE reads 0x%08h before the injection", capture));
    crc_before = ring.ring.nodes[1].drops[0][ebc_pkg::DropCrc];

    // Stream 2's packet leaves as stream 3's is written to the queue. Open the
    // window 20 cycles later, after stream 3's staging rows, and keep it open
    // past the end of that packet and before the next unit.
    unit = unit_after(0, 600);
    wait_header_out(0, 0, 0, 2, unit, ring.ring.nodes[0].ready(unit) + 2048, found, sent);
    if (!found) begin
      ebc_tb_log::error($sformatf("node0: unit %0d of beam 0 stream 2 never left", unit));
      finish(0);
      return;
    end
    repeat (20) @(posedge envs[0].nif.clk_core);
    agent.tx_errors = 1'b1;
    inject = {6'h0, 10'd200, 10'd100, 1'b1, 4'(ebc_pkg::RamTxQueue), 1'b1};
    envs[0].cp.write(16'(EBC_ECC_INJECT), inject);
    repeat (300) @(posedge envs[0].nif.clk_core);
    envs[0].cp.write(16'(EBC_ECC_INJECT), 32'h0);
    ebc_tb_log::info($sformatf("node0: group 9 double-bit errors injected for 300 cycles after unit %0d of beam 0 stream 2 left",
                               unit));
    repeat (2000) @(posedge envs[0].nif.clk_core);
    agent.tx_errors = 1'b0;
    if (agent.tx_error_packets != 1 || agent.tx_error_flits == 0)
      ebc_tb_log::error($sformatf("link 0E: %0d packets with %0d flits read with errors, expected stream 3's packet of unit %0d",
                                  agent.tx_error_packets, agent.tx_error_flits, unit));
    if (ring.ring.nodes[1].drops[0][ebc_pkg::DropCrc] != crc_before + agent.tx_error_packets)
      ebc_tb_log::error($sformatf("node1: the model counts %0d CRC drops for %0d packets sent with a bad CRC",
                                  ring.ring.nodes[1].drops[0][ebc_pkg::DropCrc] - crc_before,
                                  agent.tx_error_packets));

    // RAM errors: group 9 of node 0 counts the flits read with errors, nothing else counts
    foreach (envs[n]) begin
      for (int g = 0; g < ebc_pkg::NumRamGroups; g++) begin
        envs[n].cp.read_counter(16'h0300 + 16'(8 * g), value);
        if (value != 0)
          ebc_tb_log::error($sformatf("node%0d: group %0d counted %0d single-bit errors", n, g, value));
        envs[n].cp.read_counter(16'h0304 + 16'(8 * g), value);
        if (n == 0 && g == int'(ebc_pkg::RamTxQueue)) begin
          ebc_tb_log::info($sformatf("node0: group 9 counted %0d double-bit errors, %0d flits differ on the link",
                                     value, agent.tx_error_flits));
          if (value != agent.tx_error_flits)
            ebc_tb_log::error($sformatf("node0: group 9 counted %0d double-bit errors for %0d flits read with errors",
                                        value, agent.tx_error_flits));
        end else if (value != 0) begin
          ebc_tb_log::error($sformatf("node%0d: group %0d counted %0d double-bit errors", n, g, value));
        end
      end
    end

    // The capture names the transmit queue of the east engine and the last flit read
    address = {4'h2, 16'(agent.tx_error_last % 128)};
    envs[0].cp.read(16'(EBC_ECC_CAPTURE), capture);
    ebc_tb_log::info($sformatf("node0: ECC_CAPTURE reads 0x%08h, expected group 9, instance 0, address 0x%05h",
                               capture, address));
    if (!capture[31] || capture[23:20] != 4'(ebc_pkg::RamTxQueue) || capture[25:24] != 2'd0 ||
        capture[19:0] != address)
      ebc_tb_log::error($sformatf("node0: ECC_CAPTURE reads 0x%08h, expected 0x%08h", capture,
                                  {1'b1, 5'h0, 2'd0, 4'(ebc_pkg::RamTxQueue), address}));
    wait_all(ring.now(0) + span(2048, 8192));
    finish(0);
  endtask
endclass
