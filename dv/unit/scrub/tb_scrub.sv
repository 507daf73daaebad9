// Scrubber testbench

module tb_scrub;

  localparam int unsigned NumStreams = 2;
  localparam int unsigned NumLanes = 3;
  localparam int unsigned Guard = 16;

  // Lanes: stream, depth, data width, scrubbed
  localparam int unsigned LaneStream[NumLanes] = '{0, 1, 0};
  localparam int unsigned LaneDepth[NumLanes] = '{48, 64, 32};

  logic                         clk;
  logic                         rst_n;
  logic        [           3:0] rate;
  logic                         ready;
  logic        [NumStreams-1:0] step;

  int unsigned                  load;
  int unsigned                  write;
  int unsigned                  error;
  int unsigned                  hazard;
  bit                           quiet;
  bit                           inject_hold;
  bit                           bounded;
  int unsigned                  bound           [NumLanes];
  int unsigned                  failures        [NumLanes];
  int unsigned                  sec_seen        [NumLanes];
  int unsigned                  ded_seen        [NumLanes];
  int unsigned                  fixed           [NumLanes];
  int unsigned                  hazard_writes   [NumLanes];
  int unsigned                  scrub_reads     [NumLanes];
  int unsigned                  walker_failures;
  int unsigned                  steps_seen;
  int unsigned                  total_failures;

  initial clk = 1'b0;
  always #8 clk = ~clk;

  ebc_scrub #(
      .NumStreams(NumStreams)
  ) u_walker (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .rate_i (rate),
      .ready_i(ready),
      .step_o (step)
  );

  // Bound per lane, one pass of its depth at this rate
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      bound[lane] = bounded ? (LaneDepth[lane] + 1) * NumStreams * (1 << rate) + Guard : 0;
    end
  end

  tb_scrub_lane #(
      .DataWidth(24),
      .Depth    (LaneDepth[0]),
      .Scrub    (1'b1),
      .Lane     (0)
  ) u_lane0 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .step_i         (step[LaneStream[0]]),
      .load_i         (load),
      .write_i        (write),
      .error_i        (error),
      .hazard_i       (hazard),
      .bound_i        (bound[0]),
      .quiet_i        (quiet),
      .inject_hold_i  (inject_hold),
      .failures_o     (failures[0]),
      .sec_seen_o     (sec_seen[0]),
      .ded_seen_o     (ded_seen[0]),
      .fixed_o        (fixed[0]),
      .hazard_writes_o(hazard_writes[0]),
      .scrub_reads_o  (scrub_reads[0])
  );

  tb_scrub_lane #(
      .DataWidth(16),
      .Depth    (LaneDepth[1]),
      .Scrub    (1'b1),
      .Lane     (1)
  ) u_lane1 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .step_i         (step[LaneStream[1]]),
      .load_i         (load),
      .write_i        (write),
      .error_i        (error),
      .hazard_i       (hazard),
      .bound_i        (bound[1]),
      .quiet_i        (quiet),
      .inject_hold_i  (inject_hold),
      .failures_o     (failures[1]),
      .sec_seen_o     (sec_seen[1]),
      .ded_seen_o     (ded_seen[1]),
      .fixed_o        (fixed[1]),
      .hazard_writes_o(hazard_writes[1]),
      .scrub_reads_o  (scrub_reads[1])
  );

  tb_scrub_lane #(
      .DataWidth(20),
      .Depth    (LaneDepth[2]),
      .Scrub    (1'b0),
      .Lane     (2)
  ) u_lane2 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .step_i         (step[LaneStream[2]]),
      .load_i         (load),
      .write_i        (write),
      .error_i        (error),
      .hazard_i       (0),
      .bound_i        (0),
      .quiet_i        (quiet),
      .inject_hold_i  (inject_hold),
      .failures_o     (failures[2]),
      .sec_seen_o     (sec_seen[2]),
      .ded_seen_o     (ded_seen[2]),
      .fixed_o        (fixed[2]),
      .hazard_writes_o(hazard_writes[2]),
      .scrub_reads_o  (scrub_reads[2])
  );

  // Check the walker, one step every 2^rate cycles to the streams in turn. The
  // first interval after a rate change is free, because the cycle count runs on.
  longint       cycle;
  longint       last_step;
  int           last_stream;
  logic   [3:0] last_rate;
  int           settle;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n || rate != last_rate || !ready) begin
      last_step   <= -1;
      last_stream <= -1;
      settle      <= 2;
    end else if (step != '0) begin
      steps_seen++;
      if (settle != 0) begin
        settle <= settle - 1;
      end else if (rate == 0) begin
        walker_failures++;
        $display("tb_scrub: cycle %0d: step while the rate is 0", cycle);
      end
      if ($countones(step) != 1) begin
        walker_failures++;
        $display("tb_scrub: cycle %0d: steps %b are not one-hot", cycle, step);
      end
      if (settle == 0 && last_step >= 0 && cycle - last_step != (longint'(1) << rate)) begin
        walker_failures++;
        $display("tb_scrub: cycle %0d: step %0d cycles after the last, rate %0d", cycle,
                 cycle - last_step, rate);
      end
      if (last_stream >= 0 && step != NumStreams'(1 << ((last_stream + 1) % NumStreams))) begin
        walker_failures++;
        $display("tb_scrub: cycle %0d: step %b after stream %0d", cycle, step, last_stream);
      end
      last_step <= cycle;
      for (int s = 0; s < NumStreams; s++) begin
        if (step[s]) begin
          last_stream <= s;
        end
      end
    end
    last_rate <= rate;
  end

  // Check the start after each reset. With the rate held, the first step
  // comes within 2^rate + 1 cycles of the first cycle with every RAM ready.
  bit                start_open;
  bit                start_rate_held;
  logic        [3:0] start_rate;
  longint            start_cycle;
  longint            start_ready;
  int unsigned       start_index;
  int unsigned       start_steps;
  int unsigned       start_failures;
  int unsigned       start_failures_before;

  function automatic bit scrub_access();
    return (u_lane0.init_done && u_lane0.u_ram.array_req && !u_lane0.req) ||
        (u_lane1.init_done && u_lane1.u_ram.array_req && !u_lane1.req) ||
        (u_lane2.init_done && u_lane2.u_ram.array_req && !u_lane2.req);
  endfunction

  function automatic void start_fail(string text);
    start_failures++;
    $display("tb_scrub: reset %0d, cycle %0d after it: %s", start_index, start_cycle, text);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!start_open || start_cycle != 0) begin
        start_index++;
        start_failures_before = start_failures;
      end
      start_open = 1'b1;
      start_rate_held = 1'b1;
      start_rate = rate;
      start_cycle = 0;
      start_ready = -1;
    end else if (start_open) begin
      start_cycle++;
      if (rate != start_rate) begin
        start_rate_held = 1'b0;
      end
      if (ready && start_ready < 0) begin
        start_ready = start_cycle;
      end
      if (scrub_access()) begin
        start_fail("scrub access before the first step");
      end

      // Close the check at the first step, or when the step is overdue
      if (step != '0) begin
        start_open = 1'b0;
        start_steps++;
        if (start_ready < 0) begin
          start_fail("step before every RAM has finished its clear");
        end else begin
          $display("tb_scrub: first step after reset %0d, %0d cycles after the clear at rate %0d",
                   start_index, start_cycle - start_ready, rate);
          if (start_rate_held && rate == 0) begin
            start_fail("step at rate 0");
          end else if (start_rate_held && start_cycle - start_ready > (longint'(1) << rate) + 1)
          begin
            start_fail("first step later than 2^rate + 1 cycles after the clear");
          end
        end
      end else if (start_rate_held && rate != 0 && start_ready >= 0 &&
                   start_cycle - start_ready > (longint'(1) << rate) + 1) begin
        start_open = 1'b0;
        start_fail("no step within 2^rate + 1 cycles after the clear");
      end
      if (!start_open) begin
        $display("TEST scrub.start%0d %s", start_index,
                 start_failures == start_failures_before ? "PASS" : "FAIL");
      end
    end
  end

  // Merge of the per-stream error events, checked by counting
  ebc_pkg::ecc_event_t [3:0] merge_in;
  ebc_pkg::ecc_event_t       merge_out;
  longint unsigned           merge_sec_in;
  longint unsigned           merge_ded_in;
  longint unsigned           merge_sec_out;
  longint unsigned           merge_ded_out;
  int unsigned               merge_failures;
  bit                        merge_hold;
  bit                        expect_ded;
  logic [19:0]               expect_addr;

  ebc_ecc_merge #(
      .NumSources(4)
  ) u_merge (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .events_i(merge_in),
      .event_o (merge_out)
  );

  // Check the address one cycle later, because the merge registers its output
  always @(posedge clk) begin
    if (rst_n) begin
      int lowest_ded;
      lowest_ded = -1;
      for (int source = 3; source >= 0; source--) begin
        merge_sec_in += longint'(merge_in[source].sec);
        merge_ded_in += longint'(merge_in[source].ded);
        if (merge_in[source].ded) lowest_ded = source;
      end
      merge_sec_out += longint'(merge_out.sec);
      merge_ded_out += longint'(merge_out.ded);
      if (expect_ded && merge_out.addr != expect_addr) begin
        merge_failures++;
        $display("tb_scrub: merge address %0d, expected %0d", merge_out.addr, expect_addr);
      end
      expect_ded  = lowest_ded >= 0;
      expect_addr = expect_ded ? merge_in[lowest_ded].addr : '0;
    end else begin
      expect_ded = 1'b0;
    end
  end

  always @(negedge clk) begin
    for (int source = 0; source < 4; source++) begin
      merge_in[source].sec  = rst_n && !quiet && !merge_hold && ($urandom % 100) < 3;
      merge_in[source].ded  = rst_n && !quiet && !merge_hold && ($urandom % 100) < 2;
      merge_in[source].addr = 20'($urandom);
    end
  end

  function automatic int unsigned sum(int unsigned values[NumLanes]);
    int unsigned total = 0;
    foreach (values[lane]) total += values[lane];
    return total;
  endfunction

  // Run one phase and report it
  task automatic phase(string name, int unsigned phase_rate, int unsigned cycles,
                       int unsigned phase_load, int unsigned phase_write, int unsigned phase_error,
                       int unsigned phase_hazard, bit phase_bounded, bit phase_quiet);
    int unsigned failures_before;
    int unsigned reads_before;
    int unsigned fixed_before;
    int unsigned sec_before;
    int unsigned ded_before;
    int unsigned walker_before;

    failures_before = sum(failures);
    reads_before = sum(scrub_reads);
    fixed_before = sum(fixed);
    sec_before = sum(sec_seen);
    ded_before = sum(ded_seen);
    walker_before = walker_failures;
    $display("tb_scrub: phase %s, rate %0d, %0d cycles", name, phase_rate, cycles);
    @(negedge clk);
    rate = 4'(phase_rate);
    load = phase_load;
    write = phase_write;
    error = phase_error;
    hazard = phase_hazard;
    bounded = phase_bounded;
    quiet = phase_quiet;
    repeat (cycles) @(posedge clk);
    $display("tb_scrub: phase %s: %0d scrub reads, %0d SEC, %0d DED, %0d write-backs", name, sum(
             scrub_reads) - reads_before, sum(sec_seen) - sec_before, sum(ded_seen) - ded_before,
             sum(fixed) - fixed_before);
    if (phase_rate == 0 && sum(scrub_reads) != reads_before) begin
      $display("tb_scrub: phase %s: the scrubber read with the rate at 0", name);
      failures[0]++;
    end
    if (phase_rate != 0 && sum(scrub_reads) == reads_before) begin
      $display("tb_scrub: phase %s: no scrub read", name);
      failures[0]++;
    end
    if (sum(failures) == failures_before && walker_failures == walker_before) begin
      $display("TEST scrub.%s PASS", name);
    end else begin
      $display("TEST scrub.%s FAIL", name);
    end
  endtask

  // Reset with the rate held and wait for the first step
  task automatic reset_start(string name, int unsigned start_rate_value);
    int unsigned steps_before;

    steps_before = start_steps;
    $display("tb_scrub: phase %s, reset at rate %0d", name, start_rate_value);
    @(negedge clk);
    rate = 4'(start_rate_value);
    load = 0;
    hazard = 0;
    bounded = 1'b0;
    quiet = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait (u_lane0.init_done && u_lane1.init_done && u_lane2.init_done);
    repeat ((1 << start_rate_value) + 8) @(posedge clk);
    if (start_steps == steps_before) begin
      $display("tb_scrub: phase %s: no step after the reset", name);
      $display("TEST scrub.%s FAIL", name);
      start_failures++;
    end
  endtask

  initial begin
    rst_n = 1'b1;
    rate = '0;
    load = 0;
    write = 0;
    error = 0;
    hazard = 0;
    quiet = 1'b1;
    inject_hold = 1'b0;
    bounded = 1'b0;
    cycle = 0;
    last_rate = '0;
    walker_failures = 0;
    merge_sec_in = 0;
    merge_ded_in = 0;
    merge_sec_out = 0;
    merge_ded_out = 0;
    merge_failures = 0;
    merge_hold = 1'b0;
    steps_seen = 0;
    start_index = 0;
    start_steps = 0;
    start_failures = 0;
    start_failures_before = 0;
    start_open = 1'b0;
    start_cycle = 0;
    // Lower the reset before the first edge so that no assertion sees random state
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (u_lane0.init_done && u_lane1.init_done && u_lane2.init_done);

    phase("off", 0, 4000, 50, 40, 20, 0, 1'b0, 1'b0);
    phase("errors", 3, 30000, 40, 30, 15, 0, 1'b1, 1'b0);
    phase("hazard", 3, 30000, 40, 30, 15, 60, 1'b1, 1'b0);
    phase("slow", 6, 40000, 40, 30, 5, 20, 1'b1, 1'b0);
    phase("fast", 1, 20000, 30, 30, 15, 40, 1'b0, 1'b0);

    // Keep the injection on, so that every user write stores a flipped bit
    inject_hold = 1'b1;
    phase("inject_held", 3, 20000, 40, 30, 0, 0, 1'b1, 1'b0);
    inject_hold = 1'b0;
    phase("busy", 3, 20000, 90, 30, 15, 20, 1'b0, 1'b0);

    // Reset in mid-traffic, then scrub the cleared RAMs
    // Let the merge backlog drain first, because a reset drops it
    $display("tb_scrub: reset in mid-traffic");
    merge_hold = 1'b1;
    repeat (40) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    merge_hold = 1'b0;
    wait (u_lane0.init_done && u_lane1.init_done && u_lane2.init_done);
    phase("after_reset", 4, 30000, 40, 30, 15, 30, 1'b1, 1'b0);
    phase("quiet", 2, 3000, 0, 0, 0, 0, 1'b1, 1'b1);

    // Every merged event must come out once the backlog has drained
    $display("tb_scrub: merge took %0d SEC and %0d DED, passed %0d and %0d", merge_sec_in,
             merge_ded_in, merge_sec_out, merge_ded_out);
    if (merge_sec_in != merge_sec_out || merge_ded_in != merge_ded_out || merge_failures != 0) begin
      $display("TEST scrub.merge FAIL");
      merge_failures++;
    end else begin
      $display("TEST scrub.merge PASS");
    end
    // Reset at the reset value of SCRUB_CFG.rate and at a fast rate
    reset_start("start_rate10", 10);
    reset_start("start_rate2", 2);

    // Check that each of the four resets was followed by a step
    if (start_steps < 4) begin
      $display("tb_scrub: only %0d starts after reset were checked", start_steps);
      start_failures++;
    end
    total_failures = sum(failures) + walker_failures + merge_failures + start_failures;
    if (steps_seen == 0 || sum(fixed) == 0 || sum(ded_seen) == 0 || sum(hazard_writes) == 0) begin
      $display("tb_scrub: missing activity: %0d steps, %0d write-backs, %0d DED, %0d hazard writes",
               steps_seen, sum(fixed), sum(ded_seen), sum(hazard_writes));
      total_failures++;
    end
    $display(
        "tb_scrub: %0d steps, %0d write-backs, %0d DED reports, %0d hazard writes, %0d failures",
        steps_seen, sum(fixed), sum(ded_seen), sum(hazard_writes), total_failures);
    if (total_failures == 0) begin
      $display("TEST scrub PASS");
    end else begin
      $display("TEST scrub FAIL");
    end
    $finish;
  end

  // Start the walker when every RAM has finished its clear, as the top level does
  assign ready = u_lane0.init_done && u_lane1.init_done && u_lane2.init_done;

endmodule
