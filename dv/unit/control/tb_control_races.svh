// Accesses that meet a change of state

  localparam logic [31:0] StatusArmReject = 32'h200;
  localparam logic [31:0] StatusArmLanded = 32'h400;
  localparam int unsigned ReasonPast = 3;
  localparam int unsigned ReasonBusy = 4;
  localparam int unsigned ReasonDuplicate = 5;
  localparam int unsigned ReasonStreamAlign = 7;
  localparam int unsigned ReasonRelock = 10;

  // The check decides in the fourth cycle after the ARM_CMD commit, so a transfer that waits
  // for it commits in the fifth at the earliest
  localparam int unsigned CheckCycles = 5;

  // Targets: stream s is target s, beam n is target MaxStreams + n
  function automatic bit is_beam(int t);
    return t >= MaxStreams;
  endfunction

  function automatic int unsigned target_addr(int t, int bank, int word);
    if (is_beam(t)) return beam_word_addr(t - MaxStreams, bank, word);
    return 32'h1100 + 32'h200 * t + 32'h80 * bank + 4 * word;
  endfunction

  function automatic logic [31:0] target_bit(int t);
    return is_beam(t) ? 32'(1) << (16 + t - MaxStreams) : 32'(1) << t;
  endfunction

  // Word indices of a target's bank that the register map holds
  function automatic void target_words(int t, ref int words[$]);
    words.delete();
    for (int word = 0; word < 32; word++) begin
      if (by_addr.exists(target_addr(t, 0, word))) words.push_back(word);
    end
  endfunction

  function automatic logic [31:0] reg_mask(int unsigned addr);
    return regs[by_addr[addr]].mask;
  endfunction

  // A value that the bank takes and that differs from the old word. Stream CTRL keeps the
  // stream stopped and a legal length, beam delays stay within the limit.
  function automatic logic [31:0] legal_value(int t, int word, logic [31:0] old);
    logic [31:0] mask;
    logic [31:0] value;
    mask = reg_mask(target_addr(t, 0, word));
    for (int tries = 0; tries < 32; tries++) begin
      value = $urandom() & mask;
      if (!is_beam(t) && word == 0) begin
        value[0]   = 1'b0;
        value[4:1] = 4'($urandom_range(8, MaxLog2N));
      end else if (is_beam(t) && (word == 2 || word == 3)) begin
        value = 32'($urandom_range(0, DelayLimit));
      end
      if (value != (old & mask)) break;
    end
    return value;
  endfunction

  // Copy a released bank in the mirror and flip its active bank
  function automatic void mirror_release(int t);
    int words[$];
    int released;
    if (is_beam(t)) begin
      release_beam_bank(t - MaxStreams);
      return;
    end
    released = active_bank[t];
    active_bank[t] = !active_bank[t];
    target_words(t, words);
    foreach (words[k]) begin
      int unsigned addr;
      addr = target_addr(t, released, words[k]);
      mirror[addr] = mirror[addr^32'h80];
      if (words[k] == 0) mirror[addr][7] = 1'b0;
    end
  endfunction

  // Read both banks of a target and compare its settings outputs
  task automatic check_target(input int t, input string what);
    int words[$];
    target_words(t, words);
    for (int bank = 0; bank < 2; bank++) begin
      foreach (words[k]) begin
        int unsigned addr;
        addr = target_addr(t, bank, words[k]);
        check(16'(addr), mirror[addr], $sformatf("%s, %s", what, regs[by_addr[addr]].name));
      end
    end
    if (!is_beam(t)) begin
      stream_cfg_t cur;
      stream_cfg_t next;

      // Leave out the spectrometer fields, which expected_cfg does not model
      cur = stream_sw[t].cur;
      next = stream_sw[t].next;
      cur.spec_enable = 1'b0;
      cur.spec_frames = '0;
      next.spec_enable = 1'b0;
      next.spec_frames = '0;
      if (cur !== expected_cfg(t, active_bank[t]) || next !== expected_cfg(t, !active_bank[t]))
      begin
        fail($sformatf("%s: stream %0d settings outputs differ from its banks", what, t));
      end
    end else if (beam_sw[t-MaxStreams].cur !== expected_beam(t - MaxStreams, active_bank[t])
                 || beam_sw[t-MaxStreams].next !== expected_beam(t - MaxStreams, !active_bank[t]))
    begin
      fail($sformatf("%s: beam %0d settings outputs differ from its banks", what, t - MaxStreams));
    end
  endtask

  // Write every word of a target's shadow bank with a value that differs from its active word
  task automatic fill_shadow(input int t);
    int words[$];
    target_words(t, words);
    foreach (words[k]) begin
      int unsigned addr;
      addr = target_addr(t, !active_bank[t], words[k]);
      wr(16'(addr), legal_value(t, words[k], mirror[addr^32'h80]));
    end
  endtask

  // Start a transfer so that it commits in the given cycle
  task automatic apb_at(input longint at_cycle, input bit write, input logic [15:0] addr,
                        input logic [31:0] data, output logic [31:0] rdata, output bit err,
                        output int waits, output longint unsigned commit);
    if (cycle > at_cycle - 1) begin
      fail($sformatf("test timing: a transfer for cycle %0d starts in cycle %0d", at_cycle, cycle));
    end
    while (cycle < at_cycle - 1) @(negedge clk);
    apb(write, addr, data, 4'hf, rdata, err, waits, commit);
  endtask

  // Write the arm registers and ARM_CMD, which must not wait
  task automatic arm_now(input logic [31:0] targets, input count_t at, output longint unsigned commit);
    logic [31:0] rdata;
    bit          err;
    int          waits;
    wr(16'(addr_of("ARM_TARGETS")), targets);
    wr(16'(addr_of("ARM_COUNT_LO")), at[31:0]);
    wr(16'(addr_of("ARM_COUNT_HI")), at[63:32]);
    apb(1'b1, 16'(addr_of("ARM_CMD")), 32'h1, 4'hf, rdata, err, waits, commit);
    if (err || waits != 1) begin
      fail($sformatf("ARM_CMD with no check running: PSLVERR %0d, %0d wait cycles", err, waits));
    end
  endtask

  // Land and release one accepted arm with the time base held, then copy the banks in the mirror
  task automatic land_release(input int targets[$], input count_t at);
    logic [31:0] word;
    word = '0;
    foreach (targets[i]) word |= target_bit(targets[i]);
    time_base.count = at;
    idle(8);
    check(16'(addr_of("ARM_DRAINING")), word, "after the landing");
    time_base.count = at + Drain;
    idle(8);
    foreach (targets[i]) begin
      if (edge_pending(targets[i])) fail($sformatf("target %0d not released", targets[i]));
      mirror_release(targets[i]);
    end
    check(16'(addr_of("ARM_DRAINING")), '0, "after the release");
    wr(16'(addr_of("STATUS")), StatusArmReject | StatusArmLanded);
  endtask

  // Stop every running stream, clear every shadow enable and check that no arm is left, from
  // time base t on
  task automatic quiesce(inout count_t t);
    int          running[$];
    logic [31:0] mask;
    longint unsigned commit;
    count_t at;
    for (int target = 0; target < MaxStreams + NumBeams; target++) begin
      if ((target < NumStreams || (is_beam(target) && BeamEnable)) && edge_pending(target)) begin
        fail($sformatf("target %0d has an arm at the start of the case", target));
      end
    end
    mask = '0;
    for (int s = 0; s < NumStreams; s++) begin
      if (stream_sw[s].cur.enable) begin
        running.push_back(s);
        mask |= target_bit(s);
      end
      if (stream_sw[s].next.enable) set_shadow_enable(s, 1'b0);
    end
    if (running.size() == 0) return;
    time_base.count = t;
    at = expected_start(t);
    arm_now(mask, at, commit);
    check(16'(addr_of("ARM_RESULT")), '0, "stop of the running streams");
    land_release(running, at);
    t = at + Drain + 64'd8192;
  endtask

  // Bank write, bank read and gain table write in the cycles around an ARM_CMD check
  localparam int ProbeOwnWrite = 0;
  localparam int ProbeOwnRead = 1;
  localparam int ProbeOtherWrite = 2;
  localparam int ProbeGainWrite = 3;
  localparam int ProbeActiveWrite = 4;
  localparam int LockProbes = 5;

  function automatic string outcome_name(bit accept);
    return accept ? "accepted" : "refused";
  endfunction

  task automatic lock_probe(input int target, input bit accept, input int kind, input int gap,
                            inout count_t t);
    int                     words[$];
    int                     word;
    int                     other;
    int                     offset;
    int                     start;
    bit                     write;
    bit                     locked;
    bit                     expect_err;
    logic            [15:0] addr;
    logic            [31:0] data;
    logic            [31:0] rdata;
    bit                     err;
    int                     waits;
    longint unsigned        arm_commit;
    longint unsigned        commit;
    count_t                 at;
    string                  what;

    offset = 3 + gap;
    locked = accept || offset <= 4;
    what = $sformatf("target %0d, %s arm, probe %0d committed %0d cycles after ARM_CMD", target,
                     outcome_name(accept), kind, offset);
    target_words(target, words);
    word = words[(gap * LockProbes + kind) % words.size()];
    other = is_beam(target) ? MaxStreams + (target - MaxStreams + 1) % NumBeams :
        (target + 1) % NumStreams;
    write = kind != ProbeOwnRead;
    addr = 16'(target_addr(target, !active_bank[target], word));
    data = legal_value(target, word, mirror[32'(addr)]);
    expect_err = locked;
    unique case (kind)
      ProbeOtherWrite: begin
        addr = 16'(target_addr(other, !active_bank[other], word));
        data = legal_value(other, word, mirror[32'(addr)]);
        expect_err = 1'b0;
      end
      ProbeGainWrite: begin
        wr(16'(addr_of("TBL_SEL")), (32'(1) << (4 + target)) |
           (32'(mirror[target_addr(target, !active_bank[target], 0)][8]) << 8));
        wr(16'(addr_of("TBL_INDEX")), 32'(16 + gap));
        addr = 16'(addr_of("TBL_DATA"));
        data = $urandom();
      end
      ProbeActiveWrite: begin
        addr = 16'(target_addr(target, active_bank[target], word));
        data = legal_value(target, word, mirror[32'(addr)]);
        expect_err = 1'b1;
      end
      ProbeOwnRead: expect_err = 1'b0;
      default: ;
    endcase

    // Arm, then commit the probe offset cycles after the ARM_CMD commit
    time_base.count = t;
    at = accept ? expected_start(t) : t;
    start = transactions;
    arm_now(target_bit(target), at, arm_commit);
    apb_at(longint'(arm_commit) + offset, write, addr, data, rdata, err, waits, commit);
    if (commit != arm_commit + 64'(offset) || waits != 1) begin
      fail($sformatf("%s: committed %0d cycles after ARM_CMD with %0d wait cycles, expected %0d and 1",
                     what, commit - arm_commit, waits, offset));
    end
    if (err != expect_err) begin
      fail($sformatf("%s: PSLVERR %0d, expected %0d", what, err, expect_err));
    end
    if (kind == ProbeOwnRead && rdata !== mirror[32'(addr)]) begin
      fail($sformatf("%s: read %h, expected %h", what, rdata, mirror[32'(addr)]));
    end
    if (write && !err && kind != ProbeGainWrite) register_written(addr, data);

    // Check the result, the table bus and both banks
    check(16'(addr_of("ARM_RESULT")), accept ? 32'h0 : 32'(ReasonPast), what);
    check(16'(addr_of("ARM_PENDING")), accept ? target_bit(target) : 32'h0, what);
    if (kind == ProbeGainWrite) begin
      idle(24);
      if (transactions - start != (err ? 0 : 1)) begin
        fail($sformatf("%s: %0d table writes", what, transactions - start));
      end
      check(16'(addr_of("TBL_INDEX")), 32'(16 + gap + (err ? 0 : 1)), what);
    end
    check_target(target, what);
    if (kind == ProbeOtherWrite) check_target(other, what);
    if (accept) begin
      int released[$];
      released.push_back(target);
      land_release(released, at);
      t = at + Drain + 64'd8192;
    end else begin
      wr(16'(addr_of("STATUS")), StatusArmReject);
    end
  endtask

  task automatic test_lock_window();
    int     targets[$];
    count_t t;
    begin_test("lock_window");
    ram_ready = 1'b1;
    time_base.locked = 1'b1;
    t = 64'd20_000_000;
    quiesce(t);
    targets.push_back(NumStreams - 1);
    if (BeamEnable) targets.push_back(MaxStreams + 3);
    foreach (targets[i]) begin
      for (int accept = 0; accept < 2; accept++) begin
        $display("control_%s: lock window, target %0d, %s arm", Config, targets[i],
                 outcome_name(accept[0]));
        for (int kind = 0; kind < LockProbes; kind++) begin
          if (kind == ProbeGainWrite && is_beam(targets[i])) continue;
          for (int gap = 0; gap < 4; gap++) begin
            lock_probe(targets[i], accept[0], kind, gap, t);
          end
        end
      end
    end
    time_base.count = '0;
    end_test("lock_window");
  endtask

  // The check uses a shadow write committed just before ARM_CMD and never one just after
  task automatic test_arm_sees_write();
    int                     streams[$];
    int unsigned            ctrl;
    logic            [31:0] rdata;
    bit                     err;
    int                     waits;
    longint unsigned        arm_commit;
    longint unsigned        commit;
    count_t                 t;
    count_t                 at;
    begin_test("arm_sees_write");
    ram_ready = 1'b1;
    time_base.locked = 1'b1;
    t = 64'd30_000_000;
    quiesce(t);
    streams.push_back(0);

    // Run stream 0's banks at 512 points
    ctrl = addr_of($sformatf("STREAM_CTRL[0][%0d]", !active_bank[0]));
    wr(16'(ctrl), 32'd9 << 1);
    time_base.count = t;
    at = expected_start(t);
    arm_now(32'h1, at, arm_commit);
    check(16'(addr_of("ARM_RESULT")), '0, "arm to 512 points");
    land_release(streams, at);
    t = at + Drain + 64'd8192;

    // Write 1,024 points in the transfer before ARM_CMD, at a count that only 512 points allow
    time_base.count = t;
    at = expected_start(t) + 512;
    ctrl = addr_of($sformatf("STREAM_CTRL[0][%0d]", !active_bank[0]));
    wr(16'(addr_of("ARM_TARGETS")), 32'h1);
    wr(16'(addr_of("ARM_COUNT_LO")), at[31:0]);
    wr(16'(addr_of("ARM_COUNT_HI")), at[63:32]);
    apb(1'b1, 16'(ctrl), 32'd10 << 1, 4'hf, rdata, err, waits, commit);
    if (err) fail("shadow CTRL write before ARM_CMD refused");
    else register_written(16'(ctrl), 32'd10 << 1);
    apb(1'b1, 16'(addr_of("ARM_CMD")), 32'h1, 4'hf, rdata, err, waits, arm_commit);
    if (arm_commit != commit + 3) fail("test timing: ARM_CMD not back to back with the write");
    check(16'(addr_of("ARM_RESULT")), 32'(ReasonStreamAlign), "arm after a length write");
    wr(16'(addr_of("STATUS")), StatusArmReject);
    check_target(0, "after the refused arm");

    // Arm at 512 points and write 1,024 points in the transfer after ARM_CMD
    wr(16'(ctrl), 32'd9 << 1);
    arm_now(32'h1, at, arm_commit);
    apb(1'b1, 16'(ctrl), 32'd10 << 1, 4'hf, rdata, err, waits, commit);
    if (commit != arm_commit + 3) fail("test timing: the write not back to back with ARM_CMD");
    if (!err) begin
      fail("shadow CTRL write after ARM_CMD accepted");
      register_written(16'(ctrl), 32'd10 << 1);
    end
    check(16'(addr_of("ARM_RESULT")), '0, "arm before a length write");
    check_target(0, "arm before a length write");
    land_release(streams, at);
    if (stream_sw[0].cur.log2n !== 4'd9) begin
      fail($sformatf("active length %0d after the release, expected 9", stream_sw[0].cur.log2n));
    end
    t = at + Drain + 64'd8192;

    // Return to the largest length
    wr(16'(addr_of($sformatf("STREAM_CTRL[0][%0d]", !active_bank[0]))), 32'(MaxLog2N) << 1);
    time_base.count = t;
    at = expected_start(t);
    arm_now(32'h1, at, arm_commit);
    check(16'(addr_of("ARM_RESULT")), '0, "arm back to the largest length");
    land_release(streams, at);
    check_target(0, "at the end");
    time_base.count = '0;
    end_test("arm_sees_write");
  endtask

  // One access timed against the cycle k in which the time base reaches a count
  typedef struct {
    bit              write;
    logic     [15:0] addr;
    logic     [31:0] data;
    bit              expect_err;
    logic     [31:0] expect_data;
    logic     [31:0] data_mask;
  } timed_access_t;

  task automatic step_time_and_access(input count_t value, input int offset,
                                      input timed_access_t access, input string what,
                                      output bit err);
    longint                 k;
    logic            [31:0] rdata;
    int                     waits;
    longint unsigned        commit;
    @(negedge clk);
    k = cycle + 1;
    while (cycle < k) @(negedge clk);
    time_base.count = value;
    apb_at(k + offset, access.write, access.addr, access.data, rdata, err, waits, commit);
    if (commit != 64'(k + offset) || waits != 1) begin
      fail($sformatf("%s: committed in k + %0d with %0d wait cycles, planned k + %0d", what,
                     longint'(commit) - k, waits, offset));
    end
    if (err != access.expect_err) begin
      fail($sformatf("%s: PSLVERR %0d, expected %0d", what, err, access.expect_err));
    end
    if (!access.write && (rdata & access.data_mask) !== (access.expect_data & access.data_mask))
    begin
      fail($sformatf("%s: read %h, expected %h", what, rdata & access.data_mask,
                     access.expect_data & access.data_mask));
    end
  endtask

  // Accesses around a landing, which switches nothing that software sees but the arm state
  localparam int LandingProbes = 7;

  function automatic timed_access_t landing_access(int target, int kind, int offset, int word);
    timed_access_t access;
    int unsigned   shadow;
    int unsigned   active;
    shadow = target_addr(target, !active_bank[target], word);
    active = target_addr(target, active_bank[target], word);
    access = '{write: 1'b0, addr: '0, data: '0, expect_err: 1'b0, expect_data: '0, data_mask: '1};
    unique case (kind)
      0: access = '{1'b1, 16'(shadow), legal_value(target, word, mirror[shadow]), 1'b1, '0, '1};
      1: access = '{1'b1, 16'(active), legal_value(target, word, mirror[active]), 1'b1, '0, '1};
      2: begin
        access.addr = 16'(addr_of("ARM_PENDING"));
        access.expect_data = offset <= 3 ? target_bit(target) : '0;
      end
      3: begin
        access.addr = 16'(addr_of("ARM_DRAINING"));
        access.expect_data = offset <= 3 ? '0 : target_bit(target);
      end
      4: begin
        access.addr = 16'(shadow);
        access.expect_data = mirror[shadow];
      end
      5: begin
        access.addr = 16'(active);
        access.expect_data = mirror[active];
      end
      default: begin
        access.addr = 16'(addr_of($sformatf("STREAM_STATUS[%0d]", target)));
        access.expect_data = (32'(active_bank[target]) << 3) | (offset <= 3 ? 32'h10 : 32'h20);
      end
    endcase
    return access;
  endfunction

  // Accesses around a release. Bank x is the shadow that becomes active, bank y the active
  // bank that becomes the copy.
  localparam int ReleaseProbes = 7;

  function automatic timed_access_t release_access(int target, int kind, int offset, int word,
                                                   logic [31:0] banks_before,
                                                   logic [31:0] banks_after);
    timed_access_t access;
    int unsigned   x;
    int unsigned   y;
    logic   [31:0] copy;
    bit            after;
    after = offset >= 4;
    x = target_addr(target, !active_bank[target], word);
    y = target_addr(target, active_bank[target], word);
    copy = mirror[x];
    if (!is_beam(target) && word == 0) copy[7] = 1'b0;
    access = '{write: 1'b0, addr: '0, data: '0, expect_err: 1'b0, expect_data: '0, data_mask: '1};
    unique case (kind)
      0: access = '{1'b1, 16'(x), legal_value(target, word, mirror[x]), 1'b1, '0, '1};
      1: access = '{1'b1, 16'(y), legal_value(target, word, copy), !after, '0, '1};
      2: begin
        access.addr = 16'(x);
        access.expect_data = mirror[x];
      end
      3: begin
        access.addr = 16'(y);
        access.expect_data = after ? copy : mirror[y];
      end
      4: begin
        access.addr = 16'(addr_of("ACTIVE_BANKS"));
        access.expect_data = after ? banks_after : banks_before;
      end
      5: begin
        access.addr = 16'(addr_of("ARM_DRAINING"));
        access.expect_data = after ? '0 : target_bit(target);
      end
      default: begin
        access.addr = 16'(addr_of($sformatf("STREAM_STATUS[%0d]", target)));
        access.expect_data = after ? 32'(!active_bank[target]) << 3 :
            (32'(active_bank[target]) << 3) | 32'h20;
      end
    endcase
    return access;
  endfunction

  task automatic release_probe(input int target, input int probe, inout count_t t);
    int                     words[$];
    int                     word;
    int                     kinds;
    int                     landing_kind;
    int                     landing_offset;
    int                     release_kind;
    int                     release_offset;
    int                     released[$];
    logic            [31:0] banks_before;
    logic            [31:0] banks_after;
    longint unsigned        arm_commit;
    timed_access_t          access;
    bit                     err;
    count_t                 at;
    string                  what;

    target_words(target, words);
    word = words[probe % words.size()];
    kinds = is_beam(target) ? LandingProbes - 1 : LandingProbes;
    landing_kind = (probe / 6) % kinds;
    landing_offset = 1 + probe % 6;
    kinds = is_beam(target) ? ReleaseProbes - 1 : ReleaseProbes;
    release_kind = probe / 6;
    release_offset = 1 + probe % 6;
    released.push_back(target);

    // Write the shadow and arm it
    fill_shadow(target);
    time_base.count = t;
    at = expected_start(t);
    arm_now(target_bit(target), at, arm_commit);
    check(16'(addr_of("ARM_RESULT")), '0, "arm before the probes");

    // Landing in cycle k, one access in k + offset
    time_base.count = at - 1;
    idle(8);
    what = $sformatf("target %0d landing probe %0d at k + %0d, word %0d", target, landing_kind,
                     landing_offset, word);
    access = landing_access(target, landing_kind, landing_offset, word);
    step_time_and_access(at, landing_offset, access, what, err);
    if (access.write && !err) register_written(access.addr, access.data);
    idle(8);
    check(16'(addr_of("ARM_DRAINING")), target_bit(target), what);
    check_target(target, what);

    // Release in cycle k, one access in k + offset
    time_base.count = at + Drain - 1;
    idle(8);
    wr(16'(addr_of("STATUS")), StatusArmLanded);
    banks_before = active_banks_word();
    banks_after = banks_before ^ target_bit(target);
    what = $sformatf("target %0d release probe %0d at k + %0d, word %0d", target, release_kind,
                     release_offset, word);
    access = release_access(target, release_kind, release_offset, word, banks_before, banks_after);
    step_time_and_access(at + Drain, release_offset, access, what, err);
    idle(8);
    mirror_release(target);
    if (access.write && !err) register_written(access.addr, access.data);
    check(16'(addr_of("ARM_DRAINING")), '0, what);
    check(16'(addr_of("ACTIVE_BANKS")), banks_after, what);
    check_target(target, what);
    wr(16'(addr_of("STATUS")), StatusArmLanded);
    t = at + Drain + 64'd4096;
  endtask

  task automatic test_release_window();
    int     targets[$];
    count_t t;
    begin_test("release_window");
    ram_ready = 1'b1;
    time_base.locked = 1'b1;
    t = 64'd40_000_000;
    quiesce(t);
    targets.push_back(0);
    if (BeamEnable) targets.push_back(MaxStreams + 5);
    foreach (targets[i]) begin
      int probes;
      probes = 6 * (is_beam(targets[i]) ? ReleaseProbes - 1 : ReleaseProbes);
      $display("control_%s: landing and release window, target %0d, %0d arms", Config, targets[i],
               probes);
      for (int probe = 0; probe < probes; probe++) begin
        release_probe(targets[i], probe, t);
      end
    end
    time_base.count = '0;
    end_test("release_window");
  endtask

  // RELOCK written in the cycles around the release of a stop, a start and an arm that keeps
  // the stream stopped
  task automatic test_relock_release();
    int                     streams[$];
    timed_access_t          access;
    longint unsigned        arm_commit;
    logic            [31:0] result;
    bit                     err;
    int                     pulses;
    count_t                 t;
    count_t                 at;
    string                  names[3];
    begin_test("relock_release");
    ram_ready = 1'b1;
    time_base.locked = 1'b1;
    t = 64'd60_000_000;
    quiesce(t);
    streams.push_back(0);
    names = '{"stop", "start", "stopped"};
    for (int kind = 0; kind < 3; kind++) begin
      for (int offset = 2; offset <= 5; offset++) begin
        bit refused;
        string what;
        what = $sformatf("relock %0d cycles after the release of a %s arm", offset, names[kind]);

        // Run the stream before a stop
        if (kind == 0) begin
          set_shadow_enable(0, 1'b1);
          time_base.count = t;
          at = expected_start(t);
          arm_now(32'h1, at, arm_commit);
          land_release(streams, at);
          t = at + Drain + 64'd8192;
        end
        set_shadow_enable(0, kind == 1);
        wr(16'(addr_of($sformatf("STREAM_EPOCH[0][%0d]", !active_bank[0]))), 32'(offset));
        time_base.count = t;
        at = expected_start(t);
        arm_now(32'h1, at, arm_commit);
        check(16'(addr_of("ARM_RESULT")), '0, what);
        time_base.count = at + Drain - 1;
        idle(8);

        // Refused while the arm drains, and after a start because the stream then runs
        refused = offset <= 3 || kind == 1;
        access = '{1'b1, 16'(addr_of("RELOCK")), 32'h1, refused, '0, '1};
        pulses = relock_pulses;
        step_time_and_access(at + Drain, offset, access, what, err);
        idle(8);
        mirror_release(0);
        if (relock_pulses != pulses + (err ? 0 : 1)) begin
          fail($sformatf("%s: %0d relock pulses with PSLVERR %0d", what, relock_pulses - pulses,
                         err));
        end
        rd(16'(addr_of("ARM_RESULT")), result);
        if (result !== '0) fail($sformatf("%s: ARM_RESULT %h with no arm cancelled", what, result));
        check(16'(addr_of("ARM_PENDING")), '0, what);
        check_target(0, what);
        wr(16'(addr_of("STATUS")), StatusArmReject | StatusArmLanded);
        t = at + Drain + 64'd8192;

        // Stop the stream after a start
        if (kind == 1) begin
          set_shadow_enable(0, 1'b0);
          time_base.count = t;
          at = expected_start(t);
          arm_now(32'h1, at, arm_commit);
          land_release(streams, at);
          t = at + Drain + 64'd8192;
        end
      end
    end
    time_base.count = '0;
    end_test("relock_release");
  endtask

  // Out-of-range values, the active bank and a locked shadow of every target, in both bank states
  task automatic refuse_write(input int unsigned addr, input logic [31:0] data, input string what);
    logic [31:0] rdata;
    bit          err;
    int          waits;
    longint unsigned commit;
    apb(1'b1, 16'(addr), data, 4'hf, rdata, err, waits, commit);
    if (!err || waits != 1) begin
      fail($sformatf("%s: write %h to %s, PSLVERR %0d with %0d wait cycles, expected PSLVERR", what,
                     data, regs[by_addr[addr]].name, err, waits));
      if (!err) register_written(16'(addr), data);
    end
  endtask

  task automatic take_write(input int unsigned addr, input logic [31:0] data, input string what);
    logic [31:0] rdata;
    bit          err;
    int          waits;
    longint unsigned commit;
    apb(1'b1, 16'(addr), data, 4'hf, rdata, err, waits, commit);
    if (err || waits != 1) begin
      fail($sformatf("%s: write %h to %s, PSLVERR %0d with %0d wait cycles, expected none", what,
                     data, regs[by_addr[addr]].name, err, waits));
    end
    if (!err) register_written(16'(addr), data);
  endtask

  task automatic range_writes(input int target, input int bank, input string what);
    int unsigned ctrl;
    if (!is_beam(target)) begin
      int lengths[$];
      ctrl = target_addr(target, bank, 0);
      lengths = '{0, 1, 7, MaxLog2N + 1, 15};
      foreach (lengths[k]) begin
        refuse_write(ctrl, ($urandom() & ~32'h1f) | (32'(lengths[k]) << 1), what);
      end
    end else begin
      logic [31:0] values[$];
      values = '{32'(DelayLimit + 1), 32'h8000, 32'hffff, 32'h0001_0000 | 32'(DelayLimit + 1)};
      for (int word = 2; word < 4; word++) begin
        foreach (values[k]) refuse_write(target_addr(target, bank, word), values[k], what);
      end
    end
  endtask

  task automatic test_bank_refusals();
    int              targets[$];
    int              words[$];
    longint unsigned commit;
    count_t          t;
    count_t          at;
    logic   [31:0]   mask;
    begin_test("bank_refusals");
    ram_ready = 1'b1;
    time_base.locked = 1'b1;
    t = 64'd80_000_000;
    quiesce(t);
    for (int s = 0; s < NumStreams; s++) targets.push_back(s);
    if (BeamEnable) for (int n = 0; n < NumBeams; n++) targets.push_back(MaxStreams + n);
    mask = '0;
    foreach (targets[i]) mask |= target_bit(targets[i]);

    for (int pass = 0; pass < 2; pass++) begin
      $display("control_%s: bank refusals, pass %0d", Config, pass);
      foreach (targets[i]) begin
        int    target;
        string what;
        target = targets[i];
        target_words(target, words);

        // Out of range in the free shadow, then the limits themselves with reserved bits set
        what = $sformatf("target %0d free shadow", target);
        range_writes(target, !active_bank[target], what);
        check_target(target, what);
        if (!is_beam(target)) begin
          take_write(target_addr(target, !active_bank[target], 0), 32'hffff_fe00 | (32'd8 << 1),
                     what);
          check_target(target, what);
          take_write(target_addr(target, !active_bank[target], 0),
                     32'hffff_fe00 | (32'(MaxLog2N) << 1), what);
        end else begin
          for (int word = 2; word < 4; word++) begin
            take_write(target_addr(target, !active_bank[target], word), 32'(DelayLimit), what);
            take_write(target_addr(target, !active_bank[target], word), 32'hffff_0000, what);
            take_write(target_addr(target, !active_bank[target], word),
                       32'hffff_0000 | 32'(DelayLimit), what);
          end
        end
        check_target(target, what);

        // Every word of the active bank, and out of range there
        what = $sformatf("target %0d active bank", target);
        foreach (words[k]) begin
          int unsigned addr;
          addr = target_addr(target, active_bank[target], words[k]);
          refuse_write(addr, legal_value(target, words[k], mirror[addr]), what);
        end
        range_writes(target, active_bank[target], what);
        check_target(target, what);
      end

      // Every word of every locked shadow, in range and out of range
      time_base.count = t;
      at = expected_start(t);
      foreach (targets[i]) fill_shadow(targets[i]);
      arm_now(mask, at, commit);
      check(16'(addr_of("ARM_RESULT")), '0, "arm of every target");
      foreach (targets[i]) begin
        int    target;
        string what;
        target = targets[i];
        what = $sformatf("target %0d locked shadow", target);
        target_words(target, words);
        foreach (words[k]) begin
          int unsigned addr;
          addr = target_addr(target, !active_bank[target], words[k]);
          refuse_write(addr, legal_value(target, words[k], mirror[addr]), what);
        end
        range_writes(target, !active_bank[target], what);
        check_target(target, what);
      end
      land_release(targets, at);
      foreach (targets[i]) check_target(targets[i], "after the release");
      t = at + Drain + 64'd8192;
    end
    time_base.count = '0;
    end_test("bank_refusals");
  endtask

  // Transfers that wait for a running check, by the gap after the ARM_CMD transfer
  task automatic waiting_access(input longint unsigned arm_commit, input int gap, input bit write,
                                input logic [15:0] addr, input logic [31:0] data,
                                output logic [31:0] rdata, output bit err, input string what);
    int              waits;
    longint unsigned commit;
    longint unsigned first;
    longint unsigned expected;
    idle(gap);
    apb(write, addr, data, 4'hf, rdata, err, waits, commit);
    first = arm_commit + 3 + 64'(gap);
    expected = first > arm_commit + CheckCycles ? first : arm_commit + CheckCycles;
    if (commit != expected) begin
      fail($sformatf("%s: committed %0d cycles after ARM_CMD with %0d wait cycles, expected %0d",
                     what, commit - arm_commit, waits, expected - arm_commit));
    end
  endtask

  task automatic cancel_now(input count_t at);
    longint unsigned commit;
    logic   [31:0]   rdata;
    bit              err;
    int              waits;
    wr(16'(addr_of("ARM_COUNT_LO")), at[31:0]);
    wr(16'(addr_of("ARM_COUNT_HI")), at[63:32]);
    apb(1'b1, 16'(addr_of("ARM_CMD")), 32'h2, 4'hf, rdata, err, waits, commit);
    check(16'(addr_of("ARM_RESULT")), 32'h10, "cancel");
  endtask

  task automatic test_check_waits();
    longint unsigned        arm_commit;
    logic            [31:0] rdata;
    bit                     err;
    int                     waits;
    longint unsigned        commit;
    int                     pulses;
    count_t                 t;
    count_t                 at;
    string                  what;
    begin_test("check_waits");
    ram_ready = 1'b1;
    time_base.locked = 1'b1;
    t = 64'd90_000_000;
    quiesce(t);
    time_base.count = t;
    at = expected_start(t);
    set_shadow_enable(0, 1'b0);
    if (NumStreams > 1) set_shadow_enable(1, 1'b0);

    for (int gap = 0; gap < 4; gap++) begin
      $display("control_%s: transfers %0d cycles after the ARM_CMD transfer", Config, gap);

      // ARM_RESULT read after a refused and after an accepted arm
      what = $sformatf("ARM_RESULT read %0d idle cycles after a refused arm", gap);
      arm_now(32'h1, t, arm_commit);
      waiting_access(arm_commit, gap, 1'b0, 16'(addr_of("ARM_RESULT")), '0, rdata, err, what);
      if (err || rdata !== 32'(ReasonPast)) fail($sformatf("%s: %h, PSLVERR %0d", what, rdata, err));
      what = $sformatf("ARM_RESULT read %0d idle cycles after an accepted arm", gap);
      arm_now(32'h1, at, arm_commit);
      waiting_access(arm_commit, gap, 1'b0, 16'(addr_of("ARM_RESULT")), '0, rdata, err, what);
      if (err || rdata !== '0) fail($sformatf("%s: %h, PSLVERR %0d", what, rdata, err));

      // A second ARM_CMD back to back with an accepted one names the same stream
      what = $sformatf("ARM_CMD %0d idle cycles after an arm of the same stream", gap);
      arm_now(32'h1, at, arm_commit);
      waiting_access(arm_commit, gap, 1'b1, 16'(addr_of("ARM_CMD")), 32'h1, rdata, err, what);
      if (err) fail($sformatf("%s: PSLVERR", what));
      check(16'(addr_of("ARM_RESULT")), 32'(ReasonBusy), what);
      check(16'(addr_of("ARM_PENDING")), 32'h1, what);

      // A cancel and a new arm of the same registers back to back, then a write to the target
      what = $sformatf("arm %0d idle cycles after the cancel of the same arm", gap);
      cancel_now(at);
      arm_now(32'h1, at, arm_commit);
      apb(1'b1, 16'(addr_of("ARM_CMD")), 32'h2, 4'hf, rdata, err, waits, arm_commit);
      waiting_access(arm_commit, gap, 1'b1, 16'(addr_of("ARM_CMD")), 32'h1, rdata, err, what);
      begin
        int unsigned epoch;
        longint unsigned write_commit;
        epoch = addr_of($sformatf("STREAM_EPOCH[0][%0d]", !active_bank[0]));
        apb(1'b1, 16'(epoch), 32'h77, 4'hf, rdata, err, waits, write_commit);
        if (!err || waits != 1) begin
          fail($sformatf("%s: write to the shadow 3 cycles later, PSLVERR %0d with %0d wait cycles",
                         what, err, waits));
        end
        if (!err) register_written(16'(epoch), 32'h77);
      end
      check(16'(addr_of("ARM_RESULT")), '0, what);
      check(16'(addr_of("ARM_PENDING")), 32'h1, what);

      // The first ARM_CMD after the result shows sees the arm at its count
      if (NumStreams > 1) begin
        what = "ARM_CMD of another stream at the count of an arm decided one cycle before";
        cancel_now(at);
        arm_now(32'h1, at, arm_commit);
        wr(16'(addr_of("ARM_TARGETS")), 32'h2);
        apb(1'b1, 16'(addr_of("ARM_CMD")), 32'h1, 4'hf, rdata, err, waits, commit);
        if (commit != arm_commit + 6 || waits != 1) begin
          fail($sformatf("test timing: %s committed %0d cycles after the first", what,
                         commit - arm_commit));
        end
        check(16'(addr_of("ARM_RESULT")), 32'(ReasonDuplicate), what);
        check(16'(addr_of("ARM_PENDING")), 32'h1, what);
      end
      cancel_now(at);
      wr(16'(addr_of("STATUS")), StatusArmReject);

      // RELOCK after an arm that keeps the stream stopped cancels it
      what = $sformatf("RELOCK %0d idle cycles after an arm of a stopped stream", gap);
      pulses = relock_pulses;
      arm_now(32'h1, at, arm_commit);
      waiting_access(arm_commit, gap, 1'b1, 16'(addr_of("RELOCK")), 32'h1, rdata, err, what);
      idle(2);
      if (err || relock_pulses != pulses + 1) begin
        fail($sformatf("%s: PSLVERR %0d, %0d relock pulses", what, err, relock_pulses - pulses));
      end
      check(16'(addr_of("ARM_RESULT")), 32'h10 | ReasonRelock, what);
      check(16'(addr_of("ARM_PENDING")), '0, what);
      wr(16'(addr_of("STATUS")), StatusArmReject);

      // RELOCK after a start is refused, after a refused start accepted
      what = $sformatf("RELOCK %0d idle cycles after a start", gap);
      set_shadow_enable(0, 1'b1);
      pulses = relock_pulses;
      arm_now(32'h1, at, arm_commit);
      waiting_access(arm_commit, gap, 1'b1, 16'(addr_of("RELOCK")), 32'h1, rdata, err, what);
      idle(2);
      if (!err || relock_pulses != pulses) begin
        fail($sformatf("%s: PSLVERR %0d, %0d relock pulses", what, err, relock_pulses - pulses));
      end
      check(16'(addr_of("ARM_RESULT")), '0, what);
      cancel_now(at);
      what = $sformatf("RELOCK %0d idle cycles after a refused start", gap);
      arm_now(32'h1, t, arm_commit);
      waiting_access(arm_commit, gap, 1'b1, 16'(addr_of("RELOCK")), 32'h1, rdata, err, what);
      idle(2);
      if (err || relock_pulses != pulses + 1) begin
        fail($sformatf("%s: PSLVERR %0d, %0d relock pulses", what, err, relock_pulses - pulses));
      end
      check(16'(addr_of("ARM_RESULT")), 32'(ReasonPast), what);
      set_shadow_enable(0, 1'b0);
      wr(16'(addr_of("STATUS")), StatusArmReject);

      // Registers, bank writes and table writes of another stream do not wait for the check
      if (NumStreams > 1) begin
        int unsigned epoch;
        what = $sformatf("transfers %0d idle cycles into a check", gap);
        epoch = addr_of($sformatf("STREAM_EPOCH[0][%0d]", !active_bank[0]));
        wr(16'(addr_of("TBL_SEL")), 32'h10);
        arm_now(32'h2, t, arm_commit);
        idle(gap);
        apb(1'b0, 16'(addr_of("NODE_ID")), '0, 4'h0, rdata, err, waits, commit);
        if (waits != 1 || err || rdata !== mirror[addr_of("NODE_ID")]) begin
          fail($sformatf("%s: NODE_ID read with %0d wait cycles", what, waits));
        end
        wr(16'(addr_of("STATUS")), StatusArmReject);
        arm_now(32'h2, t, arm_commit);
        idle(gap);
        apb(1'b1, 16'(epoch), 32'(gap + 1), 4'hf, rdata, err, waits, commit);
        if (waits != 1 || err) begin
          fail($sformatf("%s: bank write, PSLVERR %0d with %0d wait cycles", what, err, waits));
        end
        if (!err) register_written(16'(epoch), 32'(gap + 1));
        wr(16'(addr_of("STATUS")), StatusArmReject);
        arm_now(32'h2, t, arm_commit);
        idle(gap);
        apb(1'b1, 16'(addr_of("TBL_DATA")), 32'h1234_0000 | 32'(gap), 4'hf, rdata, err, waits,
            commit);
        if (waits != 1 || err) begin
          fail($sformatf("%s: table write, PSLVERR %0d with %0d wait cycles", what, err, waits));
        end
        idle(24);
        wr(16'(addr_of("STATUS")), StatusArmReject);
      end
    end
    check_target(0, "at the end");
    if (NumStreams > 1) check_target(1, "at the end");
    time_base.count = '0;
    end_test("check_waits");
  endtask

  // Counter and STATUS clears by write next to their events
  task automatic set_counter_event(input int kind, input bit on);
    unique case (kind)
      0: ingest_status.filled = on;
      1: stream_events[NumStreams-1] = on ? stream_events_t'(5'b10000) : '0;
      default: link_events[NumLinks-1].drop[0] = on;
    endcase
  endtask

  task automatic test_counter_clear_edge();
    string           names[3];
    logic   [31:0]   rdata;
    bit              err;
    int              waits;
    longint unsigned commit;
    longint unsigned arm_commit;
    int              kinds;
    begin_test("counter_clear_edge");
    ram_ready = 1'b1;
    names = '{"CNT_FILLED", $sformatf("CNT_CLAMP[%0d]", NumStreams - 1),
              $sformatf("CNT_LINK_DROP_CRC[%0d]", NumLinks - 1)};
    kinds = BeamEnable ? 3 : 2;
    for (int kind = 0; kind < kinds; kind++) begin
      int unsigned addr;
      addr = addr_of(names[kind]);
      $display("control_%s: clears of %s next to its event", Config, names[kind]);

      // One event in cycle commit + offset, after five earlier ones
      for (int offset = -2; offset <= 2; offset++) begin
        wr(16'(addr), '0);
        repeat (5) begin
          set_counter_event(kind, 1'b1);
          @(negedge clk);
          set_counter_event(kind, 1'b0);
          @(negedge clk);
        end
        fork
          begin
            idle(2);
            apb(1'b1, 16'(addr), $urandom(), 4'hf, rdata, err, waits, commit);
          end
          begin
            repeat (offset + 3) @(negedge clk);
            set_counter_event(kind, 1'b1);
            @(negedge clk);
            set_counter_event(kind, 1'b0);
          end
        join
        if (waits != 1) fail($sformatf("%s clear with %0d wait cycles", names[kind], waits));
        idle(3);
        check(16'(addr), offset >= 0 ? 32'h1 : 32'h0,
              $sformatf("%s with its event %0d cycles from the clear", names[kind], offset));
      end

      // An event held from before the clear until two cycles after it counts three
      wr(16'(addr), '0);
      fork
        apb(1'b1, 16'(addr), '0, 4'hf, rdata, err, waits, commit);
        begin
          set_counter_event(kind, 1'b1);
          repeat (4) @(negedge clk);
          set_counter_event(kind, 1'b0);
        end
      join
      idle(3);
      check(16'(addr), 32'h3, $sformatf("%s held across the clear", names[kind]));
      wr(16'(addr), '0);
    end

    // ARM_REJECT and STATUS.arm_reject cleared after a refused ARM_CMD, before and after its check
    time_base.locked = 1'b1;
    for (int gap = 0; gap < 6; gap += 5) begin
      for (int which = 0; which < 2; which++) begin
        string what;
        int unsigned addr;
        addr = which == 0 ? addr_of("CNT_ARM_REJECT") : addr_of("STATUS");
        what = $sformatf("%s cleared %0d cycles after a refused ARM_CMD", which == 0 ?
                         "ARM_REJECT" : "STATUS.arm_reject", 3 + gap);
        wr(16'(addr), which == 0 ? '0 : StatusArmReject);
        arm_now('0, time_base.count + 64'd8192, arm_commit);
        idle(gap);
        apb(1'b1, 16'(addr), which == 0 ? '0 : StatusArmReject, 4'hf, rdata, err, waits, commit);
        if (commit != arm_commit + 3 + 64'(gap)) fail($sformatf("test timing: %s", what));
        idle(4);
        rd(16'(addr), rdata);
        if (which == 1) rdata &= StatusArmReject;
        if (rdata !== (gap == 0 ? (which == 0 ? 32'h1 : StatusArmReject) : 32'h0)) begin
          fail($sformatf("%s: reads %h", what, rdata));
        end
      end
    end
    wr(16'(addr_of("CNT_ARM_REJECT")), '0);
    wr(16'(addr_of("STATUS")), StatusArmReject);
    end_test("counter_clear_edge");
  endtask

  // STATUS.arm_landed and the interrupt in the cycles around a release
  task automatic test_release_status();
    int              targets[$];
    int              released[$];
    timed_access_t   access;
    longint unsigned arm_commit;
    bit              err;
    count_t          t;
    count_t          at;
    begin_test("release_status");
    ram_ready = 1'b1;
    time_base.locked = 1'b1;
    t = 64'd70_000_000;
    quiesce(t);
    targets.push_back(0);
    if (BeamEnable) targets.push_back(MaxStreams + 5);
    foreach (targets[i]) begin
      for (int offset = 1; offset <= 7; offset++) begin
        string what;
        released.delete();
        released.push_back(targets[i]);
        time_base.count = t;
        at = expected_start(t);
        arm_now(target_bit(targets[i]), at, arm_commit);
        time_base.count = at;
        idle(8);
        time_base.count = at + Drain - 1;
        idle(8);
        wr(16'(addr_of("STATUS")), StatusArmLanded);

        // Read STATUS in k + offset, or watch the interrupt from k + 1 to k + 7
        if (offset <= 6) begin
          what = $sformatf("target %0d STATUS read at k + %0d of its release", targets[i], offset);
          access = '{1'b0, 16'(addr_of("STATUS")), '0, 1'b0,
                     offset >= 4 ? StatusArmLanded : '0, StatusArmLanded};
          step_time_and_access(at + Drain, offset, access, what, err);
        end else begin
          longint k;
          wr(16'(addr_of("IRQ_MASK")), StatusArmLanded);
          @(negedge clk);
          k = cycle + 1;
          while (cycle < k) @(negedge clk);
          time_base.count = at + Drain;
          for (int c = 1; c <= 7; c++) begin
            @(negedge clk);
            if (irq !== (c >= 5)) begin
              fail($sformatf("target %0d: irq %b in k + %0d of its release, expected %b",
                             targets[i], irq, c, c >= 5));
            end
          end
          wr(16'(addr_of("IRQ_MASK")), '0);
        end
        idle(8);
        mirror_release(targets[i]);
        check(16'(addr_of("STATUS")), StatusArmLanded, "after the release");
        wr(16'(addr_of("STATUS")), StatusArmLanded);
        t = at + Drain + 64'd4096;
      end
    end
    time_base.count = '0;
    end_test("release_status");
  endtask

  function automatic string bank_holder_name(bit shadow);
    return shadow ? "shadow" : "active bank";
  endfunction

  function automatic string arm_kind_name(bit start);
    return start ? "start" : "stopped arm";
  endfunction

  // A gain table write that waits for room in the buffer while its stream's arm is released.
  // The lock and running rules apply in its commit cycle, after the release.
  task automatic test_table_wait_release();
    int              streams[$];
    longint unsigned arm_commit;
    count_t          t;
    count_t          at;
    begin_test("table_wait_release");
    ram_ready = 1'b1;
    time_base.locked = 1'b1;
    t = 64'd100_000_000;
    quiesce(t);
    streams.push_back(0);
    for (int variant = 0; variant < 4; variant++) begin
      bit              start;
      bit              shadow_bank;
      bit              probe_bank;
      bit              expect_err;
      int unsigned     ctrl;
      int              logged;
      int              found;
      longint          k;
      logic   [31:0]   rdata;
      bit              err;
      int              waits;
      longint unsigned commit;
      string           what;

      // Arm a start or an arm that keeps the stream stopped, with the other gain bank
      start = variant[1];
      ctrl = addr_of($sformatf("STREAM_CTRL[0][%0d]", !active_bank[0]));
      shadow_bank = !mirror[addr_of($sformatf("STREAM_CTRL[0][%0d]", active_bank[0]))][8];
      probe_bank = variant[0] ? shadow_bank : !shadow_bank;
      expect_err = start && probe_bank == shadow_bank;
      what = $sformatf("write to the gain bank of the %s waiting across the release of a %s",
                       bank_holder_name(variant[0]), arm_kind_name(start));
      $display("control_%s: %s", Config, what);
      wr(16'(ctrl), 32'(start) | (32'(MaxLog2N) << 1) | (32'(shadow_bank) << 8));
      time_base.count = t;
      at = expected_start(t);
      arm_now(32'h1, at, arm_commit);
      check(16'(addr_of("ARM_RESULT")), '0, what);
      time_base.count = at;
      idle(8);
      time_base.count = at + Drain - 1;
      idle(8);

      // Fill the buffer with slow writes to stream 1, then write stream 0 across the release
      responder_min_delay = 50;
      responder_max_delay = 50;
      wr(16'(addr_of("TBL_SEL")), 32'h0 | (32'h2 << 4));
      wr(16'(addr_of("TBL_INDEX")), 32'd600);
      waits = 1;
      for (int w = 0; w < 8 && waits == 1; w++) begin
        apb(1'b1, 16'(addr_of("TBL_DATA")), 32'h0600_0000 + 32'(w), 4'hf, rdata, err, waits,
            commit);
        if (err) fail($sformatf("%s: write %0d to stream 1 refused", what, w));
      end
      if (waits == 1) fail($sformatf("%s: eight writes to stream 1 never filled the buffer", what));
      wr(16'(addr_of("TBL_SEL")), 32'h0 | (32'h1 << 4) | (32'(probe_bank) << 8));
      wr(16'(addr_of("TBL_INDEX")), 32'(700 + variant));
      logged = transaction_log.size();
      k = 0;
      fork
        apb(1'b1, 16'(addr_of("TBL_DATA")), 32'h0700_0000 + 32'(variant), 4'hf, rdata, err, waits,
            commit);
        begin
          idle(12);
          k = cycle;
          time_base.count = at + Drain;
        end
      join
      if (longint'(commit) - waits >= k || longint'(commit) < k + 4) begin
        fail($sformatf("test timing: %s, access from cycle %0d to %0d, release in k = %0d", what,
                       longint'(commit) - waits + 1, commit, k));
      end
      if (err != expect_err) fail($sformatf("%s: PSLVERR %0d, expected %0d", what, err, expect_err));
      idle(10 * 60);
      mirror_release(0);
      found = 0;
      for (int i = logged; i < transaction_log.size(); i++) begin
        if (transaction_log[i].streams == 4'h1) begin
          found++;
          if (!transaction_log[i].write || transaction_log[i].bank !== probe_bank
              || transaction_log[i].index !== 16'(700 + variant)
              || transaction_log[i].wdata !== 32'h0700_0000 + 32'(variant)) begin
            fail($sformatf("%s: table write with the wrong fields", what));
          end
        end
      end
      if (found != (err ? 0 : 1)) fail($sformatf("%s: %0d table writes to stream 0", what, found));
      check(16'(addr_of("TBL_INDEX")), 32'(700 + variant + (err ? 0 : 1)), what);
      responder_min_delay = 0;
      responder_max_delay = 6;
      wr(16'(addr_of("STATUS")), StatusArmLanded | StatusArmReject);
      t = at + Drain + 64'd8192;

      // Stop the stream after a start
      if (start) begin
        set_shadow_enable(0, 1'b0);
        time_base.count = t;
        at = expected_start(t);
        arm_now(32'h1, at, arm_commit);
        land_release(streams, at);
        t = at + Drain + 64'd8192;
      end
      check_target(0, what);
    end
    wr(16'(addr_of("TBL_SEL")), 32'h10);
    wr(16'(addr_of("TBL_INDEX")), '0);
    time_base.count = '0;
    end_test("table_wait_release");
  endtask

  // Shadow writes and ARM_PENDING reads right after a cancel and after a relock that cancels
  task automatic test_cancel_window();
    int     targets[$];
    count_t t;
    count_t at;
    begin_test("cancel_window");
    ram_ready = 1'b1;
    time_base.locked = 1'b1;
    t = 64'd110_000_000;
    quiesce(t);
    time_base.count = t;
    at = expected_start(t);
    targets.push_back(NumStreams - 1);
    if (BeamEnable) targets.push_back(MaxStreams + 3);
    foreach (targets[i]) begin
      int target;
      int words[$];
      target = targets[i];
      target_words(target, words);
      $display("control_%s: cancel window, target %0d", Config, target);
      for (int probe = 0; probe < 8; probe++) begin
        int                     gap;
        int                     offset;
        int unsigned            addr;
        logic            [31:0] data;
        logic            [31:0] rdata;
        bit                     err;
        bit                     write;
        int                     waits;
        longint unsigned        arm_commit;
        longint unsigned        commit;
        string                  what;

        // Cancel an accepted arm, then write the shadow or read ARM_PENDING offset cycles later
        gap = probe % 4;
        offset = 3 + gap;
        write = probe < 4;
        what = $sformatf("target %0d, %s %0d cycles after a cancel", target,
                         write ? string'("shadow write") : string'("ARM_PENDING read"), offset);
        addr = target_addr(target, !active_bank[target], words[probe % words.size()]);
        data = legal_value(target, words[probe % words.size()], mirror[addr]);
        arm_now(target_bit(target), at, arm_commit);
        check(16'(addr_of("ARM_RESULT")), '0, what);
        apb(1'b1, 16'(addr_of("ARM_CMD")), 32'h2, 4'hf, rdata, err, waits, arm_commit);
        if (write) begin
          apb_at(longint'(arm_commit) + offset, 1'b1, 16'(addr), data, rdata, err, waits, commit);
          if (err != (offset <= 4)) begin
            fail($sformatf("%s: PSLVERR %0d, expected %0d", what, err, offset <= 4));
          end
          if (!err) register_written(16'(addr), data);
        end else begin
          apb_at(longint'(arm_commit) + offset, 1'b0, 16'(addr_of("ARM_PENDING")), '0, rdata, err,
                 waits, commit);
          if (rdata !== (offset <= 4 ? target_bit(target) : 32'h0)) begin
            fail($sformatf("%s: read %h", what, rdata));
          end
        end
        if (commit != arm_commit + 64'(offset) || waits != 1) begin
          fail($sformatf("%s: committed %0d cycles after the cancel with %0d wait cycles", what,
                         commit - arm_commit, waits));
        end
        check(16'(addr_of("ARM_RESULT")), 32'h10, what);
        check(16'(addr_of("ARM_PENDING")), '0, what);
        check_target(target, what);
      end

      // A relock that cancels the arm frees the shadow for the next transfer
      begin
        int unsigned            addr;
        logic            [31:0] data;
        logic            [31:0] rdata;
        bit                     err;
        int                     waits;
        longint unsigned        arm_commit;
        longint unsigned        commit;
        string                  what;
        what = $sformatf("target %0d, shadow write 3 cycles after a relock that cancels", target);
        addr = target_addr(target, !active_bank[target], words[0]);
        data = legal_value(target, words[0], mirror[addr]);
        arm_now(target_bit(target), at, arm_commit);
        check(16'(addr_of("ARM_RESULT")), '0, what);
        apb(1'b1, 16'(addr_of("RELOCK")), 32'h1, 4'hf, rdata, err, waits, arm_commit);
        if (err) fail($sformatf("%s: RELOCK refused", what));
        apb(1'b1, 16'(addr), data, 4'hf, rdata, err, waits, commit);
        if (commit != arm_commit + 3 || waits != 1) fail($sformatf("test timing: %s", what));
        if (err) fail($sformatf("%s: PSLVERR", what));
        else register_written(16'(addr), data);
        check(16'(addr_of("ARM_RESULT")), 32'h10 | ReasonRelock, what);
        check_target(target, what);
        wr(16'(addr_of("STATUS")), StatusArmReject);
      end
    end
    time_base.count = '0;
    end_test("cancel_window");
  endtask
