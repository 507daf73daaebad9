// Commit engine test cases

// Table words written by the table port, by table, stream, bank and index
logic [31:0] table_mem[longint];

function automatic longint table_key(tbl_req_t req);
  int stream;
  stream = 0;
  for (int s = 0; s < MaxStreams; s++) begin
    if (req.streams[s]) stream = s;
  end
  return (longint'(req.table_id) << 40) | (longint'(stream) << 32) | (longint'(req.bank) << 24) |
      longint'(req.index);
endfunction

always @(negedge clk) begin
  if (rst_n && tbl_req.req && !responder_mute && tbl_req.write) begin
    table_mem[table_key(tbl_req)] = tbl_req.wdata;
  end
end

// Registers after reset, bank write rules and lengths
task automatic test_bank_rules();
  logic [31:0] data;
  begin_test("bank_rules");
  check_registers("after reset");
  check(RegArmResult, 32'h0, "ARM_RESULT after reset");
  for (int s = 0; s < NumStreams; s++) begin
    check(stream_status(s), 32'h0, "STREAM_STATUS after reset");
    wr(stream_reg(s, 0, 4), 32'h1, 1'b1);
    wr(stream_reg(s, 0, 0), stream_ctrl(1, MaxLog2N, 0, 0), 1'b1);
    wr(stream_reg(s, 1, 4), 32'h10 + 32'(s));
    check(stream_reg(s, 1, 4), 32'h10 + 32'(s), "shadow EPOCH");
  end

  // Refuse the windows of streams the build leaves out
  for (int s = NumStreams; s < MaxStreams; s++) begin
    rd(stream_status(s), data, 1'b1);
    rd(stream_reg(s, 1, 0), data, 1'b1);
    wr(stream_reg(s, 1, 0), stream_ctrl(0, 8, 0, 0), 1'b1);
    wr(stream_reg(s, 1, 4), 32'h10 + 32'(s), 1'b1);
  end
  write_ctrl(0, stream_ctrl(0, 7, 0, 0), 1'b1);
  write_ctrl(0, stream_ctrl(0, MaxLog2N + 1, 0, 0), 1'b1);
  write_ctrl(0, stream_ctrl(0, 8, 0, 0));
  check(stream_reg(0, 1, 0), stream_ctrl(0, 8, 0, 0), "shadow CTRL at log2n 8");
  write_ctrl(0, stream_ctrl(0, MaxLog2N, 0, 0));
  if (BeamEnable) begin
    int limit;

    // Check the limit min(15,000, 16 SkewRows - 2,740, 6 Nmax - 2,228)
    limit = 16 * SkewRows - 2740;
    if (limit > 15000) limit = 15000;
    if (limit > 6 * (1 << MaxLog2N) - 2228) limit = 6 * (1 << MaxLog2N) - 2228;
    $display("  delay limit %0d at Nmax %0d and %0d skew rows", limit, 1 << MaxLog2N, SkewRows);
    check(beam_reg(0, 0, 12), 32'(limit < 12000 ? limit : 12000), "DEADLINE reset");
    check(beam_reg(9, 1, 12), 32'(limit < 12000 ? limit : 12000), "DEADLINE reset");
    wr(beam_reg(2, 1, 12), 32'(limit + 1), 1'b1);
    wr(beam_reg(2, 1, 12), 32'(limit));
    check(beam_reg(2, 1, 12), 32'(limit), "DEADLINE at the limit");
    wr(beam_reg(2, 1, 8), 32'(limit + 1), 1'b1);
    wr(beam_reg(2, 1, 8), 32'(limit));
    check(beam_reg(2, 1, 8), 32'(limit), "LAUNCH_DELAY at the limit");
    wr(beam_reg(2, 0, 12), 32'd100, 1'b1);
    wr(beam_reg(3, 0, 0), 32'h1, 1'b1);
  end else begin
    // Refuse the beam windows, which the build leaves out
    rd(beam_reg(0, 0, 12), data, 1'b1);
    rd(beam_reg(9, 1, 0), data, 1'b1);
    wr(beam_reg(0, 1, 12), 32'd100, 1'b1);
    wr(beam_reg(9, 1, 0), 32'h1, 1'b1);
  end
  wr(16'h000C, 32'h0100_0001, 1'b1);
  wr(16'h000C, 32'h0100_0031, 1'b1);
  wr(16'h000C, 32'h0100_0002);
  check(16'h000C, 32'h0100_0002, "INGEST_CFG at playout 2");
  wr(16'h000C, 32'h0100_0020);
  check(16'h0030, 32'h0000_000F, "RING_CFG reset");
  wr(16'h0030, 32'h0000_0007);
  check(16'h0030, 32'h0000_0007, "RING_CFG");
  wr(RegArmCmd, 32'h3, 1'b1);
  end_test("bank_rules");
endtask

// Every reason code of an arm and a cancel
task automatic test_reasons();
  longint unsigned c_frame;
  begin_test("reasons");
  arm('0, next_frame(0, 8192), ReasonTargets);
  if (NumStreams < MaxStreams) begin
    arm(stream_target(NumStreams), next_frame(0, 8192), ReasonTargets);
  end
  if (!BeamEnable) begin
    arm(beam_target(0), next_frame(0, 8192), ReasonTargets);
    arm(beam_target(9) | stream_target(0), next_frame(0, 8192), ReasonTargets);
  end
  time_base.locked = 1'b0;
  arm(stream_target(0), next_frame(0, 8192), ReasonUnlocked);
  time_base.locked = 1'b1;
  arm(stream_target(0), (time_base.count + Guard) & ~64'(511), ReasonPast);
  arm(stream_target(0), time_base.count - 8192, ReasonPast);

  // Hold the time base so that C = T + 1,024 exactly is refused
  run_time = 1'b0;
  time_base.count = next_frame(0, 8192) - Guard;
  idle(2);
  arm(stream_target(0), time_base.count + Guard, ReasonPast);
  time_base.count = time_base.count - 1;
  idle(2);
  arm(stream_target(0), time_base.count + Guard + 1, ReasonOk);
  c_frame = time_base.count + Guard + 1;
  run_time = 1'b1;
  cancel(c_frame, ReasonOk);

  c_frame = next_frame(4096, 8192);
  arm(stream_target(0), c_frame, ReasonOk);
  arm(stream_target(0) | stream_target(1), c_frame + 8192, ReasonBusy);
  arm(stream_target(1), c_frame, ReasonDuplicate);
  if (BeamEnable) begin
    arm(beam_target(4), c_frame + 512, ReasonBeamAlign);
    arm(beam_target(4) | stream_target(1), c_frame + 4096, ReasonBeamAlign);
  end else begin
    // A missing beam outranks the busy and alignment rules
    arm(beam_target(4) | stream_target(0), c_frame + 8192, ReasonTargets);
    arm(beam_target(4) | stream_target(1), c_frame + 4096, ReasonTargets);
  end
  arm(stream_target(1), c_frame + 512, ReasonStreamAlign);
  write_ctrl(1, stream_ctrl(0, 9, 0, 0));
  arm(stream_target(1), c_frame + 512, ReasonStreamAlign);
  write_ctrl(1, stream_ctrl(0, MaxLog2N, 0, 0));
  cancel(c_frame + 512, ReasonNoArm);
  cancel(c_frame, ReasonOk);
  idle(6);
  check_registers("after the cancel");
  cancel(c_frame, ReasonNoArm);
  arm(stream_target(1), c_frame, ReasonOk);
  cancel(c_frame, ReasonOk);
  idle(6);
  check_registers("after the second cancel");
  end_test("reasons");
endtask

// Start by an arm, a gain-only arm mid-segment, a load arm and a stop, with the model evaluator
task automatic test_landings();
  longint unsigned c_start;
  longint unsigned c_gain;
  longint unsigned c_load;
  longint unsigned c_stop;
  logic [31:0] status;
  int bad;
  int compared;
  begin_test("landings");
  delay_by_start.delete();
  wr(stream_reg(0, 1, 16'h10), 32'd1000);
  wr(stream_reg(0, 1, 16'h18), 32'(5 << 15));
  write_ctrl(0, stream_ctrl(1, MaxLog2N, 1, 0));
  c_start = next_frame(0, 8192);
  arm(stream_target(0), c_start, ReasonOk);
  check(stream_status(0), 32'h12, "STREAM_STATUS start pending");
  check_registers("start pending");
  wr(stream_reg(0, 1, 0), stream_ctrl(1, MaxLog2N, 1, 0), 1'b1);
  while (time_base.count < c_start + 16) @(negedge clk);
  check(stream_status(0), 32'h22, "STREAM_STATUS start draining");
  check_registers("start draining");
  wr(RegStatus, StatusLanded);
  wait_released();
  check(stream_status(0), 32'h9, "STREAM_STATUS running in bank 1");
  check_registers("after the start");
  check(stream_reg(0, 0, 0), stream_ctrl(1, MaxLog2N, 0, 0), "released bank is a copy without the load");
  check(stream_reg(0, 0, 16'h10), 32'd1000, "released bank keeps the segment");
  rd(RegStatus, status);
  if ((status & StatusLanded) == 0) fail("STATUS.arm_landed is clear after the release");

  // Gain-only arm in the middle of the segment
  write_ctrl(0, stream_ctrl(1, MaxLog2N, 0, 1));
  c_gain = next_frame(0, 8192);
  arm(stream_target(0), c_gain, ReasonOk);
  wait_released();

  // Load arm with a new segment
  wr(stream_reg(0, !model[0].active, 16'h10), 32'd3000);
  write_ctrl(0, stream_ctrl(1, MaxLog2N, 1, 1));
  c_load = next_frame(0, 8192);
  arm(stream_target(0), c_load, ReasonOk);
  wait_released();

  // Stop
  write_ctrl(0, stream_ctrl(0, MaxLog2N, 0, 1));
  c_stop = next_frame(0, 8192);
  arm(stream_target(0), c_stop, ReasonOk);
  check(stream_status(0), 32'h15 | (32'(model[0].active) << 3), "STREAM_STATUS stop pending");
  wait_released();
  check(stream_status(0), 32'h0, "STREAM_STATUS stopped in bank 0");

  // Compare every recorded step with the segments
  bad = 0;
  compared = 0;
  foreach (delay_by_start[start]) begin
    longint expected;
    if (start >= c_start && start < c_load) begin
      expected = 2000 + 5 * longint'((start - c_start) / 64);
    end else if (start >= c_load && start < c_stop) begin
      expected = 6000 + 5 * longint'((start - c_load) / 64);
    end else begin
      continue;
    end
    compared++;
    if (delay_by_start[start] != expected) begin
      bad++;
      if (bad <= 5) begin
        fail($sformatf("step %0d: delay %0d, expected %0d", start, delay_by_start[start], expected));
      end
    end
  end
  if (compared < int'((c_stop - c_start) / 64) - 4) begin
    fail($sformatf("only %0d model steps were recorded", compared));
  end
  $display("  %0d model steps compared across the gain-only and load arms, %0d mismatches", compared,
           bad);
  end_test("landings");
endtask

// Locks from the check until the copy, and the release cycle
task automatic test_lock();
  longint unsigned c_arm;
  longint unsigned release_cycle;
  logic [31:0] rdata;
  bit err;
  int waits;
  longint unsigned commit;
  int armed;
  int stopped;
  logic [31:0] armed_mask;
  logic [31:0] stopped_mask;
  begin_test("lock");

  // Use streams 2 and 3, or streams 1 and 0 in a two-stream build, where stream 0 already
  // selects gain bank 1 from the landings
  armed = NumStreams > 3 ? 2 : 1;
  stopped = NumStreams > 3 ? 3 : 0;
  armed_mask = 32'h1 << (4 + armed);
  stopped_mask = 32'h1 << (4 + stopped);
  write_ctrl(armed, stream_ctrl(1, MaxLog2N, 1, 1));
  c_arm = next_frame(0, 8192);
  arm(stream_target(armed), c_arm, ReasonOk);
  write_ctrl(armed, stream_ctrl(1, MaxLog2N, 0, 1), 1'b1);
  wr(stream_reg(armed, !model[armed].active, 4), 32'h55, 1'b1);
  write_ctrl(stopped, stream_ctrl(0, MaxLog2N, 0, 0));
  wr(RegTblSel, 32'h0 | armed_mask | (32'h1 << 8));
  wr(RegTblIndex, 32'h0);
  wr(RegTblData, 32'h1234, 1'b1);
  wr(RegTblSel, 32'h0 | armed_mask);
  wr(RegTblData, 32'h1234, 1'b1);
  wr(RegTblSel, 32'h2 | armed_mask);
  wr(RegTblData, 32'h1234, 1'b1);
  wr(RegTblSel, 32'h1 | armed_mask);
  wr(RegTblData, 32'h1234, 1'b1);
  wr(RegTblSel, 32'h1 | stopped_mask);
  wr(RegTblData, 32'h1234);

  // Time a shadow write to commit in the release cycle, then one after it
  while (time_base.count + 8 < c_arm + Drain) @(negedge clk);
  wr(stream_reg(armed, !model[armed].active, 4), 32'h56, 1'b1);
  release_cycle = cycle + (c_arm + Drain - time_base.count) + 4;
  while (cycle + 2 < release_cycle) @(negedge clk);
  apb(1'b1, stream_reg(armed, !model[armed].active, 4), 32'h57, 4'hf, rdata, err, waits, commit);
  if (commit != release_cycle - 1) begin
    fail($sformatf("test timing: the write committed in cycle %0d, the copy is made in %0d", commit,
                   release_cycle - 1));
  end
  if (!err) fail("a shadow write in the release cycle was accepted");
  if (model[armed].armed) fail("the model did not release in the predicted cycle");
  wr(stream_reg(armed, !model[armed].active, 4), 32'h58);
  check(stream_reg(armed, !model[armed].active, 4), 32'h58, "shadow EPOCH after the release");
  end_test("lock");
endtask

// An arm checked while other writes commit
task automatic arm_then_write(input logic [NumTargets-1:0] targets, input longint unsigned count,
                              input logic [15:0] addr, input logic [31:0] data, input bit expect_err);
  longint unsigned arm_commit;
  longint unsigned write_commit;
  logic [31:0] rdata;
  bit err;
  int waits;
  wr(RegArmTargets, target_word(targets));
  wr(RegArmCountLo, count[31:0]);
  wr(RegArmCountHi, count[63:32]);
  apb(1'b1, RegArmCmd, 32'h1, 4'hf, rdata, err, waits, arm_commit);
  if (expected_reason(1'b0, targets, count, t_at(arm_commit)) != ReasonOk) begin
    fail("test setup: the arm under check would be refused");
  end
  scheduled.push_back('{cycle: arm_commit + 5, kind: KindArm, targets: targets, count: count});
  apb(1'b1, addr, data, 4'hf, rdata, err, waits, write_commit);
  if (write_commit > arm_commit + 4) fail("test timing: the write missed the check");
  if (err != expect_err) begin
    fail($sformatf("write to %h %0d cycles into a check: PSLVERR %0d, expected %0d", addr,
                   write_commit - arm_commit, err, expect_err));
  end
  check(RegArmResult, 32'h0, "ARM_RESULT");
endtask

task automatic test_same_cycle();
  longint unsigned c_arm;
  int last;
  int beam;
  begin_test("same_cycle");
  last = NumStreams - 1;
  write_ctrl(last, stream_ctrl(1, MaxLog2N, 1, 0));
  c_arm = next_frame(0, 8192);
  arm_then_write(stream_target(last), c_arm, stream_reg(last, !model[last].active, 0),
                 stream_ctrl(1, 9, 1, 0), 1'b1);
  check(stream_reg(last, !model[last].active, 0), stream_ctrl(1, MaxLog2N, 1, 0),
        "shadow CTRL kept through the check");
  write_ctrl(0, stream_ctrl(0, MaxLog2N, 0, 0));

  // Write stream 1 while stream 0 is checked, or beam 0 where stream 1 is the one armed
  if (NumStreams > 2) begin
    arm_then_write(stream_target(0), c_arm + 8192, stream_reg(1, !model[1].active, 4), 32'h77,
                   1'b0);
    check(stream_reg(1, !model[1].active, 4), 32'h77, "another target's shadow written in a check");

    // A refused arm unlocks its targets when the check ends
    arm(stream_target(1), c_arm + 512, ReasonStreamAlign);
    wr(stream_reg(1, !model[1].active, 4), 32'h78);
  end else begin
    beam = MaxStreams;
    arm_then_write(stream_target(0), c_arm + 8192, beam_reg(0, !model[beam].active, 4), 32'h77,
                   1'b0);
    check(beam_reg(0, !model[beam].active, 4), 32'h77, "another target's shadow written in a check");
    arm(beam_target(0), c_arm + 512, ReasonBeamAlign);
    wr(beam_reg(0, !model[beam].active, 4), 32'h78);
  end
  wait_released();
  end_test("same_cycle");
endtask

// A cancel racing its own landing
task automatic test_cancel_race();
  longint unsigned c_a;
  longint unsigned c_b;
  int first;
  int second;
  begin_test("cancel_race");
  first = NumStreams > 3 ? 1 : 0;
  second = NumStreams - 1;
  write_ctrl(first, stream_ctrl(0, MaxLog2N, 0, 1));
  write_ctrl(second, stream_ctrl(0, MaxLog2N, 0, 1));
  c_a = next_frame(0, 8192);
  c_b = c_a + 8192;
  arm(stream_target(first), c_a, ReasonOk);
  arm(stream_target(second), c_b, ReasonOk);
  run_time = 1'b0;
  time_base.count = c_a - Margin - 1;
  idle(8);
  cancel(c_a, ReasonOk);
  time_base.count = c_b - Margin;
  idle(8);
  cancel(c_b, ReasonTooLate);
  run_time = 1'b1;
  idle(2 * Margin);
  cancel(c_b, ReasonTooLate);
  check_registers("while the refused cancel lands");
  wait_released();
  check_registers("after the landing");
  end_test("cancel_race");
endtask

// Beam arms stay on 8,192 while a stream's length changes
task automatic test_beam_length();
  longint unsigned c_len;
  longint unsigned c_beam;
  begin_test("beam_length");
  write_ctrl(1, stream_ctrl(0, 8, 0, 0));
  c_len = next_frame(0, 8192);
  arm(stream_target(1), c_len, ReasonOk);
  wait_released();
  write_ctrl(1, stream_ctrl(0, 9, 0, 0));
  arm(stream_target(1), next_frame(0, 512) + 256, ReasonStreamAlign);
  arm(stream_target(1), next_frame(0, 8192) + 512, ReasonOk);
  wait_released();
  if (BeamEnable) begin
    write_ctrl(MaxStreams + 5, 32'h1);
    arm(beam_target(5), next_frame(0, 8192) + 512, ReasonBeamAlign);
    c_beam = next_frame(16384, 8192);
    arm(beam_target(5), c_beam, ReasonOk);
    write_ctrl(1, stream_ctrl(0, MaxLog2N, 0, 0));
    arm(stream_target(1), c_beam - 8192 + 512, ReasonStreamAlign);
    arm(stream_target(1), c_beam - 8192, ReasonOk);
    if (beam_sw[5].at % 8192 != 0) fail("the beam arm moved off its boundary");
    check_registers("beam and length arms pending");
    wait_released();
  end else begin
    // Refuse beam arms, which the build leaves out, on a boundary of every length
    arm(beam_target(5), next_frame(16384, 8192), ReasonTargets);
    arm(beam_target(5) | stream_target(1), next_frame(16384, 8192), ReasonTargets);
    write_ctrl(1, stream_ctrl(0, MaxLog2N, 0, 0));
    arm(stream_target(1), next_frame(0, 8192), ReasonOk);
    wait_released();
  end
  end_test("beam_length");
endtask

// Relock rules and the arms it cancels
task automatic test_relock();
  longint unsigned c_arm;
  logic [31:0] rdata;
  bit err;
  int waits;
  longint unsigned commit;
  logic [NumTargets-1:0] running;
  int last;
  begin_test("relock");
  last = NumStreams - 1;

  // Stop every running stream in one arm
  running = '0;
  for (int s = 0; s < NumStreams; s++) begin
    if (ctrl_mirror[s][model[s].active][0]) begin
      running[s] = 1'b1;
      write_ctrl(s, ctrl_mirror[s][model[s].active] & ~32'h1);
    end
  end
  if (running != '0) begin
    arm(running, next_frame(0, 8192), ReasonOk);
    wr(RegRelock, 32'h1, 1'b1);
    wait_released();
  end
  write_ctrl(0, stream_ctrl(1, MaxLog2N, 1, 0));
  c_arm = next_frame(0, 8192);
  arm(stream_target(0), c_arm, ReasonOk);
  wr(RegRelock, 32'h1, 1'b1);
  wait_released();
  wr(RegRelock, 32'h1, 1'b1);
  write_ctrl(0, stream_ctrl(0, MaxLog2N, 0, 0));
  c_arm = next_frame(0, 8192);
  arm(stream_target(0), c_arm, ReasonOk);
  while (time_base.count < c_arm + 8) @(negedge clk);
  wr(RegRelock, 32'h1, 1'b1);
  wait_released();

  // Cancel arms that keep every stream stopped
  write_ctrl(last, stream_ctrl(0, 9, 0, 0));
  c_arm = next_frame(0, 8192);
  arm(stream_target(last), c_arm, ReasonOk);
  if (BeamEnable) begin
    arm(beam_target(7), c_arm + 8192, ReasonOk);
  end
  wr(RegStatus, StatusReject);
  apb(1'b1, RegRelock, 32'h1, 4'hf, rdata, err, waits, commit);
  if (err) fail("a relock with only idle arms was refused");
  scheduled.push_back('{cycle: commit + 2, kind: KindRelock, targets: '0, count: 0});
  idle(4);
  check_registers("after the relock");
  check(RegArmResult, 32'h10 | ReasonRelock, "ARM_RESULT after the relock");
  rd(RegStatus, rdata);
  if ((rdata & StatusReject) == 0) fail("STATUS.arm_reject clear after a relock cancel");

  // Nothing left to cancel
  wr(RegRelock, 32'h1);
  idle(4);
  check(RegArmResult, 32'h10 | ReasonRelock, "ARM_RESULT after an empty relock");
  end_test("relock");
endtask

// Posted table writes, table 1, time-outs and reads
task automatic test_table();
  longint unsigned started;
  logic [31:0] rdata;
  logic [31:0] status;
  bit err;
  int waits;
  longint unsigned commit;
  begin_test("table");
  wr(RegTblSel, 32'h0 | (32'h1 << 4));
  wr(RegTblIndex, 32'h10);
  started = cycle;
  for (int k = 0; k < 16; k++) begin
    wr(RegTblData, 32'h100 + 32'(k));
  end
  $display("  16 posted gain writes took %0d cycles", cycle - started);
  if (cycle - started > 16 * 4 + 8) fail("posted writes were slower than one transfer per word");
  idle(20);
  wr(RegTblIndex, 32'h10);
  for (int k = 0; k < 16; k++) begin
    if (table_mem[(longint'(0) << 40) | longint'(16 + k)] !== 32'h100 + 32'(k)) begin
      fail($sformatf("gain word %0d not written", k));
    end
  end
  check(RegTblIndex, 32'h10, "TBL_INDEX");

  // Refuse masks that name a stream the build leaves out, alone or with stream 0
  if (NumStreams < MaxStreams) begin
    wr(RegTblIndex, 32'h30);
    wr(RegTblSel, 32'h0 | (32'h1 << (4 + NumStreams)));
    wr(RegTblData, 32'h1, 1'b1);
    rd(RegTblData, rdata, 1'b1);
    wr(RegTblSel, 32'h0 | (32'h1 << 4) | (32'h1 << (4 + NumStreams)));
    wr(RegTblData, 32'h1, 1'b1);
    rd(RegTblData, rdata, 1'b1);
    idle(20);
    check(RegTblIndex, 32'h30, "TBL_INDEX after refused masks");
    if (table_mem.exists(longint'(16'h30))) fail("a refused mask wrote gain word 0x30 of stream 0");
  end
  wr(RegTblSel, 32'h1 | (32'h3 << 4));
  wr(RegTblIndex, 32'd24575);
  wr(RegTblData, 32'h0000_8001);
  check(RegTblIndex, 32'd24576, "TBL_INDEX after the last coefficient");
  wr(RegTblData, 32'h1, 1'b1);
  wr(RegTblSel, 32'h3 | (32'h1 << 4));
  wr(RegTblIndex, 32'd0);
  wr(RegTblData, 32'h1, 1'b1);

  // Unanswered requests end after 64 cycles
  responder_mute = 1'b1;
  wr(RegStatus, 32'h800);
  wr(RegTblSel, 32'h2 | (32'h1 << 4));
  wr(RegTblIndex, 32'd5);
  wr(RegTblData, 32'h22);
  started = cycle;
  apb(1'b0, RegTblData, '0, 4'h0, rdata, err, waits, commit);
  if (!err) fail("an unanswered table read did not return PSLVERR");
  if (cycle - started < 2 * 64 || cycle - started > 2 * 64 + 16) begin
    fail($sformatf("an unanswered write and read took %0d cycles", cycle - started));
  end
  check(RegTblIndex, 32'd6, "TBL_INDEX after a timed-out read");
  rd(RegStatus, status);
  if ((status & 32'h800) == 0) fail("STATUS.table_timeout clear after a dropped write");
  responder_mute = 1'b0;
  end_test("table");
endtask

// Core reset with arms pending and draining
task automatic test_reset_pending();
  longint unsigned c_arm;
  int last;
  begin_test("reset_pending");
  last = NumStreams - 1;
  write_ctrl(last, stream_ctrl(1, MaxLog2N, 1, 0));
  c_arm = next_frame(0, 8192);
  arm(stream_target(last), c_arm, ReasonOk);
  if (BeamEnable) begin
    write_ctrl(MaxStreams + 1, 32'h2);
    arm(beam_target(1), c_arm + 8192, ReasonOk);
  end
  while (time_base.count < c_arm + 100) @(negedge clk);
  check_registers("before the reset");
  monitor_on = 1'b0;
  rst_n = 1'b0;
  idle(3);
  rst_n = 1'b1;
  reset_model();
  monitor_on = 1'b1;
  check(RegArmPending, 32'h0, "ARM_PENDING in the first access after reset");
  check_registers("after the reset");
  check(stream_reg(last, 1, 0), stream_ctrl(0, MaxLog2N, 0, 0), "shadow CTRL after reset");
  check(stream_status(last), 32'h0, "STREAM_STATUS after reset");
  arm(stream_target(last), next_frame(0, 8192), ReasonOk);
  wait_released();
  end_test("reset_pending");
endtask

// Expected switch state of stream 0 once the held time base has passed every compare stage
task automatic expect_switch(input string what, input int phase, input int active);
  logic [31:0] word;
  logic [31:0] banks;
  word = target_word(stream_target(0));
  idle(8);
  check(RegArmPending, phase == 1 ? word : 32'h0, {what, " ARM_PENDING"});
  check(RegArmDraining, phase == 2 ? word : 32'h0, {what, " ARM_DRAINING"});
  rd(RegActiveBanks, banks);
  if (banks[0] != active[0])
    fail($sformatf("%s: stream 0 active bank %0d, expected %0d", what, banks[0], active));
  check(stream_status(0), (32'(active) << 3) | (32'(phase) << 4), {what, " STREAM_STATUS"});
  check_registers(what);
endtask

// A length arm at every N lands exactly at its count C and is released exactly at C + 8 Nmax
task automatic test_landing_counts();
  int lengths[$];
  int carry_release;
  int carry_landing;
  longint unsigned base;
  longint unsigned align;
  longint unsigned c_arm;
  logic [31:0] status;
  int active;
  begin_test("landing_counts");

  // Go to 256 points, stay there, double up to the largest length, and stay there twice more
  lengths.push_back(8);
  for (int log2n = 8; log2n <= int'(MaxLog2N); log2n++) lengths.push_back(log2n);
  carry_release = lengths.size();
  lengths.push_back(MaxLog2N);
  carry_landing = lengths.size();
  lengths.push_back(MaxLog2N);
  run_time = 1'b0;
  foreach (lengths[step]) begin
    int old_log2n;
    active = model[0].active;
    old_log2n = int'(ctrl_mirror[0][active][4:1]);
    align = 512;
    if ((64'(1) << old_log2n) > align) align = 64'(1) << old_log2n;
    if ((64'(1) << lengths[step]) > align) align = 64'(1) << lengths[step];

    // Land on an odd multiple of the frame, and in the last two arms release or land on a
    // 2^32 boundary, where the two halves of the compares carry
    base  = time_base.count + 4 * Guard;
    c_arm = (base / align + 1) * align;
    if ((c_arm / align) % 2 == 0) c_arm += align;
    if (step == carry_release) c_arm = ((((base + Drain) >> 32) + 1) << 32) - Drain;
    if (step == carry_landing) c_arm = ((base >> 32) + 1) << 32;
    $display("  %0d to %0d points, C %0h", 1 << old_log2n, 1 << lengths[step], c_arm);

    // Arm from 2,048 samples before C
    time_base.count = c_arm - 2 * Guard;
    idle(8);
    write_ctrl(0, stream_ctrl(0, lengths[step], 0, 0));
    wr(stream_reg(0, !active, 4), 32'h100 + 32'(step));
    arm(stream_target(0), c_arm, ReasonOk);

    // Landing: pending at C - 1, draining at C
    time_base.count = c_arm - 1;
    expect_switch("one count before C", 1, active);
    time_base.count = c_arm;
    expect_switch("at C", 2, active);

    // Release: draining at C + 8 Nmax - 1, released with STATUS.arm_landed at C + 8 Nmax
    wr(RegStatus, StatusLanded);
    time_base.count = c_arm + Drain - 1;
    expect_switch("one count before the release", 2, active);
    rd(RegStatus, status);
    if ((status & StatusLanded) != 0) fail("STATUS.arm_landed set before the release");
    time_base.count = c_arm + Drain;
    expect_switch("at the release", 0, !active);
    rd(RegStatus, status);
    if ((status & StatusLanded) == 0) fail("STATUS.arm_landed clear after the release");
    if (stream_sw[0].cur.log2n != 4'(lengths[step])) begin
      fail(
          $sformatf(
          "active length %0d after the release, expected %0d", stream_sw[0].cur.log2n, lengths[step]
          ));
    end
    check(stream_reg(0, !active, 4), 32'h100 + 32'(step), "EPOCH of the new active bank");
  end
  run_time = 1'b1;
  end_test("landing_counts");
endtask

task automatic run_cases();
  if (case_on("bank_rules")) test_bank_rules();
  if (case_on("reasons")) test_reasons();
  if (case_on("landings")) test_landings();
  if (case_on("lock")) test_lock();
  if (case_on("same_cycle")) test_same_cycle();
  if (case_on("cancel_race")) test_cancel_race();
  if (case_on("beam_length")) test_beam_length();
  if (case_on("relock")) test_relock();
  if (case_on("table")) test_table();
  if (case_on("reset_pending")) test_reset_pending();
  if (case_on("landing_counts")) test_landing_counts();
endtask
