// Control port timing tests

class ebc_tb_test_apb extends ebc_tb_test_ring;
  localparam bit [15:0] RegId = 16'(EBC_ID);
  localparam bit [15:0] RegCntArmReject = 16'(EBC_CNT_ARM_REJECT);
  localparam bit [15:0] RegUnmapped = 16'h0038;
  localparam bit [15:0] LinkTxFlits = 16'h0020;
  localparam bit [15:0] LinkCycles = 16'h0024;
  localparam bit [31:0] CtrlLog2nMask = EBC_STREAM_CTRL_LOG2N_MASK;
  localparam int unsigned ArmRounds = 4;

  ebc_tb_env env;
  ebc_tb_apb_monitor monitor;

  // T is known by cycle once read: anchor in the cycle of slot phase 0 at origin_cycle
  longint unsigned origin_cycle;
  longint unsigned anchor;
  bit time_known = 1'b0;

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    super.new(name, seed, envs, num_streams, max_log2n);
    env = envs[0];
    monitor = env.apb_monitor;
  endfunction

  static task run_apb(string name, longint unsigned seed, ebc_tb_env envs[$],
                      int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_apb test;
    test = new(name, seed, envs, num_streams, max_log2n);
    if (envs.size() != 1 || num_streams != 4) begin
      ebc_tb_log::error($sformatf("%s needs the single-node harness with four streams", name));
      return;
    end
    case (name)
      "top_apb_timing": test.test_timing();
      default: ebc_tb_log::error($sformatf("no control port test named %s", name));
    endcase
  endtask

  // Run one transfer and return what the monitor saw of it
  task access(bit write, bit [15:0] address, bit [31:0] data, bit [3:0] strobe,
              output ebc_tb_apb_transfer item);
    bit [31:0] read_data;
    bit error;
    int unsigned kept;
    kept = monitor.done.size();
    env.cp.transfer(write, address, data, strobe, read_data, error);
    if (monitor.done.size() != kept + 1 || monitor.done[$].address != address) begin
      ebc_tb_log::error($sformatf("the APB monitor did not see the transfer to 0x%04h", address));
      item = new();
      item.read_data = read_data;
      item.error = error;
      return;
    end
    item = monitor.done[$];
  endtask

  task expect_read(bit [15:0] address, bit [31:0] value, string what);
    ebc_tb_apb_transfer item;
    access(1'b0, address, 32'h0, 4'h0, item);
    if (item.error || item.read_data != value)
      ebc_tb_log::error($sformatf("%s: read of 0x%04h gives 0x%08h (PSLVERR %0d), expected 0x%08h",
                                  what, address, item.read_data, item.error, value));
  endtask

  task expect_refused(bit write, bit [15:0] address, bit [31:0] data, bit [3:0] strobe,
                      string what);
    ebc_tb_apb_transfer item;
    access(write, address, data, strobe, item);
    if (!item.error)
      ebc_tb_log::error($sformatf("%s: %s of 0x%04h was answered without PSLVERR", what,
                                  write ? "write" : "read", address));
  endtask

  task read_word(bit [15:0] address, output bit [31:0] value);
    ebc_tb_apb_transfer item;
    access(1'b0, address, 32'h0, 4'h0, item);
    if (item.error) ebc_tb_log::error($sformatf("read of 0x%04h returned PSLVERR", address));
    value = item.read_data;
  endtask

  // Fail unless every transfer since index first started in the cycle after the one before it
  function void expect_back_to_back(int unsigned first, string what);
    int unsigned spaced;
    spaced = 0;
    for (int unsigned i = first + 1; i < monitor.done.size(); i++)
      if (monitor.done[i].idle_before != 0) spaced++;
    if (spaced != 0)
      ebc_tb_log::error($sformatf("test timing: %0d of the %0d transfers of %s were not back to back",
                                  spaced, monitor.done.size() - first, what));
    else
      ebc_tb_log::info($sformatf("%s: %0d transfers back to back", what,
                                 monitor.done.size() - first));
  endfunction

  // T in a core cycle, from the slot phase of the ingest specification
  function longint unsigned count_in(longint unsigned cycle);
    return anchor + ebc_tb_exact_time::slots_before(cycle - origin_cycle);
  endfunction

  // First and last cycle in which T holds value
  function longint unsigned first_cycle_of(longint unsigned value);
    longint unsigned slots;
    slots = value - anchor;
    if (slots == 0) return origin_cycle;
    return origin_cycle + 7 * ((slots - 1) / 4) + 2 * ((slots - 1) % 4) + 1;
  endfunction

  function longint unsigned last_cycle_of(longint unsigned value);
    longint unsigned slots;
    slots = value - anchor;
    return origin_cycle + 7 * (slots / 4) + 2 * (slots % 4);
  endfunction

  // Return at the rising edge that starts a cycle
  task start_in(longint unsigned cycle, string what);
    if (ebc_tb_apb_monitor::edge_cycle() > cycle)
      ebc_tb_log::error($sformatf("test timing: %s was due in cycle %0d, now %0d", what, cycle,
                                  ebc_tb_apb_monitor::edge_cycle()));
    while (ebc_tb_apb_monitor::edge_cycle() < cycle) @(posedge env.nif.clk_core);
  endtask

  task test_timing();
    monitor.check_waits = 1'b1;
    monitor.keep = 1'b1;
    bring_up();
    monitor.rams_ready = 1'b1;
    check_registers();
    check_counter_cycles();
    read_time_exact();
    if (time_known) begin
      check_time_carry();
      check_arm_guard();
    end
    check_first_access();
    ebc_tb_log::info($sformatf(
                     "%0d transfers: %0d with exact waits, %0d with bounded waits, %0d wait errors",
                     monitor.done.size(), monitor.exact_checks, monitor.bounded_checks,
                     monitor.wait_errors));
    if (monitor.exact_checks < 200)
      ebc_tb_log::error($sformatf("only %0d transfers had their waits checked exactly",
                                  monitor.exact_checks));
  endtask

  // Plain transfers and every refused case that needs no running stream, back to back
  task check_registers();
    int unsigned first;
    bit [31:0] ingest;
    bit [31:0] active_ctrl;
    bit [31:0] shadow_ctrl;
    bit [31:0] result;
    bit [31:0] rejects;
    bit [15:0] active_base;
    bit [15:0] shadow_base;
    ebc_tb_log::info("register transfers back to back");
    active_base = env.cp.bank_base(1, env.cp.commit.active[1]);
    shadow_base = env.cp.bank_base(1, !env.cp.commit.active[1]);
    @(posedge env.nif.clk_core);
    first = monitor.done.size();

    // Identification and a read right after a write
    expect_read(RegId, EBC_ID_RESET, "ID");
    env.cp.write(RegNodeId, 32'h0000_5A5A);
    expect_read(RegNodeId, 32'h0000_5A5A, "NODE_ID after a write");
    expect_refused(1'b1, RegNodeId, 32'h0000_1234, 4'b0111, "NODE_ID with a strobe low");
    expect_read(RegNodeId, 32'h0000_5A5A, "NODE_ID after a refused write");
    env.cp.write(RegNodeId, 32'(env.node));
    expect_read(RegNodeId, 32'(env.node), "NODE_ID restored");

    // Unmapped and unaligned addresses
    expect_refused(1'b0, RegUnmapped, 32'h0, 4'h0, "unmapped address");
    expect_refused(1'b1, RegUnmapped, 32'h1, 4'hF, "unmapped address");
    expect_refused(1'b0, RegNodeId + 16'h2, 32'h0, 4'h0, "unaligned address");
    expect_refused(1'b1, RegNodeId + 16'h2, 32'h1, 4'hF, "unaligned address");

    // Playout limits
    read_word(RegIngestCfg, ingest);
    expect_refused(1'b1, RegIngestCfg, (ingest & ~32'h3F) | 32'd1, 4'hF, "playout 1");
    expect_refused(1'b1, RegIngestCfg, (ingest & ~32'h3F) | 32'd49, 4'hF, "playout 49");
    expect_read(RegIngestCfg, ingest, "INGEST_CFG after refused writes");

    // Active bank and length limits of the shadow bank
    read_word(active_base + BankCtrl, active_ctrl);
    expect_refused(1'b1, active_base + BankCtrl, active_ctrl ^ 32'h2, 4'hF, "active CTRL");
    expect_read(active_base + BankCtrl, active_ctrl, "active CTRL after a refused write");
    read_word(shadow_base + BankCtrl, shadow_ctrl);
    expect_refused(1'b1, shadow_base + BankCtrl, (shadow_ctrl & ~CtrlLog2nMask) | (32'd7 << 1),
                   4'hF, "shadow CTRL with log2n 7");
    expect_refused(1'b1, shadow_base + BankCtrl,
                   (shadow_ctrl & ~CtrlLog2nMask) | (32'(max_log2n + 1) << 1), 4'hF,
                   "shadow CTRL with log2n above MaxLog2N");
    expect_read(shadow_base + BankCtrl, shadow_ctrl, "shadow CTRL after refused writes");

    // ARM_CMD with both bits changes nothing
    read_word(RegArmResult, result);
    read_word(RegCntArmReject, rejects);
    expect_refused(1'b1, RegArmCmd, 32'h3, 4'hF, "ARM_CMD with arm and cancel");
    expect_read(RegArmResult, result, "ARM_RESULT after ARM_CMD with both bits");
    expect_read(RegCntArmReject, rejects, "CNT_ARM_REJECT after ARM_CMD with both bits");

    // Table window cases that are refused at once
    env.cp.write(RegTblSel, 32'(3) | (32'h1 << 4));
    env.cp.write(RegTblIndex, 32'd5);
    expect_refused(1'b0, RegTblData, 32'h0, 4'h0, "TBL_DATA of table 3");
    expect_refused(1'b1, RegTblData, 32'h1, 4'hF, "TBL_DATA of table 3");
    expect_read(RegTblIndex, 32'd5, "TBL_INDEX after refused table transfers");
    env.cp.write(RegTblSel, 32'(ebc_pkg::TblGain) | (32'h1 << 4));
    env.cp.write(RegTblIndex, 32'(7 * nmax() / 8));
    expect_refused(1'b0, RegTblData, 32'h0, 4'h0, "TBL_DATA past the gain table");
    env.cp.write(RegTblSel, 32'(ebc_pkg::TblGain));
    env.cp.write(RegTblIndex, 32'd0);
    expect_refused(1'b0, RegTblData, 32'h0, 4'h0, "TBL_DATA with an empty stream mask");
    env.cp.write(RegTblSel, EBC_TBL_SEL_RESET);
    expect_read(RegTblIndex, 32'd0, "TBL_INDEX after refused table transfers");
    expect_back_to_back(first, "the register burst");
  endtask

  // A counter read returns the count of its commit cycle. CYCLES counts every
  // core cycle and restarts at 1 in the cycle after the commit of its clear.
  task check_counter_cycles();
    ebc_tb_apb_transfer clear;
    ebc_tb_apb_transfer item;
    bit [15:0] base;
    ebc_tb_log::info("CYCLES read at gaps of 0 to 7 cycles after its clear");
    for (int link = 0; link < 2; link++) begin
      base = RegLinkCntBase + LinkCntStride * 16'(link);
      @(posedge env.nif.clk_core);
      access(1'b1, base + LinkCycles, 32'hFFFF_FFFF, 4'hF, clear);
      if (clear.error) ebc_tb_log::error($sformatf("link %0d CYCLES write returned PSLVERR", link));
      for (int gap = 0; gap < 8; gap++) begin
        repeat (gap) @(posedge env.nif.clk_core);
        access(1'b0, base + LinkCycles, 32'h0, 4'h0, item);
        if (item.error || item.read_data != 32'(item.commit_cycle() - clear.commit_cycle()))
          ebc_tb_log::error($sformatf(
                            "link %0d CYCLES reads %0d with %0d idle cycles, %0d cycles after the clear commit",
                            link, item.read_data, gap, item.commit_cycle() - clear.commit_cycle()));
      end
      expect_read(base + LinkTxFlits, 32'h0, $sformatf("link %0d TX_FLITS without beams", link));

      // A write to TX_FLITS clears CYCLES as well
      access(1'b1, base + LinkTxFlits, 32'h0, 4'hF, clear);
      access(1'b0, base + LinkCycles, 32'h0, 4'h0, item);
      if (item.error || item.read_data != 32'(item.commit_cycle() - clear.commit_cycle()))
        ebc_tb_log::error($sformatf(
                          "link %0d CYCLES reads %0d right after a TX_FLITS write, %0d cycles after its commit",
                          link, item.read_data, item.commit_cycle() - clear.commit_cycle()));
    end
  endtask

  // Read TIME_LO with its commit in each of the seven slot phases, twice
  task read_time_exact();
    ebc_tb_apb_transfer item;
    longint unsigned commits[$];
    longint unsigned values[$];
    bit [31:0] high;
    int unsigned fits;
    longint unsigned nominal;
    ebc_tb_log::info("TIME_LO read with its commit at every slot phase");
    origin_cycle = (env.core_release_time - 8) / 16 + 2;
    for (int i = 0; i < 14; i++) begin
      @(posedge env.nif.clk_core);
      while ((ebc_tb_apb_monitor::edge_cycle() + 1 - origin_cycle) % 7 != i % 7)
        @(posedge env.nif.clk_core);
      access(1'b0, RegTimeLo, 32'h0, 4'h0, item);
      read_word(RegTimeHi, high);
      commits.push_back(item.commit_cycle());
      values.push_back({high, item.read_data});
    end

    // Place the slot phase by the reads, taking each as T of its commit cycle.
    // The ports cannot tell a read that samples another cycle from a slot
    // phase that starts elsewhere, so check_arm_guard ties the two together.
    fits = 0;
    nominal = origin_cycle;
    for (longint shift = -3; shift <= 3; shift++) begin
      longint unsigned origin;
      longint unsigned base;
      bit fit;
      origin = nominal + $unsigned(shift);
      base = values[0] - ebc_tb_exact_time::slots_before(commits[0] - origin);
      fit = 1'b1;
      foreach (values[i])
        if (values[i] != base + ebc_tb_exact_time::slots_before(commits[i] - origin)) fit = 1'b0;
      if (!fit) continue;
      fits++;
      origin_cycle = origin;
      anchor = base;
      ebc_tb_log::info($sformatf(
                       "the reads place slot phase 0 in cycle %0d after the release of the core reset",
                       shift + 2));
    end
    if (fits != 1) begin
      ebc_tb_log::error($sformatf("%0d slot phases explain the 14 reads of TIME_LO", fits));
      return;
    end
    time_known = 1'b1;
    ebc_tb_log::info($sformatf("T %0d in cycle %0d", count_in(ebc_tb_apb_monitor::edge_cycle()),
                               ebc_tb_apb_monitor::edge_cycle()));
  endtask

  // TIME_HI latches the upper word of the cycle in which TIME_LO was read, across a carry
  task check_time_carry();
    longint unsigned now;
    longint unsigned carry;
    longint unsigned earlier;
    ebc_tb_apb_transfer item;
    now = count_in(ebc_tb_apb_monitor::edge_cycle());
    carry = ((now >> 32) + 1) << 32;
    if (carry - now > 100000) begin
      ebc_tb_log::error($sformatf("T %0d is %0d samples before the next carry into TIME_HI, COUNT_BASE must bring it closer",
                                  now, carry - now));
      return;
    end
    ebc_tb_log::info($sformatf("TIME_LO read in the last cycle before T reaches %0d", carry));
    earlier = last_cycle_of(carry - 1);
    if (count_in(earlier) != carry - 1 || count_in(earlier + 1) != carry)
      ebc_tb_log::error("test timing: the last cycle before the carry is misplaced");
    start_in(earlier - 1, "the TIME_LO read before the carry");
    access(1'b0, RegTimeLo, 32'h0, 4'h0, item);
    if (item.read_data != count_in(item.commit_cycle()) % (64'd1 << 32))
      ebc_tb_log::error($sformatf("TIME_LO reads 0x%08h in cycle %0d, T is %0d there",
                                  item.read_data, item.commit_cycle(), count_in(item.commit_cycle())));
    expect_read(RegTimeHi, 32'(count_in(item.commit_cycle()) >> 32), "TIME_HI after the carry");
    expect_read(RegTimeHi, 32'(count_in(item.commit_cycle()) >> 32), "TIME_HI read again");
    start_in(first_cycle_of(carry + 16) - 1, "the TIME_LO read after the carry");
    access(1'b0, RegTimeLo, 32'h0, 4'h0, item);
    if (item.read_data != count_in(item.commit_cycle()) % (64'd1 << 32))
      ebc_tb_log::error($sformatf("TIME_LO reads 0x%08h in cycle %0d, T is %0d there",
                                  item.read_data, item.commit_cycle(), count_in(item.commit_cycle())));
    expect_read(RegTimeHi, 32'(count_in(item.commit_cycle()) >> 32), "TIME_HI of the new word");
  endtask

  // The arm check uses T of the ARM_CMD commit cycle. Commit in the last cycle
  // of T = C - 1,025, which must be accepted, and in the first cycle of
  // T = C - 1,024, which must be refused as past, with ARM_RESULT read 0 to 3
  // idle cycles after the ARM_CMD transfer.
  task check_arm_guard();
    ebc_pkg::stream_cfg_t cfg;
    bit [31:0] rejects_before;
    bit [31:0] rejects_after;
    int unsigned reason;
    cfg = env.stream_cfg(0, ebc_pkg::FmtC8, 16'h1E00);
    cfg.enable = 1'b0;
    env.cp.write_stream(0, cfg);
    for (int round = 0; round < ArmRounds; round++) begin
      longint unsigned at;
      longint unsigned due;
      at = next_multiple(count_in(ebc_tb_apb_monitor::edge_cycle()) + ebc_ref_commit::Guard + 600,
                         nmax());
      due = last_cycle_of(at - ebc_ref_commit::Guard - 1);
      read_word(RegCntArmReject, rejects_before);
      arm_in_cycle(4'b0001, at, due, round, "the last cycle of C - 1,025", ebc_ref_commit::ReasonOk,
                   reason);
      read_word(RegCntArmReject, rejects_after);
      if (rejects_after != rejects_before)
        ebc_tb_log::error($sformatf("CNT_ARM_REJECT moved from %0d to %0d on an accepted arm",
                                    rejects_before, rejects_after));
      if (reason == ebc_ref_commit::ReasonOk) begin
        env.cp.cancel(at, reason);
        expect_reason(reason, ebc_ref_commit::ReasonOk, "cancel of the arm at the guard");
      end

      at += nmax();
      due = first_cycle_of(at - ebc_ref_commit::Guard);
      read_word(RegCntArmReject, rejects_before);
      arm_in_cycle(4'b0001, at, due, round, "the first cycle of C - 1,024",
                   ebc_ref_commit::ReasonPast, reason);
      read_word(RegCntArmReject, rejects_after);
      if (rejects_after != rejects_before + 1)
        ebc_tb_log::error($sformatf("CNT_ARM_REJECT moved from %0d to %0d on a refused arm",
                                    rejects_before, rejects_after));
    end
    env.cp.write(RegStatus, EBC_STATUS_ARM_REJECT_MASK);
  endtask

  function void expect_reason(int unsigned seen, int unsigned expected, string what);
    if (seen != expected)
      ebc_tb_log::error($sformatf("%s: reason %0d, expected %0d", what, seen, expected));
  endfunction

  // Commit an ARM_CMD in a given cycle and compare the result with the
  // commit model at T of the cycle in which the transfer did commit
  task arm_in_cycle(bit [3:0] streams, longint unsigned at, longint unsigned due, int unsigned gap,
                    string what, int unsigned intended, output int unsigned reason);
    ebc_tb_apb_transfer item;
    bit [31:0] result;
    longint unsigned time_at;
    int unsigned expected;
    int unsigned planned;
    env.cp.write(RegArmTargets, {28'h0, streams});
    env.cp.write(RegArmCountLo, at[31:0]);
    env.cp.write(RegArmCountHi, at[63:32]);
    planned = env.cp.commit.check(streams, '0, at, count_in(due), 1'b1);
    start_in(due - 1, what);
    access(1'b1, RegArmCmd, 32'h1, 4'hF, item);
    repeat (gap) @(posedge env.nif.clk_core);
    read_word(RegArmResult, result);
    time_at = count_in(item.commit_cycle());
    env.cp.settle(time_at);
    expected = env.cp.commit.check(streams, '0, at, time_at, 1'b1);
    reason = int'(result[3:0]);
    ebc_tb_log::info($sformatf(
                     "arm at %0d committed in cycle %0d with T %0d (C - %0d), %s, reason %0d",
                     at, item.commit_cycle(), time_at, at - time_at, what, reason));
    if (item.error) ebc_tb_log::error($sformatf("ARM_CMD in %s returned PSLVERR", what));
    if (item.commit_cycle() != due)
      ebc_tb_log::error($sformatf("ARM_CMD set up for a commit in cycle %0d committed in cycle %0d",
                                  due, item.commit_cycle()));
    if (reason != expected)
      ebc_tb_log::error($sformatf(
                        "ARM_RESULT reads reason %0d for the arm committed with T %0d, C %0d, expected %0d",
                        reason, time_at, at, expected));
    if (planned != intended)
      ebc_tb_log::error($sformatf("test timing: the arm in %s would get reason %0d", what, planned));
    if (reason != ebc_ref_commit::ReasonOk) begin
      env.cp.arms_refused++;
      return;
    end
    env.cp.arms_accepted++;
    void'(env.cp.commit.accept(streams, '0, at));
    for (int s = 0; s < num_streams; s++)
      if (streams[s]) env.cp.cfg[s] = env.cp.commit.shadow_cfg(s);
  endtask

  // A transfer in the first cycle after a core reset, register transfers
  // during the RAM clear, and a table read that waits for it
  task check_first_access();
    ebc_tb_apb_transfer item;
    ebc_tb_apb_transfer table_read;
    int unsigned first;
    bit [31:0] lock;
    ebc_tb_log::info("core reset, then transfers from its first cycle on");
    @(posedge env.nif.clk_core);
    #3;
    env.core_reset_assert();
    repeat (40) @(posedge env.nif.clk_core);
    env.core_reset_release(0);
    first = monitor.done.size();
    access(1'b0, RegId, 32'h0, 4'h0, item);
    if (item.setup_cycle != monitor.reset_rise)
      ebc_tb_log::error($sformatf("test timing: the first read was set up in cycle %0d, the reset rose in cycle %0d",
                                  item.setup_cycle, monitor.reset_rise));
    if (item.error || item.read_data != EBC_ID_RESET)
      ebc_tb_log::error($sformatf("ID reads 0x%08h (PSLVERR %0d) in the first access after reset",
                                  item.read_data, item.error));
    ebc_tb_log::info($sformatf("first access after the core reset had PREADY high in cycle %0d of the release",
                               item.ready_cycle - monitor.reset_rise + 1));

    // Registers do not wait for the RAM clear
    expect_read(RegNodeId, 32'h0, "NODE_ID after the core reset");
    env.cp.write(RegNodeId, 32'(env.node));
    expect_refused(1'b1, RegIrqMask, 32'hFFFF_FFFF, 4'b1110, "IRQ_MASK with a strobe low");
    expect_read(RegIrqMask, 32'h0, "IRQ_MASK after a refused write");
    expect_refused(1'b0, RegUnmapped, 32'h0, 4'h0, "unmapped address during the RAM clear");
    read_word(RegLock, lock);
    if (lock[EBC_LOCK_RAM_READY_SHIFT])
      ebc_tb_log::error("LOCK.ram_ready is set a few cycles after the core reset");
    env.cp.write(RegTblSel, EBC_TBL_SEL_RESET);

    // A table read holds PREADY low until the RAMs are clear
    access(1'b0, RegTblData, 32'h0, 4'h0, table_read);
    read_word(RegLock, lock);
    if (!lock[EBC_LOCK_RAM_READY_SHIFT])
      ebc_tb_log::error("LOCK.ram_ready is clear right after a table read completed");
    if (table_read.error || table_read.read_data != 0)
      ebc_tb_log::error($sformatf("the first gain word reads 0x%08h (PSLVERR %0d) after the clear",
                                  table_read.read_data, table_read.error));
    if (table_read.access_cycles <= 2)
      ebc_tb_log::error("the table read during the RAM clear did not wait");
    else
      ebc_tb_log::info($sformatf("the table read waited %0d cycles for the RAM clear",
                                 table_read.access_cycles - 1));
    expect_read(RegTblIndex, 32'd1, "TBL_INDEX after the table read");
    expect_back_to_back(first, "the accesses after the core reset");
  endtask
endclass
