// Four-node RAM error test

class ebc_tb_test_ring_ram extends ebc_tb_test_ring_faults;
  // Inverted bits of the stored code word, in the reserved bits of a ring header
  localparam int unsigned BitA = 300;
  localparam int unsigned BitB = 420;
  localparam int unsigned SingleCycles = 1000;
  localparam int unsigned DoubleCycles = 240;
  localparam int unsigned DrainCycles = 6000;

  // Node of the double-bit errors and what they did
  int unsigned ram_node;
  ebc_tb_ram_window window;
  int unsigned bad_crc_packets = 0;
  int unsigned lossy_packets = 0;
  int unsigned zero_rows = 0;
  int unsigned rx_rows = 0;

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    super.new(name, seed, envs, num_streams, max_log2n);
  endfunction

  static task run_ram(string name, longint unsigned seed, ebc_tb_env envs[$],
                      int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_ring_ram test;
    test = new(name, seed, envs, num_streams, max_log2n);
    test.ram_body();
  endtask

  // A node that receives and sends some beam and ends none, so that every error
  // leaves it on a link and none in its own beam packets
  function int pick_ram_node();
    int unsigned nodes[$];
    for (int n = 0; n < 4; n++) begin
      bit passes;
      bit ends;
      passes = 1'b0;
      ends = 1'b0;
      for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
        if (layouts[b].letter(n) inside {"M", "p"}) passes = 1'b1;
        if (layouts[b].letter(n) == "T") ends = 1'b1;
      end
      if (passes && !ends) nodes.push_back(n);
    end
    if (nodes.size() == 0) return -1;
    return int'(nodes[prng.below(nodes.size())]);
  endfunction

  task ram_body();
    int unsigned slacks[4];
    int picked;
    if (envs.size() != 4) begin
      ebc_tb_log::error($sformatf("%s needs the four-node harness", name));
      return;
    end
    process::self().srandom(int'(seed));
    bring_up();

    // Draw the beams until some node passes beams on and ends none
    picked = -1;
    for (int attempt = 0; attempt < 20 && picked < 0; attempt++) begin
      draw_beams();
      picked = pick_ram_node();
    end
    if (picked < 0) begin
      ebc_tb_log::error("no beam draw left a node that passes beams on and ends none");
      return;
    end
    ram_node = picked;
    for (int b = 0; b < ebc_pkg::NumBeams; b++) clamp_deadlines(b, 1'b1);
    events = new();
    events.num_streams = num_streams;
    if (events.randomize() != 1) ebc_tb_log::error("event randomize failed");
    for (int s = 0; s < 4; s++) begin
      stream_log2n[s] = 8 + prng.below(3);
      stream_epochs[s] = 16'(prng.next64());
      for (int n = 0; n < 4; n++) stream_c4[n][s] = prng.chance(50);
    end
    fill_plan(10'h3FF);
    for (int s = 0; s < num_streams; s++)
      ebc_tb_log::info($sformatf("stream %0d: %0d points, epoch 0x%04h", s, 1 << stream_log2n[s],
                                 stream_epochs[s]));
    ebc_tb_log::info($sformatf("ram: errors in RAM group 9 of node %0d", ram_node));
    random_start();
    wait_all(ring.ring.nodes[0].ready(beams_at) + 2 * 512);

    // Single-bit errors are corrected, so every packet still matches the model
    ram_corrected();
    ram_double();

    wait_all(ring.now(0) + 4 * 512);
    slacks = '{40, 40, 40, 40};
    finish_nodes(slacks);
    report_ram();
  endtask

  // Flits that the node received, and flits that it sent, so far
  function longint unsigned received_flits();
    received_flits = 0;
    for (int d = 0; d < 2; d++)
      received_flits += ring.agent(ring.ring.upstream(ram_node, d), d).delivered_flits;
  endfunction

  function longint unsigned sent_flits();
    sent_flits = 0;
    for (int d = 0; d < 2; d++) sent_flits += ring.agent(ram_node, d).flits_seen;
  endfunction

  // Single-bit errors in every word written to RAM group 9 of the node. The
  // group keeps at most 15 events of a kind (interface specification, Counted
  // events), so CNT_SEC is bounded. Every flit sent from 80 cycles into the
  // window to its end was written to a transmit queue in it, because a queue
  // holds at most two packets, and was read once. Every word written in the
  // window is a flit received in it, a staging row of a payload flit sent
  // within 200 cycles of it, or a flit sent in that time.
  task ram_corrected();
    longint unsigned sec_before, sec_after, ded_before, ded_after;
    longint unsigned rx_before, rx_after, tx_from, tx_to, tx_late;
    longint unsigned lower, upper;
    bit [31:0] inject;
    int unsigned bit_a;
    envs[ram_node].cp.read_counter(16'h0300 + 16'(8 * int'(ebc_pkg::RamTxQueue)), sec_before);
    envs[ram_node].cp.read_counter(16'h0304 + 16'(8 * int'(ebc_pkg::RamTxQueue)), ded_before);
    bit_a = prng.below(504);

    // Enable, group, double, bit_a and bit_b from bit 0 up
    inject = {6'h0, 10'd0, 10'(bit_a), 1'b0, 4'(ebc_pkg::RamTxQueue), 1'b1};
    rx_before = received_flits();
    envs[ram_node].cp.write(16'(EBC_ECC_INJECT), inject);
    repeat (80) @(posedge envs[0].nif.clk_core);
    tx_from = sent_flits();
    repeat (SingleCycles - 80) @(posedge envs[0].nif.clk_core);
    tx_to = sent_flits();
    envs[ram_node].cp.write(16'(EBC_ECC_INJECT), 32'h0);
    rx_after = received_flits();
    repeat (200) @(posedge envs[0].nif.clk_core);
    tx_late = sent_flits();

    // Let every written word be read
    repeat (DrainCycles) @(posedge envs[0].nif.clk_core);
    envs[ram_node].cp.read_counter(16'h0300 + 16'(8 * int'(ebc_pkg::RamTxQueue)), sec_after);
    envs[ram_node].cp.read_counter(16'h0304 + 16'(8 * int'(ebc_pkg::RamTxQueue)), ded_after);
    lower = tx_to - tx_from < 15 ? tx_to - tx_from : 15;
    if (lower == 0) lower = 1;
    upper = (rx_after - rx_before) + 2 * (tx_late - tx_from) + 4 * 80;
    ebc_tb_log::info($sformatf("node%0d: single-bit errors at bit %0d in group 9 for %0d cycles, %0d corrected (bounds %0d to %0d), %0d double",
                               ram_node, bit_a, SingleCycles, sec_after - sec_before, lower, upper,
                               ded_after - ded_before));
    if (sec_after - sec_before < lower || sec_after - sec_before > upper)
      ebc_tb_log::error($sformatf("node%0d: group 9 counted %0d corrected errors, outside %0d to %0d",
                                  ram_node, sec_after - sec_before, lower, upper));
    if (ded_after != ded_before)
      ebc_tb_log::error($sformatf("node%0d: group 9 counted %0d double-bit errors for single-bit injection",
                                  ram_node, ded_after - ded_before));
    ring.coverage.sample_ram(int'(ebc_pkg::RamTxQueue), 1'b0);
  endtask

  // Double-bit errors in every word written to RAM group 9 of the node for a
  // while: the receive queues, staging buffers and transmit queues of both engines
  task ram_double();
    longint unsigned sec_before, sec_after, ded_before, ded_after;
    longint unsigned rx_before, rx_after;
    longint unsigned crc_before[2];
    longint unsigned lower, upper;
    bit [31:0] inject;
    bit [31:0] capture;
    int unsigned evidence;
    int unsigned flits;
    flits = 0;
    window = new();
    for (int d = 0; d < 2; d++) begin
      ebc_tb_link_agent agent;
      agent = ring.agent(ring.ring.upstream(ram_node, d), d);
      agent.arrival_window = window;
      agent = ring.agent(ram_node, d);
      agent.rx_window = window;
      agent.ram_errors = 1'b1;
      crc_before[d] = ring.ring.nodes[ring.ring.downstream(ram_node, d)].drops[d][ebc_pkg::DropCrc];
    end
    envs[ram_node].cp.read_counter(16'h0300 + 16'(8 * int'(ebc_pkg::RamTxQueue)), sec_before);
    envs[ram_node].cp.read_counter(16'h0304 + 16'(8 * int'(ebc_pkg::RamTxQueue)), ded_before);
    envs[ram_node].cp.write(16'(EBC_ECC_CAPTURE), 32'h0);

    // Enable, group, double, bit_a and bit_b from bit 0 up
    inject = {6'h0, 10'(BitB), 10'(BitA), 1'b1, 4'(ebc_pkg::RamTxQueue), 1'b1};
    rx_before = 0;
    for (int d = 0; d < 2; d++) rx_before += ring.agent(ring.ring.upstream(ram_node, d), d).delivered_flits;
    window.from_time = $time;
    envs[ram_node].cp.write(16'(EBC_ECC_INJECT), inject);
    repeat (DoubleCycles) @(posedge envs[0].nif.clk_core);
    envs[ram_node].cp.write(16'(EBC_ECC_INJECT), 32'h0);
    window.to_time = $time;
    rx_after = 0;
    for (int d = 0; d < 2; d++) rx_after += ring.agent(ring.ring.upstream(ram_node, d), d).delivered_flits;
    ebc_tb_log::info($sformatf("node%0d: double-bit errors at bits %0d and %0d in group 9 for %0d cycles, %0d flits received meanwhile",
                               ram_node, BitA, BitB, DoubleCycles, rx_after - rx_before));

    // Every packet written in the window leaves within the wait of a due unit
    repeat (DrainCycles) @(posedge envs[0].nif.clk_core);
    for (int d = 0; d < 2; d++) begin
      ebc_tb_link_agent agent;
      agent = ring.agent(ram_node, d);
      agent.ram_errors = 1'b0;
      bad_crc_packets += agent.tx_error_packets;
      flits += agent.tx_error_flits;
      lossy_packets += agent.ram_packets;
      zero_rows += agent.ram_zero_rows;
      rx_rows += agent.ram_rx_rows;

      // The next node drops each packet with a failing CRC
      if (ring.ring.nodes[ring.ring.downstream(ram_node, d)].drops[d][ebc_pkg::DropCrc] !=
          crc_before[d] + agent.tx_error_packets)
        ebc_tb_log::error($sformatf("%s: the model counts %0d CRC drops for %0d packets sent with a failing CRC",
                                    agent.name,
                                    ring.ring.nodes[ring.ring.downstream(ram_node, d)].drops[d][ebc_pkg::DropCrc] - crc_before[d],
                                    agent.tx_error_packets));
    end
    for (int s = 0; s < num_streams; s++) ring.sat_slack[ram_node][s] = rx_rows;
    ebc_tb_log::info($sformatf("node%0d: %0d packets left with a failing CRC (%0d flits differ), %0d with the RAM error flag, %0d zero rows and %0d unknown rows",
                               ram_node, bad_crc_packets, flits, lossy_packets, zero_rows, rx_rows));

    // The group keeps at most 15 events of a kind, so the count is bounded
    // (interface specification, Counted events). Every word that differs was one
    // event at least. Each was a word written in the window: a received flit, a
    // staging row of a packet that carries errors, or a flit of one with a failing CRC.
    envs[ram_node].cp.read_counter(16'h0300 + 16'(8 * int'(ebc_pkg::RamTxQueue)), sec_after);
    envs[ram_node].cp.read_counter(16'h0304 + 16'(8 * int'(ebc_pkg::RamTxQueue)), ded_after);
    evidence = flits + zero_rows + rx_rows;
    lower = evidence < 15 ? evidence : 15;
    upper = (rx_after - rx_before) + 32 * (bad_crc_packets + lossy_packets) +
        ebc_pkg::RingPacketFlits * bad_crc_packets;
    ebc_tb_log::info($sformatf("node%0d: group 9 counted %0d double-bit errors, bounds %0d to %0d",
                               ram_node, ded_after - ded_before, lower, upper));
    if (ded_after - ded_before < lower || ded_after - ded_before > upper)
      ebc_tb_log::error($sformatf("node%0d: group 9 counted %0d double-bit errors, outside %0d to %0d",
                                  ram_node, ded_after - ded_before, lower, upper));
    if (sec_after != sec_before)
      ebc_tb_log::error($sformatf("node%0d: group 9 counted %0d single-bit errors for double-bit injection",
                                  ram_node, sec_after - sec_before));

    // The capture names group 9, an engine and one of its three RAMs
    envs[ram_node].cp.read(16'(EBC_ECC_CAPTURE), capture);
    ebc_tb_log::info($sformatf("node%0d: ECC_CAPTURE reads 0x%08h", ram_node, capture));
    if (!capture[31] || capture[23:20] != 4'(ebc_pkg::RamTxQueue) || capture[25:24] > 2'd1 ||
        capture[19:16] > 4'd2 || (capture[19:16] == 4'd0 && capture[15:0] >= 16'd2048) ||
        (capture[19:16] == 4'd1 && capture[15:0] >= 16'd96) ||
        (capture[19:16] == 4'd2 && capture[15:0] >= 16'd128))
      ebc_tb_log::error($sformatf("node%0d: ECC_CAPTURE reads 0x%08h, not a word of group 9",
                                  ram_node, capture));

    // Each RAM of the group must have shown its error on the links
    if (bad_crc_packets == 0)
      ebc_tb_log::error($sformatf("hits: node%0d sent no packet with a transmit-queue error", ram_node));
    if (zero_rows == 0)
      ebc_tb_log::error($sformatf("hits: node%0d sent no row lost to a staging-buffer error", ram_node));
    if (rx_rows == 0)
      ebc_tb_log::error($sformatf("hits: node%0d sent no row read with a receive-queue error", ram_node));
    ring.coverage.sample_ram(int'(ebc_pkg::RamTxQueue), 1'b1);
  endtask

  function void report_ram();
    ebc_tb_log::info($sformatf("hits: node%0d, %0d packets with a failing CRC, %0d with the RAM error flag, %0d zero rows, %0d unknown rows",
                               ram_node, bad_crc_packets, lossy_packets, zero_rows, rx_rows));
  endfunction
endclass
