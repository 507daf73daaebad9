// Commit engine testbench

module tb_commit #(
    parameter int unsigned NumStreams         = 4,
    parameter int unsigned MaxLog2N           = 13,
    parameter int unsigned SkewRows           = 1024,
    parameter bit          BeamEnable         = 1'b1,
    parameter bit          SpectrometerEnable = 1'b1,
    parameter string       Config             = "default"
);

  import ebc_pkg::*;

  localparam string UnitName = "commit";
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned NumTargets = MaxStreams + NumBeams;
  localparam longint unsigned Drain = 64'(8) << MaxLog2N;
  localparam longint unsigned Guard = 1024;
  localparam longint unsigned Margin = 256;
  localparam int unsigned History = 64;

  // Register map
  localparam logic [15:0] RegStatus = 16'h0014;
  localparam logic [15:0] RegRelock = 16'h0010;
  localparam logic [15:0] RegTimeLo = 16'h0020;
  localparam logic [15:0] RegArmTargets = 16'h0040;
  localparam logic [15:0] RegArmCountLo = 16'h0044;
  localparam logic [15:0] RegArmCountHi = 16'h0048;
  localparam logic [15:0] RegArmCmd = 16'h004C;
  localparam logic [15:0] RegArmResult = 16'h0050;
  localparam logic [15:0] RegArmPending = 16'h0054;
  localparam logic [15:0] RegArmDraining = 16'h0058;
  localparam logic [15:0] RegActiveBanks = 16'h005C;
  localparam logic [15:0] RegTblSel = 16'h0200;
  localparam logic [15:0] RegTblIndex = 16'h0204;
  localparam logic [15:0] RegTblData = 16'h0208;
  localparam logic [31:0] StatusReject = 32'h200;
  localparam logic [31:0] StatusLanded = 32'h400;

  localparam int unsigned ReasonOk = 0;
  localparam int unsigned ReasonUnlocked = 1;
  localparam int unsigned ReasonTargets = 2;
  localparam int unsigned ReasonPast = 3;
  localparam int unsigned ReasonBusy = 4;
  localparam int unsigned ReasonDuplicate = 5;
  localparam int unsigned ReasonBeamAlign = 6;
  localparam int unsigned ReasonStreamAlign = 7;
  localparam int unsigned ReasonNoArm = 8;
  localparam int unsigned ReasonTooLate = 9;
  localparam int unsigned ReasonRelock = 10;

  function automatic logic [15:0] stream_status(int s);
    return 16'(32'h1000 + 32'h200 * s);
  endfunction

  function automatic logic [15:0] stream_reg(int s, int bank, int offset);
    return 16'(32'h1100 + 32'h200 * s + 32'h80 * bank + offset);
  endfunction

  function automatic logic [15:0] beam_reg(int n, int bank, int offset);
    return 16'(32'h2000 + 32'h100 * n + 32'h80 * bank + offset);
  endfunction

  // Clock, reset and ports
  logic                                clk = 1'b0;
  logic                                rst_n = 1'b1;
  logic                                psel = 1'b0;
  logic                                penable = 1'b0;
  logic                                pwrite = 1'b0;
  logic             [            15:0] paddr = '0;
  logic             [            31:0] pwdata = '0;
  logic             [             3:0] pstrb = '0;
  logic                                pready;
  logic             [            31:0] prdata;
  logic                                pslverr;
  logic                                irq;
  timebase_t                           time_base = '0;
  ingest_cfg_t                         ingest_cfg;
  stream_sw_t       [  NumStreams-1:0] stream_sw;
  beam_sw_t         [    NumBeams-1:0] beam_sw;
  logic             [            15:0] node_id;
  tbl_req_t                            tbl_req;
  tbl_rsp_t                            tbl_rsp = '0;
  ecc_inject_t                         inject;
  ring_cfg_t                           ring_cfg;
  model_step_t      [  NumStreams-1:0] step;

  always #8 clk = ~clk;

  ebc_control #(
      .NumStreams        (NumStreams),
      .MaxLog2N          (MaxLog2N),
      .SkewRows          (SkewRows),
      .BeamEnable        (BeamEnable),
      .SpectrometerEnable(SpectrometerEnable)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (3'b000),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .irq_o          (irq),
      .time_i         (time_base),
      .ram_ready_i    (1'b1),
      .ingest_cfg_o   (ingest_cfg),
      .ingest_status_i('0),
      .stream_sw_o    (stream_sw),
      .beam_sw_o      (beam_sw),
      .node_id_o      (node_id),
      .tbl_req_o      (tbl_req),
      .tbl_rsp_i      (tbl_rsp),
      .stream_events_i('0),
      .ecc_i          ('0),
      .inject_o       (inject),
      .ring_cfg_o     (ring_cfg),
      .link_events_i  ('0),
      .beam_events_i  ('0),
      .beam_drop_i    ('0)
  );

  ebc_model_eval #(
      .NumStreams(NumStreams)
  ) u_model (
      .clk_i (clk),
      .rst_ni(rst_n),
      .time_i(time_base),
      .sw_i  (stream_sw),
      .step_o(step)
  );

  // Reference model of the targets, written from the interface specification
  typedef struct {
    bit              armed;
    bit              landed;
    bit              active;
    longint unsigned at;
  } target_t;

  typedef struct {
    longint unsigned cycle;
    int              kind;
    logic [NumTargets-1:0] targets;
    longint unsigned count;
  } event_t;

  localparam int KindArm = 0;
  localparam int KindCancel = 1;
  localparam int KindRelock = 2;

  target_t                                   model             [NumTargets];
  logic            [                   31:0] ctrl_mirror       [NumTargets] [2];
  event_t                                    scheduled         [$];
  longint unsigned                           t_hist            [History];
  longint unsigned                           cycle = 0;
  int                                        errors = 0;
  int                                        test_errors = 0;
  int                                        monitor_errors = 0;
  string                                     current_test = "setup";
  int                                        releases = 0;
  bit                                        landed_flag = 1'b0;
  bit                                        run_time = 1'b1;
  bit                                        monitor_on = 1'b0;
  bit                                        responder_mute = 1'b0;
  longint unsigned                           delay_by_start    [longint unsigned];

  function automatic void fail(string text);
    errors++;
    $display("  error at cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit exists(int t);
    if (t < MaxStreams) return t < NumStreams;
    return BeamEnable;
  endfunction

  function automatic logic [31:0] target_word(logic [NumTargets-1:0] targets);
    return {6'd0, targets[NumTargets-1:MaxStreams], 12'd0, targets[MaxStreams-1:0]};
  endfunction

  function automatic logic [NumTargets-1:0] stream_target(int s);
    return NumTargets'(1) << s;
  endfunction

  function automatic logic [NumTargets-1:0] beam_target(int n);
    return NumTargets'(1) << (MaxStreams + n);
  endfunction

  function automatic void reset_model();
    for (int t = 0; t < NumTargets; t++) begin
      model[t] = '{armed: 0, landed: 0, active: 0, at: 0};
      for (int b = 0; b < 2; b++) begin
        ctrl_mirror[t][b] = (t < MaxStreams) ? 32'(MaxLog2N) << 1 : '0;
      end
    end
    scheduled.delete();
  endfunction

  // Count the cycles, note the time base of the ending cycle and advance it
  always @(posedge clk) begin
    t_hist[cycle%History] = time_base.count;
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST commit_%s.%s FAIL (cycle watchdog at %0d cycles)", Config, current_test, cycle);
      $fatal(1, "watchdog");
    end
    #1;
    if (run_time) begin
      time_base.count = time_base.count + 1;
    end
  end

  always @(negedge clk) begin
    monitor();
  end

  function automatic longint unsigned t_at(longint unsigned c);
    return t_hist[c%History];
  endfunction

  // Step the model one cycle and compare the settings outputs
  function automatic void monitor();
    if (!monitor_on || !rst_n) return;
    while (scheduled.size() > 0 && scheduled[0].cycle <= cycle) begin
      event_t item;
      item = scheduled.pop_front();
      for (int t = 0; t < NumTargets; t++) begin
        if (item.kind == KindArm && item.targets[t]) begin
          model[t].armed = 1'b1;
          model[t].landed = 1'b0;
          model[t].at = item.count;
        end else if (item.kind == KindCancel && model[t].armed && model[t].at == item.count) begin
          model[t].armed = 1'b0;
        end else if (item.kind == KindRelock) begin
          model[t].armed = 1'b0;
          model[t].landed = 1'b0;
        end
      end
    end
    if (cycle >= 4) begin
      for (int t = 0; t < NumTargets; t++) begin
        if (model[t].armed && t_at(cycle - 4) >= model[t].at + Drain) begin
          bit old_active;
          old_active = model[t].active;
          model[t].active = !old_active;
          model[t].armed = 1'b0;
          model[t].landed = 1'b0;
          ctrl_mirror[t][old_active] = ctrl_mirror[t][!old_active];
          if (t < MaxStreams) begin
            ctrl_mirror[t][old_active][7] = 1'b0;
          end
          releases++;
          landed_flag = 1'b1;
        end else if (model[t].armed && t_at(cycle - 4) >= model[t].at) begin
          model[t].landed = 1'b1;
        end
      end
    end
    for (int s = 0; s < NumStreams; s++) begin
      stream_cfg_t cur;
      stream_cfg_t next;
      cur  = stream_sw[s].cur;
      next = stream_sw[s].next;
      if (stream_sw[s].pending !== model[s].armed ||
          (model[s].armed && stream_sw[s].at !== model[s].at) || (!psel && (
          cur.enable !== ctrl_mirror[s][model[s].active][0] ||
          cur.log2n !== ctrl_mirror[s][model[s].active][4:1] ||
          next.enable !== ctrl_mirror[s][!model[s].active][0] ||
          next.log2n !== ctrl_mirror[s][!model[s].active][4:1] ||
          next.model_load !== ctrl_mirror[s][!model[s].active][7] ||
          next.gain_bank !== ctrl_mirror[s][!model[s].active][8]))) begin
        monitor_errors++;
        if (monitor_errors <= 10) begin
          $display("  error at cycle %0d: stream %0d settings: pending %0d at %0d, expected %0d at %0d",
                   cycle, s, stream_sw[s].pending, stream_sw[s].at, model[s].armed, model[s].at);
        end
      end
    end
    if (BeamEnable) begin
      for (int n = 0; n < NumBeams; n++) begin
        int t;
        t = MaxStreams + n;
        if (beam_sw[n].pending !== model[t].armed ||
            (model[t].armed && beam_sw[n].at !== model[t].at) ||
            (!psel && (beam_sw[n].cur.role !== ctrl_mirror[t][model[t].active][1:0] ||
            beam_sw[n].next.role !== ctrl_mirror[t][!model[t].active][1:0]))) begin
          monitor_errors++;
          if (monitor_errors <= 10) begin
            $display("  error at cycle %0d: beam %0d settings: pending %0d, expected %0d", cycle, n,
                     beam_sw[n].pending, model[t].armed);
          end
        end
      end
    end
  endfunction

  // Record the model evaluator's delay of stream 0 by step
  always @(negedge clk) begin
    if (rst_n) begin
      delay_by_start[step[0].start] = longint'(step[0].delay);
    end
  end



  // Answer table requests in the next cycle
  always @(negedge clk) begin
    tbl_rsp = '0;
    if (rst_n && tbl_req.req && !responder_mute) begin
      tbl_rsp.ack = 1'b1;
    end
  end

  `include "tb_apb.svh"
  `include "tb_case.svh"

  // Keep the mirror of every shadow CTRL written
  function automatic void register_written(logic [15:0] addr, logic [31:0] data);
    for (int bank = 0; bank < 2; bank++) begin
      for (int s = 0; s < NumStreams; s++) begin
        if (addr == stream_reg(s, bank, 0)) ctrl_mirror[s][bank] = data & 32'h1ff;
      end
      if (BeamEnable) begin
        for (int n = 0; n < NumBeams; n++) begin
          if (addr == beam_reg(n, bank, 0)) ctrl_mirror[MaxStreams+n][bank] = data & 32'hf;
        end
      end
    end
  endfunction

  // Write the shadow CTRL of a target
  task automatic write_ctrl(input int t, input logic [31:0] value, input bit expect_err = 1'b0);
    int bank;
    bank = !model[t].active;
    if (t < MaxStreams) begin
      wr(stream_reg(t, bank, 0), value, expect_err);
    end else begin
      wr(beam_reg(t - MaxStreams, bank, 0), value, expect_err);
    end
  endtask

  function automatic logic [31:0] stream_ctrl(bit enable, int log2n, bit model_load, bit gain_bank);
    return 32'(enable) | (32'(log2n) << 1) | (32'(model_load) << 7) | (32'(gain_bank) << 8);
  endfunction

  // Expected reason of a command, from the model at its commit cycle
  function automatic int expected_reason(bit cancel, logic [NumTargets-1:0] targets,
                                         longint unsigned count, longint unsigned now);
    if (cancel) begin
      bit found;
      found = 1'b0;
      for (int t = 0; t < NumTargets; t++) begin
        found |= model[t].armed && model[t].at == count;
      end
      if (!found) return ReasonNoArm;
      if (count <= now + Margin) return ReasonTooLate;
      return ReasonOk;
    end
    if (!time_base.locked) return ReasonUnlocked;
    if (targets == '0) return ReasonTargets;
    for (int t = 0; t < NumTargets; t++) begin
      if (targets[t] && !exists(t)) return ReasonTargets;
    end
    if (count <= now + Guard) return ReasonPast;
    for (int t = 0; t < NumTargets; t++) begin
      if (targets[t] && model[t].armed) return ReasonBusy;
    end
    for (int t = 0; t < NumTargets; t++) begin
      if (model[t].armed && !model[t].landed && model[t].at == count) return ReasonDuplicate;
    end
    if (targets[NumTargets-1:MaxStreams] != '0 && count % 8192 != 0) return ReasonBeamAlign;
    for (int s = 0; s < NumStreams; s++) begin
      if (targets[s]) begin
        int need;
        need = 9;
        if (ctrl_mirror[s][0][4:1] > need) need = ctrl_mirror[s][0][4:1];
        if (ctrl_mirror[s][1][4:1] > need) need = ctrl_mirror[s][1][4:1];
        if (count % (64'(1) << need) != 0) return ReasonStreamAlign;
      end
    end
    return ReasonOk;
  endfunction

  // Issue an arm or a cancel and check its result against the model
  task automatic command(input bit cancel, input logic [NumTargets-1:0] targets,
                         input longint unsigned count, input int expect_reason = -1,
                         output longint unsigned commit);
    logic [31:0] rdata;
    logic [31:0] status;
    bit err;
    int waits;
    int want;
    if (!cancel) begin
      wr(RegArmTargets, target_word(targets));
    end
    wr(RegArmCountLo, count[31:0]);
    wr(RegArmCountHi, count[63:32]);
    wr(RegStatus, StatusReject);
    apb(1'b1, RegArmCmd, cancel ? 32'h2 : 32'h1, 4'hf, rdata, err, waits, commit);
    if (err) begin
      fail("ARM_CMD returned PSLVERR");
    end
    want = expected_reason(cancel, targets, count, t_at(commit));
    if (expect_reason >= 0 && want != expect_reason) begin
      fail($sformatf("test setup: the model gives reason %0d where the case needs %0d", want,
                     expect_reason));
    end
    if (want == ReasonOk) begin
      scheduled.push_back('{cycle: commit + 5, kind: cancel ? KindCancel : KindArm,
                            targets: targets, count: count});
    end
    check(RegArmResult, {27'd0, cancel, 4'(want)}, "ARM_RESULT");
    rd(RegStatus, status);
    if ((status & StatusReject) != ((want != ReasonOk) ? StatusReject : 0)) begin
      fail($sformatf("STATUS.arm_reject %0d after reason %0d", (status & StatusReject) != 0, want));
    end
  endtask

  task automatic arm(input logic [NumTargets-1:0] targets, input longint unsigned count,
                     input int expect_reason = -1);
    longint unsigned commit;
    command(1'b0, targets, count, expect_reason, commit);
  endtask

  task automatic cancel(input longint unsigned count, input int expect_reason = -1);
    longint unsigned commit;
    command(1'b1, '0, count, expect_reason, commit);
  endtask

  // First multiple of a frame later than T plus the guard and a lead
  function automatic longint unsigned next_frame(longint unsigned lead, longint unsigned align);
    longint unsigned base;
    base = time_base.count + Guard + lead;
    return (base / align + 1) * align;
  endfunction

  task automatic wait_released();
    longint unsigned waited;
    waited = 0;
    while (1) begin
      bit any;
      any = 1'b0;
      for (int t = 0; t < NumTargets; t++) any |= model[t].armed;
      for (int k = 0; k < scheduled.size(); k++) any = 1'b1;
      if (!any) break;
      @(negedge clk);
      waited++;
      if (waited > 1_000_000) begin
        fail("an arm never released");
        break;
      end
    end
    idle(2);
  endtask

  task automatic check_registers(input string what);
    logic [NumTargets-1:0] pending;
    logic [NumTargets-1:0] draining;
    logic [NumTargets-1:0] active;
    for (int t = 0; t < NumTargets; t++) begin
      pending[t] = model[t].armed && !model[t].landed;
      draining[t] = model[t].armed && model[t].landed;
      active[t] = model[t].active;
    end
    check(RegArmPending, target_word(pending), {what, " ARM_PENDING"});
    check(RegArmDraining, target_word(draining), {what, " ARM_DRAINING"});
    check(RegActiveBanks, target_word(active), {what, " ACTIVE_BANKS"});
  endtask

  task automatic begin_test(input string name);
    current_test = name;
    test_errors = errors;
    $display("commit_%s: %s", Config, name);
  endtask

  // Cases listed in the known failures file given by +known=, whose errors do not fail the run
  bit known_cases[string];
  int known_errors = 0;

  task automatic load_known();
    string path;
    string line;
    string name;
    int    fd;
    if (!$value$plusargs("known=%s", path)) return;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#" || $sscanf(line, "%s", name) != 1) continue;
      known_cases[name] = 1'b1;
    end
    $fclose(fd);
  endtask

  task automatic end_test(input string name);
    errors += monitor_errors;
    monitor_errors = 0;
    if (errors != test_errors && known_cases.exists($sformatf("commit_%s.%s", Config, name))) begin
      known_errors += errors - test_errors;
      $display("commit_%s.%s is a known failure", Config, name);
    end
    if (errors == test_errors) begin
      $display("TEST commit_%s.%s PASS", Config, name);
    end else begin
      $display("TEST commit_%s.%s FAIL (%0d errors)", Config, name, errors - test_errors);
    end
  endtask

  task automatic do_reset();
    monitor_on = 1'b0;
    idle(1);
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    reset_model();
    releases = 0;
    monitor_on = 1'b1;
  endtask

  `include "tb_commit_cases.svh"

  initial begin
    $display("commit testbench, config %s: %0d streams, MaxLog2N %0d, %0d skew rows, beams %0d",
             Config, NumStreams, MaxLog2N, SkewRows, BeamEnable);
    if (NumStreams < 2) $fatal(1, "the cases need at least two streams");
    load_known();
    #1 rst_n = 1'b0;
    time_base = '{locked: 1'b1, slot: 1'b1, count: 64'h0000_0001_2340_0000};
    for (int k = 0; k < History; k++) t_hist[k] = time_base.count;
    idle(2);
    do_reset();
    idle(4);
    run_cases();
    case_check($sformatf("commit_%s", Config));
    if (errors == 0) begin
      $display("commit_%s: all tests passed in %0d cycles", Config, cycle);
    end else begin
      $display("commit_%s: %0d errors, %0d of them in known failures", Config, errors,
               known_errors);
    end
    if (errors != known_errors) begin
      $fatal(1, "commit_%s failed", Config);
    end
    $finish;
  end

endmodule
