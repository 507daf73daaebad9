// Resampler unit testbench

module tb_resampler;

  import ebc_pkg::*;
  import resampler_tb_pkg::*;

  localparam longint Latency = longint'(ResamplerLatency);
  localparam longint OutputCycles = 13;
  localparam int TableEntries = ResamplerPhases * ResamplerTaps;
  localparam int TableWait = 60;
  localparam string DefaultCoefPath = "dv/tests/cases/resampler_coef.memh";

  logic         clk;
  logic         rst_n;
  timebase_t    time_base;
  cplx8_t       sample;
  logic         fill;
  stream_sw_t   sw;
  model_step_t  step;
  ecc_inject_t  inject;
  tbl_req_t     tbl_req;
  tbl_rsp_t     tbl_rsp;
  ecc_event_t   ecc_coef;
  logic         init_done;
  logic         out_valid;
  smp16_t       out;
  logic         clamp;
  logic         jump;
  ecc_event_t   ecc;

  ebc_resampler #(
    .Stream(1)
  ) dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .time_i     (time_base),
    .sample_i   (sample),
    .fill_i     (fill),
    .sw_i       (sw),
    .step_i     (step),
    .inject_i   (inject),
    .tbl_req_i  (tbl_req),
    .tbl_rsp_o  (tbl_rsp),
    .init_done_o(init_done),
    .out_valid_o(out_valid),
    .out_o      (out),
    .clamp_o    (clamp),
    .jump_o     (jump),
    .ecc_o      (ecc),
    .ecc_coef_o (ecc_coef)
  );

  initial clk = 1'b0;
  always #8 clk = !clk;

  resampler_case  tc;
  resampler_model model;
  longint         slot_counts[$];
  longint         slot_cycles[$];
  longint         cycle;
  int             phase;
  longint         count;
  longint         prev_slot;
  int             sec_events;
  int             ded_events;
  int             coef_sec_events;
  int             coef_ded_events;
  int             table_errors;
  int             table_reads;
  int             running_reads;
  int             silent_checks;
  bit             load_done;
  longint         load_count;
  string          coef_path;
  int             accuracy_fd;
  int             jump_events;
  int             clamp_events;
  int             protocol_errors;
  int             failures;
  int             cycle_limit;
  bit             monitor_on;

  // Compare every output with the model, in slot order
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (!rst_n && out_valid) begin
        protocol_errors++;
        $display("  output valid during reset");
      end
      if (rst_n && time_base.slot && time_base.locked) slot_cycles.push_back(cycle);
      if (rst_n && monitor_on) begin
        if (ecc.sec) sec_events++;
        if (ecc.ded) ded_events++;
        if (ecc_coef.sec) coef_sec_events++;
        if (ecc_coef.ded) coef_ded_events++;
        if (jump) jump_events++;
        if (clamp) clamp_events++;
        if (out_valid) begin
          if (slot_counts.size() == 0) begin
            protocol_errors++;
            $display("  output without a slot");
          end else begin
            if (slot_cycles.size() == 0 || cycle - slot_cycles.pop_front() != OutputCycles) begin
            protocol_errors++;
            $display("  output not %0d cycles after its slot", OutputCycles);
          end
          if (accuracy_fd != 0) begin
            shortint out_re;
            shortint out_im;
            out_re = out.data.re;
            out_im = out.data.im;
            $fwrite(accuracy_fd, "%0d %0d %0d %0d %0d\n", slot_counts[0] - Latency, out_re,
                    out_im, out.flags.delay, out.flags.fill);
          end
          model.check(slot_counts.pop_front() - Latency, out, clamp, jump);
          end
        end
      end
    end
  end

  // Publish the step record for a start 32 outputs ahead
  task automatic publish(longint n, bit force_now);
    longint delay;
    longint inc;
    longint step_start;
    if (!force_now && ((n + 32) % 64) != 0) return;
    step_start = (n + 32) & ~longint'(63);
    tc.record(step_start, delay, inc);
    step.start <= count_t'(step_start);
    step.delay <= DelayWidth'(delay);
    step.delay_inc <= DiffWidth'(inc);
    step.phase <= 32'(step_start * 7);
    step.phase_inc <= 32'(n);
  endtask

  task automatic arm_start(longint at);
    sw <= '0;
    sw.pending <= 1'b1;
    sw.at <= count_t'(at);
    sw.next.enable <= 1'b1;
    sw.next.epoch <= 16'h5a5a;
  endtask

  task automatic idle_cycle();
    @(posedge clk);
    phase = (phase == 6) ? 0 : phase + 1;
    time_base.slot <= 1'b0;
  endtask

  // Make one table transfer as the control block does, and drop the request
  // for one cycle after the ack
  task automatic table_access(bit write, int index, int value, logic [MaxStreams-1:0] streams,
                              table_e table_id, int limit, output int rdata, output bit ded,
                              output bit acked);
    tbl_req.req <= 1'b1;
    tbl_req.write <= write;
    tbl_req.table_id <= table_id;
    tbl_req.streams <= streams;
    tbl_req.bank <= 1'b0;
    tbl_req.index <= 16'(index);
    tbl_req.wdata <= 32'(value);
    acked = 0;
    rdata = 0;
    ded = 0;
    for (int wait_cycles = 0; wait_cycles < limit; wait_cycles++) begin
      @(posedge clk);
      if (tbl_rsp.ack) begin
        acked = 1;
        rdata = int'(tbl_rsp.rdata);
        ded = tbl_rsp.ded;
        break;
      end
    end
    tbl_req <= '0;
    @(posedge clk);
  endtask

  task automatic table_write(int index, int value);
    int  rdata;
    bit  ded;
    bit  acked;
    table_access(1'b1, index, value & 32'hffff, 4'b0010, TblResamplerCoef, TableWait, rdata, ded,
                 acked);
    if (!acked) begin
      table_errors++;
      $display("  table write of entry %0d not answered", index);
    end
  endtask

  // Read an entry back and compare it with the loaded value
  task automatic table_check(int index, bit want_ded, int limit);
    int  rdata;
    bit  ded;
    bit  acked;
    table_access(1'b0, index, 0, 4'b0010, TblResamplerCoef, limit, rdata, ded, acked);
    table_reads++;
    if (!acked) begin
      table_errors++;
      $display("  table read of entry %0d not answered in %0d cycles", index, limit);
    end else if (ded != want_ded) begin
      table_errors++;
      $display("  table read of entry %0d: ded %0b, expected %0b", index, ded, want_ded);
    end else if (!want_ded && rdata != tc.coef[index]) begin
      table_errors++;
      $display("  table read of entry %0d: %0d, expected %0d", index, rdata, tc.coef[index]);
    end
  endtask

  // Confirm that a request meant for another stream or table gets no answer
  task automatic table_ignored(logic [MaxStreams-1:0] streams, table_e table_id);
    int  rdata;
    bit  ded;
    bit  acked;
    table_access(1'b0, 5, 0, streams, table_id, 40, rdata, ded, acked);
    silent_checks++;
    if (acked) begin
      table_errors++;
      $display("  table request for streams %b, table %0d was answered", streams, table_id);
    end
  endtask

  // Write the phases that the case reads
  task automatic load_table();
    int phases;
    phases = 0;
    foreach (tc.phase_used[p]) begin
      if (!tc.phase_used[p]) continue;
      for (int tap = 0; tap < ResamplerTaps; tap++) begin
        table_write(p * ResamplerTaps + tap, tc.coef[p*ResamplerTaps+tap]);
      end
      phases++;
    end
    $display("  loaded %0d phases of the coefficient table", phases);
    load_done = 1;
  endtask

  // Rewrite one tap with bits inverted in the stored word
  task automatic corrupt_entry(int index, bit double_bit);
    inject.group <= RamResCoef;
    inject.double_bit <= double_bit;
    inject.bit_a <= 10'd3;
    inject.bit_b <= 10'd20;
    inject.enable <= 1'b1;
    @(posedge clk);
    table_write(index, tc.coef[index]);
    inject <= '0;
    @(posedge clk);
  endtask

  // Drive locked slots in the 4-in-7 pattern
  task automatic run_slots(int slots);
    int done;
    longint n;
    done = 0;
    while (done < slots) begin
      @(posedge clk);
      cycle_limit--;
      if (cycle_limit == 0) begin
        $display("  cycle watchdog expired");
        protocol_errors++;
        return;
      end

      // Switch the injection between the writes of whole sample pairs
      if (tc.inject_used && prev_slot == tc.inject_first) inject.enable <= 1'b1;
      if (tc.inject_used && prev_slot == tc.inject_last + 1) inject.enable <= 1'b0;
      prev_slot = -1;

      phase = (phase == 6) ? 0 : phase + 1;
      if (phase % 2 == 0) begin
        n = count - Latency;
        time_base.slot <= 1'b1;
        time_base.locked <= 1'b1;
        time_base.count <= count_t'(count);
        sample.re <= tc.sample_re[count-tc.first_count];
        sample.im <= tc.sample_im[count-tc.first_count];
        fill <= tc.filled[count-tc.first_count];
        if (tc.inject_used && tc.inject_double && count >= tc.inject_first &&
            count <= tc.inject_last) begin
          tc.corrupt[count-tc.first_count] = 1;
        end
        publish(n, done == 0);
        if (n == tc.start + tc.enable_after) begin
          sw.pending <= 1'b0;
          sw.cur.enable <= 1'b1;
          sw.cur.epoch <= 16'h5a5a;
        end
        slot_counts.push_back(count);
        prev_slot = count;
        count++;
        done++;
      end else begin
        time_base.slot <= 1'b0;
      end
    end
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    time_base <= '0;
    sample <= '0;
    fill <= 1'b0;
    inject <= '0;
    tbl_req <= '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    slot_counts.delete();
    slot_cycles.delete();
  endtask

  // Wait for the coefficient RAM, the larger one, to clear and lock in the next cycle
  task automatic wait_clear();
    for (int wait_cycles = 0; !(dut.u_coef.u_ram.init_q && dut.u_coef.u_ram.init_addr_q == '1);
         wait_cycles++) begin
      if (wait_cycles == 2000) begin
        protocol_errors++;
        $display("  coefficient RAM never finished clearing");
        break;
      end
      @(posedge clk);
    end
    if (init_done) begin
      protocol_errors++;
      $display("  init_done before the coefficient RAM was cleared");
    end
  endtask

  task automatic reset_and_lock(longint first);
    apply_reset();
    wait_clear();
    if (!tc.load_with_slots) begin
      @(posedge clk);
      tc.select_phases(first + longint'(tc.slots) - Latency - 1);
      load_table();
      case_table_ops();
    end
    phase = 6;
    count = first;
  endtask

  task automatic drain();
    repeat (16) idle_cycle();
    time_base.locked <= 1'b0;
    if (slot_counts.size() != 0) begin
      protocol_errors++;
      $display("  %0d slots without an output", slot_counts.size());
    end
  endtask

  // Report one test case
  task automatic finish_case(bit exercised, string why);
    bit pass;
    pass = exercised && model.errors == 0 && protocol_errors == 0 && table_errors == 0 &&
        model.checked > 0;
    $display("  %s: %0d outputs checked, %0d errors, jumps %0d/%0d, clamps %0d/%0d, slips +%0d -%0d, zeroed %0d, fill %0d, sec %0d, ded %0d",
             tc.name, model.checked, model.errors + protocol_errors + table_errors, jump_events,
             model.jumps, clamp_events, model.clamps, model.slips_up, model.slips_down,
             model.zeroed, model.fill_flagged, sec_events, ded_events);
    $display("  %s: phases %0d, saturated +%0d -%0d, coefficient words lost %0d, table reads %0d (%0d running), coefficient sec %0d, ded %0d",
             tc.name, model.phases_seen.size(), model.saturated_high, model.saturated_low,
             model.coef_lost, table_reads, running_reads, coef_sec_events, coef_ded_events);
    if (!exercised) $display("  %s: scenario not exercised: %s", tc.name, why);
    $display("TEST %s %s", tc.name, pass ? "PASS" : "FAIL");
    if (!pass) failures++;
  endtask

  // Confirm that the case reached what it was written for
  function automatic bit exercised(output string why);
    why = "";
    case (tc.name)
      "resampler_cross":
        if (model.slips_up < 2 || model.slips_down < 2 || model.jumps != 0)
          why = "needs slips both ways and no jump";
      "resampler_ramp":
        if (model.slips_up < 10 || model.jumps != 0) why = "needs ten upward slips and no jump";
      "resampler_fast_slip":
        if (model.slips_up < 100 || model.slips_down < 100) why = "needs a hundred slips each way";
      "resampler_clamp_high":
        if (model.clamp_high < 50 || model.clamp_low != 0) why = "needs clamping at +127 only";
      "resampler_clamp_low":
        if (model.clamp_low < 50 || model.clamp_high != 0) why = "needs clamping at -128 only";
      "resampler_jump":
        if (model.jumps != 3 || model.zeroed != 72 || jump_events != 3)
          why = "needs three jumps of 24 zeroed outputs";
      "resampler_jump_fast":
        if (model.jumps != 2 || model.zeroed != 48 || model.slips_up < 20 || model.slips_down < 20)
          why = "needs two jumps into fast slips";
      "resampler_fill":
        if (model.fill_flagged < 50 || model.fill_clear < 50) why = "needs flagged and clear outputs";
      "resampler_start_positive":
        if (model.first_dint != 100 || model.zeroed != 0 || model.jumps != 0)
          why = "needs an exact start at delay 100";
      "resampler_start_negative":
        if (model.first_dint != -111 || model.zeroed != 0 || model.jumps != 0)
          why = "needs an exact start at delay -111";
      "resampler_ecc_single":
        if (sec_events == 0 || ded_events != 0) why = "needs corrected errors only";
      "resampler_ecc_double":
        if (ded_events == 0 || model.fill_flagged == 0) why = "needs double-bit errors read as fills";
      "resampler_reset":
        if (model.first_dint != -34 || model.checked_before_restart < 500 ||
            model.checked - model.checked_before_restart < 500 || !load_done)
          why = "needs checked outputs before the reset and after a reload and restart at delay -34";
      "resampler_table":
        if (table_reads < 650 || running_reads != 300 || silent_checks != 4 ||
            model.phases_seen.size() < 500)
          why = "needs read-back before and during the run, ignored requests and many phases";
      "resampler_coef_ded":
        if (model.coef_lost < 150 || coef_ded_events < model.coef_lost || coef_sec_events < 100 ||
            !model.phases_seen.exists(700) || !model.phases_seen.exists(900))
          why = "needs outputs lost to phase 300, exact outputs at the repaired and corrected phases";
      "resampler_saturate":
        if (model.saturated_high < 50 || model.saturated_low < 50)
          why = "needs saturation both ways";
      "resampler_accuracy_run":
        if (model.checked < tc.slots / 2) why = "needs the outputs of the accuracy run";
      "resampler_random":
        if (model.jumps < 3 || model.clamps == 0 || model.slips_up + model.slips_down < 20 ||
            model.saturated_high + model.saturated_low == 0)
          why = "needs jumps, clamps, slips and a saturation";
      default: why = "unknown case";
    endcase
    return why == "";
  endfunction

  // Table transfers of a case between the load and the lock
  task automatic case_table_ops();
    case (tc.name)
      "resampler_table": begin
        for (int k = 0; k < 300; k++) table_check(tc.random_below(TableEntries), 0, TableWait);

        // Answer an index past the table with zero and write nothing
        table_write(TableEntries, 32'h1234);
        table_write(32'hffff, 32'h4321);
        for (int index = 0; index < ResamplerTaps; index++) table_check(index, 0, TableWait);
        table_check(TableEntries - 1, 0, TableWait);
        begin
          int  rdata;
          bit  ded;
          bit  acked;
          table_access(1'b0, TableEntries, 0, 4'b0010, TblResamplerCoef, TableWait, rdata, ded,
                       acked);
          table_reads++;
          if (!acked || rdata != 0 || ded) begin
            table_errors++;
            $display("  read past the table: ack %0b, data %0d, ded %0b", acked, rdata, ded);
          end
        end

        // Leave requests for other streams and tables unanswered
        table_ignored(4'b0001, TblResamplerCoef);
        table_ignored(4'b1100, TblResamplerCoef);
        table_ignored(4'b0010, TblPrototype);
        table_ignored(4'b0010, TblGain);

        // Overwrite a few entries and read them back
        for (int k = 0; k < 50; k++) begin
          int index;
          index = tc.random_below(TableEntries);
          tc.coef[index] = tc.random_below(65536) - 32768;
          table_write(index, tc.coef[index]);
          table_check(index, 0, TableWait);
        end
      end
      "resampler_coef_ded": begin
        // Phase 300 keeps a double-bit error
        corrupt_entry(300 * ResamplerTaps + 5, 1'b1);
        tc.coef_ded[300] = 1;

        // Phase 700 gets one and is repaired by rewriting all its taps
        corrupt_entry(700 * ResamplerTaps, 1'b1);
        tc.coef_ded[700] = 1;
        table_check(700 * ResamplerTaps + 9, 1, TableWait);
        tc.coef_ded[700] = 0;
        tc.coef_unknown[700] = 1;
        for (int tap = 0; tap < ResamplerTaps; tap++) begin
          table_write(700 * ResamplerTaps + tap, tc.coef[700*ResamplerTaps+tap]);
        end
        tc.coef_unknown[700] = 0;

        // Phase 900 gets a single-bit error, which is corrected on every read
        corrupt_entry(900 * ResamplerTaps + 3, 1'b0);
        for (int tap = 0; tap < ResamplerTaps; tap++) begin
          table_check(300 * ResamplerTaps + tap, 1, TableWait);
          table_check(700 * ResamplerTaps + tap, 0, TableWait);
          table_check(900 * ResamplerTaps + tap, 0, TableWait);
        end
      end
      default: ;
    endcase
  endtask

  // Read entries back while the stream runs
  task automatic read_while_running(int reads);
    while (count < tc.start + 64) @(posedge clk);
    for (int k = 0; k < reads; k++) begin
      table_check(tc.random_below(TableEntries), 0, 30);
      running_reads++;
    end
  endtask

  `include "tb_case.svh"

  task automatic run_case(resampler_case c);
    string why;
    bit    reached;
    if (!case_on(c.name)) return;
    tc = c;
    model = new(tc);
    sec_events = 0;
    ded_events = 0;
    coef_sec_events = 0;
    coef_ded_events = 0;
    jump_events = 0;
    clamp_events = 0;
    protocol_errors = 0;
    table_errors = 0;
    table_reads = 0;
    running_reads = 0;
    silent_checks = 0;
    load_done = 0;
    cycle_limit = 4 * (tc.slots + tc.restart_slots) + 2000;
    prev_slot = -1;
    monitor_on = 1'b0;
    $display("Running %s from count %0d, start %0d, %0d slots", tc.name, tc.first_count, tc.start,
             tc.slots);
    reset_and_lock(tc.first_count);
    arm_start(tc.start);
    inject.group <= RamWindow;
    inject.double_bit <= tc.inject_double;
    inject.bit_a <= 10'd3;
    inject.bit_b <= 10'd20;
    monitor_on = 1'b1;
    if (tc.reset_after == 0) begin
      if (tc.name == "resampler_table") begin
        fork
          read_while_running(300);
        join_none
      end
      run_slots(tc.slots);
      drain();
      if (tc.name == "resampler_table" && running_reads != 300) begin
        table_errors++;
        $display("  only %0d of 300 reads finished while the stream ran", running_reads);
      end
      reached = exercised(why);
      finish_case(reached, why);
      return;
    end

    // Reset in mid-traffic, then start the stream again after the relock
    run_slots(tc.reset_after);
    @(negedge clk);
    rst_n = 1'b0;
    monitor_on = 1'b0;
    $display("  reset after %0d slots with %0d outputs in flight", tc.reset_after, slot_counts.size());
    count = count + tc.restart_gap;
    tc.start = tc.restart_start;
    model.restart();

    // Ask for an entry in the first cycle after the reset, then load the table
    // while the window takes slots
    tc.load_with_slots = 1;
    tc.load_all = 1;
    tc.select_phases(0);
    load_done = 0;
    apply_reset();
    fork
      begin
        int  rdata;
        bit  ded;
        bit  acked;
        table_access(1'b0, 12345, 0, 4'b0010, TblResamplerCoef, 3000, rdata, ded, acked);
        if (!acked || rdata != 0 || ded) begin
          table_errors++;
          $display("  read during the clear: ack %0b, data %0d, ded %0b", acked, rdata, ded);
        end
        load_table();
        load_count = count;
      end
    join_none
    wait_clear();
    phase = 6;
    arm_start(tc.start);
    monitor_on = 1'b1;
    run_slots(tc.restart_slots);
    drain();
    if (!load_done || load_count > tc.start - 40) begin
      table_errors++;
      $display("  table load did not finish ahead of the start (done %0b at count %0d)", load_done,
               load_count);
    end
    reached = exercised(why);
    finish_case(reached, why);
  endtask

  function automatic resampler_case cross_case();
    resampler_case c;
    c = new("resampler_cross", 64'h0000_0000_ffff_f900, 2400, 32'h1234_5678);
    if (!c.default_coefficients(coef_path)) protocol_errors++;
    c.add_segment(c.start, 3.3, 1.0 / 256.0);
    c.bend(c.start + 512, -1.0 / 256.0);
    c.bend(c.start + 1280, 1.0 / 300.0);
    return c;
  endfunction

  function automatic resampler_case ramp_case();
    resampler_case c;
    c = new("resampler_ramp", 64'h0123_4567_0000_1234, 2600, 32'h0bad_cafe);
    c.random_coefficients(2400);
    c.add_segment(c.start, -6.5, 0.01);
    return c;
  endfunction

  function automatic resampler_case fast_case();
    resampler_case c;
    c = new("resampler_fast_slip", 64'h0000_0002_0000_0000, 2400, 32'h2468_ace1);
    c.random_coefficients(2400);
    c.add_segment(c.start, 20.5, -0.9);
    for (int k = 1; k < 14; k++) begin
      c.bend(c.start + 128 * k, (k % 2 == 1) ? 0.9 : -0.9);
    end
    c.bend(c.start + 128 * 14, 0.0);
    return c;
  endfunction

  function automatic resampler_case clamp_high_case();
    resampler_case c;
    c = new("resampler_clamp_high", 64'h0000_0000_ffff_fa88, 1800, 32'h1357_9bdf);
    c.random_coefficients(2400);
    c.enable_after = 1000;
    c.add_segment(c.start, 121.5, 0.02);
    c.bend(c.start + 640, -0.03);
    return c;
  endfunction

  function automatic resampler_case clamp_low_case();
    resampler_case c;
    c = new("resampler_clamp_low", 64'd123_456_789, 1800, 32'h9e37_79b9);
    c.random_coefficients(2400);
    c.add_segment(c.start, -121.5, -0.05);
    c.bend(c.start + 384, 0.0);
    c.bend(c.start + 704, 0.04);
    return c;
  endfunction

  function automatic resampler_case jump_case();
    resampler_case c;
    c = new("resampler_jump", 64'd500_000, 4200, 32'h0f0f_1e1e);
    c.random_coefficients(2400);
    c.add_segment(c.start, 10.25, 0.001);
    c.add_segment(c.start + 1024, 60.7, -0.002);
    c.add_segment(c.start + 2048, -90.1, 0.0005);
    c.add_segment(c.start + 3072, -60.0, 0.2);
    c.bend(c.start + 3584, 0.0);
    return c;
  endfunction

  // Jumps into the fastest rates that the refill lead covers
  function automatic resampler_case jump_fast_case();
    resampler_case c;
    c = new("resampler_jump_fast", 64'd700_000, 3600, 32'h6a09_e667);
    c.random_coefficients(2400);
    c.add_segment(c.start, 0.5, 0.0);
    c.add_segment(c.start + 1024, 40.5, -0.5);
    c.bend(c.start + 1088, 0.0);
    c.add_segment(c.start + 2048, 60.5, 0.42);
    c.bend(c.start + 2112, 0.0);
    return c;
  endfunction

  function automatic resampler_case fill_case();
    resampler_case c;
    c = new("resampler_fill", 64'd777_777, 2400, 32'h5555_1111);
    c.random_coefficients(2400);
    c.add_segment(c.start, -2.5, 0.004);
    c.fill_range(c.start + 100, c.start + 100);
    c.fill_range(c.start + 400, c.start + 430);
    c.fill_range(c.start + 701, c.start + 702);
    for (int k = 0; k < 12; k++) begin
      longint at;
      at = c.start + 900 + longint'(c.random_below(1200));
      c.fill_range(at, at + longint'(c.random_below(4)));
    end
    return c;
  endfunction

  function automatic resampler_case start_case(string name, real delay, real inc, longint first);
    resampler_case c;
    c = new(name, first, 1800, 32'h7777_0001);
    c.random_coefficients(2400);
    c.add_segment(c.start, delay, inc);
    return c;
  endfunction

  function automatic resampler_case ecc_case(string name, bit double_bit);
    resampler_case c;
    c = new(name, 64'd4_000_000, 1600, 32'h3c3c_a5a5);
    c.random_coefficients(2400);
    c.add_segment(c.start, 40.5, -0.01);
    c.inject_used = 1;
    c.inject_double = double_bit;
    c.inject_first = c.start + 300;
    c.inject_last = c.start + 309;
    return c;
  endfunction

  function automatic resampler_case reset_case();
    resampler_case c;
    c = new("resampler_reset", 64'd6_000_000, 1500, 32'h4242_4242, 120_000);
    c.random_coefficients(2400);
    c.add_segment(c.start, 15.5, 0.01);
    c.reset_after = c.slots;
    c.restart_gap = 1000;

    // Leave room for the table load of the restart, about 99,000 slots
    c.restart_start = ((c.first_count + 2500 + 110_000 + 556) & ~longint'(511)) + 512;
    c.restart_slots = int'(c.restart_start - (c.first_count + 2500)) + 1500;
    c.add_segment(c.restart_start, -33.3, -0.02);
    return c;
  endfunction

  // Random segments, jumps and fill bursts on a fixed seed
  function automatic resampler_case random_case();
    resampler_case c;
    real delay;
    real inc;
    c = new("resampler_random", 64'h0000_7fff_ffff_0000, 8000, 32'hdead_beef);
    c.random_coefficients(2400);
    c.add_segment(c.start, 5.25, 0.01);
    for (longint at = c.start + 64; at < c.start + 7600; at += 64) begin
      int pick;
      pick = c.random_below(12);
      if (pick < 5) continue;
      delay = real'(c.delay_at(at)) / 2.0 ** 40;
      inc = (real'(c.random_below(2001)) - 1000.0) / 40000.0;
      if (pick == 11) inc = inc * 30.0;
      if ((delay > 140.0 && inc > 0.0) || (delay < -140.0 && inc < 0.0)) inc = -inc;
      if (pick >= 9) begin
        c.add_segment(at, (real'(c.random_below(30001)) - 15000.0) / 100.0, inc / 4.0);
      end else begin
        c.bend(at, inc);
      end
    end
    for (int k = 0; k < 30; k++) begin
      longint at;
      at = c.start - 300 + longint'(c.random_below(7800));
      c.fill_range(at, at + longint'(c.random_below(40)));
    end
    return c;
  endfunction

  // Table writes and read-back, before the start and while the stream runs
  function automatic resampler_case table_case();
    resampler_case c;
    c = new("resampler_table", 64'd9_000_000, 3000, 32'h2b7e_1516);
    c.random_coefficients(2400);
    c.load_all = 1;
    c.add_segment(c.start, -20.3, 0.013);
    c.bend(c.start + 1024, -0.011);
    return c;
  endfunction

  // Double-bit errors in two phase words, one repaired, and a single-bit error
  function automatic resampler_case coef_ded_case();
    resampler_case c;
    c = new("resampler_coef_ded", 64'd11_000_000, 2000, 32'h0000_3141);
    c.random_coefficients(2400);
    c.add_segment(c.start, 10.0 + 300.5 / 1024.0, 0.0);
    c.add_segment(c.start + 192, 10.0 + 700.5 / 1024.0, 0.0);
    c.add_segment(c.start + 384, 10.0 + 900.5 / 1024.0, 0.0);
    c.bend(c.start + 576, 0.002);
    return c;
  endfunction

  // Large coefficients that drive the sum past 16 bits both ways
  function automatic resampler_case saturate_case();
    resampler_case c;
    c = new("resampler_saturate", 64'd13_000_000, 1600, 32'h7f4a_7c15);
    c.random_coefficients(12000);
    c.add_segment(c.start, 3.1, 0.05);
    return c;
  endfunction

  // Stimulus and delays from a file, default coefficients, outputs to a file
  function automatic resampler_case accuracy_case(string folder);
    resampler_case c;
    int handle;
    longint first;
    longint start;
    int slots;
    int segments;
    longint at;
    longint delay;
    longint inc;
    int re;
    int im;
    handle = $fopen({folder, "/stimulus.txt"}, "r");
    if (handle == 0) $fatal(1, "resampler: cannot open %s/stimulus.txt", folder);
    if ($fscanf(handle, "%d %d %d %d", first, start, slots, segments) != 4) begin
      $fatal(1, "resampler: bad header in %s/stimulus.txt", folder);
    end
    c = new("resampler_accuracy_run", first, slots, 32'h0000_0001);
    c.start = start;
    for (int k = 0; k < segments; k++) begin
      if ($fscanf(handle, "%d %d %d", at, delay, inc) != 3) $fatal(1, "resampler: bad segment %0d", k);
      c.seg_start.push_back(at);
      c.seg_delay.push_back(delay);
      c.seg_inc.push_back(inc);
    end
    for (int k = 0; k < slots; k++) begin
      if ($fscanf(handle, "%d %d", re, im) != 2) $fatal(1, "resampler: bad sample %0d", k);
      c.sample_re[k] = byte'(re);
      c.sample_im[k] = byte'(im);
    end
    $fclose(handle);
    if (!c.default_coefficients(coef_path)) $fatal(1, "resampler: no default coefficients");
    return c;
  endfunction

  initial begin
    string folder;
    failures = 0;
    accuracy_fd = 0;
    tbl_req = '0;
    if (!$value$plusargs("coef=%s", coef_path)) coef_path = DefaultCoefPath;
    rst_n = 1'b0;
    sw = '0;
    step = '0;
    inject = '0;
    time_base = '0;
    sample = '0;
    fill = 1'b0;

    // Run only the file-driven case when asked for it
    if ($value$plusargs("accuracy=%s", folder)) begin
      resampler_case c;
      c = accuracy_case(folder);
      accuracy_fd = $fopen({folder, "/outputs.txt"}, "w");
      if (accuracy_fd == 0) $fatal(1, "resampler: cannot write %s/outputs.txt", folder);
      run_case(c);
      $fclose(accuracy_fd);
      if (failures != 0) $fatal(1, "resampler: the accuracy run did not match the model");
      $display("resampler: accuracy run finished");
      $finish;
    end

    run_case(cross_case());
    run_case(ramp_case());
    run_case(fast_case());
    run_case(clamp_high_case());
    run_case(clamp_low_case());
    run_case(jump_case());
    run_case(jump_fast_case());
    run_case(fill_case());
    run_case(start_case("resampler_start_positive", 100.4, -0.003, 64'd2_000_000));
    run_case(start_case("resampler_start_negative", -110.7, 0.002, 64'hffff_ffff_0000_0000));
    run_case(ecc_case("resampler_ecc_single", 1'b0));
    run_case(ecc_case("resampler_ecc_double", 1'b1));
    run_case(reset_case());
    run_case(random_case());
    run_case(table_case());
    run_case(coef_ded_case());
    run_case(saturate_case());

    case_check("resampler");
    if (failures != 0) $fatal(1, "resampler: %0d test cases failed", failures);
    $display("resampler: all test cases passed");
    $finish;
  end

endmodule
