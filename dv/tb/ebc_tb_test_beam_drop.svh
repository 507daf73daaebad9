// Beam output drops at a single tail node

class ebc_tb_test_beam_drop extends ebc_tb_test_ring;
  localparam int unsigned TailDeadline = 200;
  localparam int unsigned StallCycles = 8000;

  // A beam bank holds 2P beats, P = 64 at Nmax 1,024 with 1,024 skew rows
  // (packetizer specification, Output FIFO). An 8+8 beam packet reserves 15
  // beats, and the six-beat output stage can free six more during a stall.
  localparam int unsigned BankBeats = 128;
  localparam int unsigned StageBeats = 6;
  localparam int unsigned PacketBeats = ebc_pkg::AntennaBeatsC8 + 1;

  // A unit reaches the packetizer at most W (1,715 samples) after its deadline,
  // plus the 49 cycles from the job's start to its header on tail_o, rounded up
  // (ring specification, Limits and Row path)
  localparam int unsigned DeliveryLimit = 1760;

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    super.new(name, seed, envs, num_streams, max_log2n);
  endfunction

  static task run_beam_drop(string name, longint unsigned seed, ebc_tb_env envs[$],
                            int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_beam_drop test;
    test = new(name, seed, envs, num_streams, max_log2n);
    test.run_drop();
  endtask

  // Units of one link whose deadline lies in [from, to)
  function int unsigned units_due(int unsigned link, longint unsigned from, longint unsigned to);
    int unsigned flows;
    int unsigned units;
    longint unsigned t;
    flows = 0;
    for (int b = 0; b < ebc_pkg::NumBeams; b++)
      if (planned[b] && int'(plan[0][b].dir) == int'(link)) flows += num_streams;
    units = 0;
    for (t = beams_at; ring.ring.nodes[0].ready(t) + TailDeadline < to; t += 512)
      if (ring.ring.nodes[0].ready(t) + TailDeadline >= from) units++;
    return flows * units;
  endfunction

  task check_irq(bit expected, string when);
    repeat (2) @(posedge envs[0].nif.clk_core);
    if (envs[0].cp.vif.irq !== expected)
      ebc_tb_log::error($sformatf("irq_o is %b %s, expected %b", envs[0].cp.vif.irq, when,
                                  expected));
  endtask

  task run_drop();
    ebc_tb_env env;
    longint unsigned stall_from;
    longint unsigned stall_to;
    longint unsigned dropped[2];
    longint unsigned value;
    bit [31:0] status;
    env = envs[0];
    if (envs.size() != 1) begin
      ebc_tb_log::error($sformatf("%s needs the single-node harness", name));
      return;
    end
    env.scoreboard.allow_beam_drops = 1'b1;
    bring_up();

    // Six tails, three each way, with no stream running
    for (int b = 0; b < 6; b++) add_beam(b, "T", b < 3 ? 0 : 1, 0, 0);
    deadline_base = TailDeadline;
    make_plan(16'h0E00);
    ring.land_beams(plan, planned, 0, beams_at);
    env.cp.write(RegIrqMask, 32'h0);

    // Wait for two empty units of every flow
    for (int unsigned cycle = 0; env.scoreboard.beam_matched < 12 * num_streams; cycle++) begin
      if (cycle == 100000) begin
        ebc_tb_log::error("fewer than two beam packets of every flow after 100000 cycles");
        return;
      end
      @(posedge env.nif.clk_core);
    end
    ebc_tb_log::info($sformatf("%0d empty beam packets matched", env.scoreboard.beam_matched));
    env.cp.read(RegStatus, status);
    if (status[EBC_STATUS_OUT_DROP_SHIFT])
      ebc_tb_log::error("STATUS.out_drop is set before the stall");
    env.cp.write(RegStatus, EBC_STATUS_OUT_DROP_MASK);

    // Hold TREADY low, then let the banks drain
    stall_from = ring.now(0);
    ebc_tb_log::info($sformatf("holding TREADY low for %0d cycles from count %0d", StallCycles,
                               stall_from));
    env.sink.stall(StallCycles);
    repeat (StallCycles + 1) @(posedge env.nif.clk_core);
    stall_to = ring.now(0);
    wait_all(stall_to + DeliveryLimit + 2 * 512);
    repeat (1000) @(posedge env.nif.clk_core);

    // Drops by link against the counters and the bank size
    dropped = '{0, 0};
    for (int f = 0; f < 4 * 6; f++) begin
      int unsigned link;
      if (f % 4 >= num_streams) continue;
      link = int'(plan[0][f/4].dir);
      dropped[link] += env.scoreboard.beam_dropped[f].size();
      foreach (env.scoreboard.beam_dropped[f][i]) begin
        longint unsigned deadline;
        deadline = ring.ring.nodes[0].ready(env.scoreboard.beam_dropped[f][i]) + TailDeadline;
        if (deadline + DeliveryLimit < stall_from || deadline >= stall_to)
          ebc_tb_log::error($sformatf(
                            "beam %0d stream %0d unit %0d was dropped, its deadline %0d is outside the stall",
                            f / 4, f % 4, env.scoreboard.beam_dropped[f][i], deadline));
      end
    end
    for (int link = 0; link < 2; link++) begin
      int unsigned sure;
      int unsigned possible;
      int unsigned most_kept;
      sure = units_due(link, stall_from, stall_to - DeliveryLimit);
      possible = units_due(link, stall_from - DeliveryLimit, stall_to);
      most_kept = (BankBeats + StageBeats) / PacketBeats;
      env.cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(link) + LinkBeamOutDrop, value);
      ebc_tb_log::info($sformatf(
                       "link %0d: %0d beam packets missing at the sink, %0d counted, %0d to %0d delivered in the stall",
                       link, dropped[link], value, sure, possible));
      env.compare_counter($sformatf("link %0d beam output drops", link), value, dropped[link]);
      if (dropped[link] == 0) ebc_tb_log::error($sformatf("link %0d dropped no beam packet", link));
      if (dropped[link] + most_kept < sure || dropped[link] + 6 > possible)
        ebc_tb_log::error($sformatf(
                          "link %0d dropped %0d beam packets, the bank allows %0d to %0d",
                          link, dropped[link], sure > most_kept ? sure - most_kept : 0,
                          possible > 6 ? possible - 6 : 0));
      ring.beam_out_drops[0][link] = dropped[link];
    end

    // Sticky status and interrupt of the drops
    env.cp.read(RegStatus, status);
    if (!status[EBC_STATUS_OUT_DROP_SHIFT])
      ebc_tb_log::error($sformatf("STATUS.out_drop is clear after %0d beam packets were dropped",
                                  dropped[0] + dropped[1]));
    check_irq(1'b0, "with IRQ_MASK clear");
    env.cp.write(RegIrqMask, EBC_IRQ_MASK_OUT_DROP_MASK);
    check_irq(1'b1, "with IRQ_MASK.out_drop set");
    env.cp.write(RegStatus, EBC_STATUS_OUT_DROP_MASK);
    env.cp.read(RegStatus, status);
    if (status[EBC_STATUS_OUT_DROP_SHIFT])
      ebc_tb_log::error("STATUS.out_drop is still set after its W1C write");
    check_irq(1'b0, "after the W1C write");
    env.cp.write(RegIrqMask, 32'h0);

    // Beams off, every unit compared, ring counters checked
    ring.finish();
    env.finish(0, 0);
    if (env.scoreboard.beam_matched == 0) ebc_tb_log::error("no beam packet matched");
  endtask
endclass
