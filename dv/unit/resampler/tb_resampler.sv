// Resampler unit testbench

module tb_resampler;

  import ebc_pkg::*;
  import resampler_tb_pkg::*;

  localparam longint Latency = longint'(ResamplerLatency);
  localparam longint OutputCycles = 7;

  logic         clk;
  logic         rst_n;
  timebase_t    time_base;
  cplx8_t       sample;
  logic         fill;
  stream_sw_t   sw;
  model_step_t  step;
  ecc_inject_t  inject;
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
    .init_done_o(init_done),
    .out_valid_o(out_valid),
    .out_o      (out),
    .clamp_o    (clamp),
    .jump_o     (jump),
    .ecc_o      (ecc)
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

  // Reset, wait for the window to clear, and lock in the first cycle after it
  task automatic reset_and_lock(longint first);
    rst_n <= 1'b0;
    time_base <= '0;
    sample <= '0;
    fill <= 1'b0;
    inject <= '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    slot_counts.delete();
    slot_cycles.delete();
    for (int wait_cycles = 0; !(dut.u_window.u_ram.init_q && dut.u_window.u_ram.init_addr_q == '1);
         wait_cycles++) begin
      if (wait_cycles == 1000) begin
        protocol_errors++;
        $display("  window never finished clearing");
        break;
      end
      @(posedge clk);
    end
    if (init_done) begin
      protocol_errors++;
      $display("  init_done before the window was cleared");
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
    pass = exercised && model.errors == 0 && protocol_errors == 0 && model.checked > 0;
    $display("  %s: %0d outputs checked, %0d errors, jumps %0d/%0d, clamps %0d/%0d, slips +%0d -%0d, zeroed %0d, fill %0d, sec %0d, ded %0d",
             tc.name, model.checked, model.errors + protocol_errors, jump_events, model.jumps,
             clamp_events, model.clamps, model.slips_up, model.slips_down, model.zeroed,
             model.fill_flagged, sec_events, ded_events);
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
            model.checked - model.checked_before_restart < 500)
          why = "needs checked outputs before the reset and after a restart at delay -34";
      "resampler_random":
        if (model.jumps < 3 || model.clamps == 0 || model.slips_up + model.slips_down < 20)
          why = "needs jumps, clamps and slips";
      default: why = "unknown case";
    endcase
    return why == "";
  endfunction

  task automatic run_case(resampler_case c);
    string why;
    bit    reached;
    tc = c;
    model = new(tc);
    sec_events = 0;
    ded_events = 0;
    jump_events = 0;
    clamp_events = 0;
    protocol_errors = 0;
    cycle_limit = 4 * tc.slots + 2000;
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
      run_slots(tc.slots);
      drain();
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
    reset_and_lock(count);
    arm_start(tc.start);
    monitor_on = 1'b1;
    run_slots(tc.restart_slots);
    drain();
    reached = exercised(why);
    finish_case(reached, why);
  endtask

  function automatic resampler_case cross_case();
    resampler_case c;
    c = new("resampler_cross", 64'h0000_0000_ffff_f900, 2400, 32'h1234_5678);
    c.add_segment(c.start, 3.3, 1.0 / 256.0);
    c.bend(c.start + 512, -1.0 / 256.0);
    c.bend(c.start + 1280, 1.0 / 300.0);
    return c;
  endfunction

  function automatic resampler_case ramp_case();
    resampler_case c;
    c = new("resampler_ramp", 64'h0123_4567_0000_1234, 2600, 32'h0bad_cafe);
    c.add_segment(c.start, -6.5, 0.01);
    return c;
  endfunction

  function automatic resampler_case fast_case();
    resampler_case c;
    c = new("resampler_fast_slip", 64'h0000_0002_0000_0000, 2400, 32'h2468_ace1);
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
    c.enable_after = 1000;
    c.add_segment(c.start, 121.5, 0.02);
    c.bend(c.start + 640, -0.03);
    return c;
  endfunction

  function automatic resampler_case clamp_low_case();
    resampler_case c;
    c = new("resampler_clamp_low", 64'd123_456_789, 1800, 32'h9e37_79b9);
    c.add_segment(c.start, -121.5, -0.05);
    c.bend(c.start + 384, 0.0);
    c.bend(c.start + 704, 0.04);
    return c;
  endfunction

  function automatic resampler_case jump_case();
    resampler_case c;
    c = new("resampler_jump", 64'd500_000, 4200, 32'h0f0f_1e1e);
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
    c.add_segment(c.start, delay, inc);
    return c;
  endfunction

  function automatic resampler_case ecc_case(string name, bit double_bit);
    resampler_case c;
    c = new(name, 64'd4_000_000, 1600, 32'h3c3c_a5a5);
    c.add_segment(c.start, 40.5, -0.01);
    c.inject_used = 1;
    c.inject_double = double_bit;
    c.inject_first = c.start + 300;
    c.inject_last = c.start + 309;
    return c;
  endfunction

  function automatic resampler_case reset_case();
    resampler_case c;
    c = new("resampler_reset", 64'd6_000_000, 1500, 32'h4242_4242);
    c.add_segment(c.start, 15.5, 0.01);
    c.reset_after = c.slots;
    c.restart_gap = 1000;
    c.restart_slots = 1500;
    c.restart_start = ((c.first_count + 2500 + 556) & ~longint'(511)) + 512;
    c.add_segment(c.restart_start, -33.3, -0.02);
    return c;
  endfunction

  // Random segments, jumps and fill bursts on a fixed seed
  function automatic resampler_case random_case();
    resampler_case c;
    real delay;
    real inc;
    c = new("resampler_random", 64'h0000_7fff_ffff_0000, 8000, 32'hdead_beef);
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

  initial begin
    failures = 0;
    rst_n = 1'b0;
    sw = '0;
    step = '0;
    inject = '0;
    time_base = '0;
    sample = '0;
    fill = 1'b0;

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

    if (failures != 0) $fatal(1, "resampler: %0d test cases failed", failures);
    $display("resampler: all test cases passed");
    $finish;
  end

endmodule
