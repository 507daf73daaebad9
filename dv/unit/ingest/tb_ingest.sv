// Ingest unit testbench

module tb_ingest;

  import ebc_pkg::*;

  typedef longint unsigned ucount_t;

  localparam int unsigned NumStreams = 4;
  localparam longint unsigned CountBase = 64'h0000_0001_ffff_f000;
  localparam longint SlotTime = 28;
  localparam longint CoreTime = 16;
  localparam int RamClearCycles = 20;
  localparam int LateLimit = 4;
  localparam longint TakeMargin = 20 * CoreTime;
  localparam longint QuietBefore = 200;
  localparam longint QuietAfter = 400;
  localparam longint Forever = 64'h7fff_ffff_ffff_ffff;

  typedef struct {
    longint          arm;
    longint          first;
    longint unsigned t0;
    longint unsigned lock_count;
    longint          stop;
  } lock_run_t;

  typedef struct {
    longint start;
    longint stop;
  } quiet_t;

  // Clocks, resets and the unit under test
  logic                  clk_core;
  logic                  clk_ingest;
  logic                  rst_core_n;
  logic                  rst_ingest_n;
  logic                  ram_ready;
  logic                  tvalid;
  logic                  tready;
  logic           [63:0] tdata;
  logic           [63:0] tuser;
  logic                  tlast;
  ingest_cfg_t           cfg;
  timebase_t             time_base;
  ingest_slot_t          slot;
  ingest_status_t        status;

  initial clk_core = 1'b0;
  always #8 clk_core = ~clk_core;
  int ingest_phase = 0;

  // Start the ingest clock at a chosen phase against the core clock
  initial begin
    clk_ingest = 1'b0;
    void'($value$plusargs("phase=%d", ingest_phase));
    #(ingest_phase);
    forever #14 clk_ingest = ~clk_ingest;
  end

  ebc_ingest #(
      .NumStreams(NumStreams)
  ) dut (
      .clk_ingest_i   (clk_ingest),
      .rst_ingest_ni  (rst_ingest_n),
      .clk_core_i     (clk_core),
      .rst_core_ni    (rst_core_n),
      .ram_ready_i    (ram_ready),
      .s_axis_tvalid_i(tvalid),
      .s_axis_tready_o(tready),
      .s_axis_tdata_i (tdata),
      .s_axis_tuser_i (tuser),
      .s_axis_tlast_i (tlast),
      .cfg_i          (cfg),
      .time_o         (time_base),
      .slot_o         (slot),
      .status_o       (status)
  );

  string test_name = "";
  int    errors = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) begin
      $display("[%0t] ERROR %s", $time, text);
    end
  endfunction

  // Sample values carried for a count
  function automatic logic [63:0] sample_of(longint unsigned count);
    logic [63:0] mixed;
    mixed = count * 64'h9e37_79b9_7f4a_7c15;
    return mixed ^ (mixed >> 29) ^ 64'h5a5a_0f0f_3c3c_a5a5;
  endfunction

  // Gateway model: count c is due at ingest cycle (c - CountBase) + offset + delay
  longint          gw_cycle = 0;
  longint          gw_offset = 0;
  longint          gw_delay = 0;
  longint          gw_burst_delay = 0;
  int              gw_burst_packets = 0;
  int              gw_len = 0;
  int              gw_skip = 0;
  bit              gw_run = 1'b0;
  bit              gw_resume = 1'b0;
  bit              gw_in_packet = 1'b0;
  int              gw_beat = 0;
  longint          gw_packet_delay = 0;
  longint unsigned gw_next = 0;
  longint unsigned gw_rewind = 0;
  longint unsigned gw_shift = 0;
  longint unsigned gw_resume_count = 0;
  longint unsigned gw_skipped_counts = 0;
  int              gw_late_skips = 0;

  // Beats driven by a test task instead of the gateway, logged in the order presented
  bit              manual = 1'b0;
  longint unsigned manual_counts            [$];

  // Mirror of the ingest packet rules, and the first TREADY cycle it predicts
  bit              mirror_in_packet = 1'b0;
  bit              mirror_held = 1'b0;
  bit              mirror_discard = 1'b0;
  int              release_edges = 0;
  int              ready_edges = 0;
  bit              ready_predicted_q = 1'b0;
  bit              ready_checked = 1'b0;
  longint          release_cycle = 0;
  longint          ready_cycle = 0;
  longint          first_ready_edge = 0;

  // Beat log
  longint          written_time             [longint unsigned];
  bit              taken                    [longint unsigned];
  longint unsigned eligible_starts          [$];
  longint          eligible_times           [$];
  longint unsigned held_starts              [$];
  longint          accepted = 0;
  longint          written = 0;
  longint          tb_overflow = 0;
  longint          tready_low_cycles = 0;
  bit              ready_seen = 1'b0;
  int              max_level = 0;

  function automatic longint due_cycle(longint unsigned count, longint delay);
    return longint'(count - CountBase) + gw_offset + delay;
  endfunction

  function automatic longint unsigned count_due_now(longint cycle);
    return CountBase + ucount_t'(cycle - gw_offset - gw_delay);
  endfunction

  task automatic present_beat();
    longint unsigned count;
    count = gw_next + ucount_t'(gw_beat) - gw_shift;
    tvalid <= 1'b1;
    tdata  <= sample_of(count);
    tuser  <= (gw_beat == 0) ? count : ~count;
    tlast  <= (gw_beat == gw_len - 1);
  endtask

  always @(posedge clk_ingest) begin
    bit              handshake;
    bit              first;
    bit              keep;
    bit              resets_high;
    longint unsigned count;
    longint          late;

    gw_cycle++;
    handshake   = tvalid && tready;
    resets_high = rst_ingest_n && rst_core_n;

    // Check TREADY against the predicted first cycle. The first two edges are skipped
    // because a flop that starts at a random value is reset only by its first clock edge.
    if (gw_cycle > 2) begin
      if (!resets_high && tready) begin
        fail("TREADY high during reset");
      end
      if (ready_predicted_q && !ready_checked) begin
        ready_checked = 1'b1;
        first_ready_edge = gw_cycle;
        if (!tready) begin
          fail("TREADY low in the predicted first cycle");
        end
      end else if (!ready_predicted_q && tready) begin
        fail("TREADY high before the predicted first cycle");
      end
    end else begin
      ready_checked = ready_predicted_q;
    end

    // Count cycles of backpressure after TREADY first rose
    if (!resets_high) begin
      ready_seen = 1'b0;
    end else if (tready) begin
      ready_seen = 1'b1;
    end
    if (ready_seen && resets_high && !tready) begin
      tready_low_cycles++;
      if (tvalid) begin
        tb_overflow++;
      end
    end
    if (dut.write_rst_n && int'(dut.u_data_fifo.wr_level_o) > max_level) begin
      max_level = int'(dut.u_data_fifo.wr_level_o);
    end

    // Follow the packet rules
    if (!resets_high) begin
      mirror_in_packet = 1'b0;
      mirror_discard = 1'b0;
      mirror_held = 1'b0;
    end
    if (handshake) begin
      count = manual ? manual_counts.pop_front() : gw_next + ucount_t'(gw_beat) - gw_shift;
      first = !mirror_in_packet;
      keep  = first ? !mirror_held : !mirror_discard;
      if (first) begin
        mirror_discard = mirror_held;
        if (mirror_held) begin
          held_starts.push_back(count);
        end else begin
          eligible_starts.push_back(count);
          eligible_times.push_back($time);
        end
      end
      mirror_in_packet = !tlast;
      mirror_held = 1'b0;
      accepted++;
      if (keep) begin
        written++;
        written_time[count] = $time;
      end
    end else if (tvalid && !tready && !mirror_in_packet) begin
      mirror_held = 1'b1;
    end

    // Predict TREADY from the reset and RAM-ready edges
    if (!resets_high) begin
      release_edges = 0;
      ready_edges   = 0;
      ready_checked = 1'b0;
    end else if (release_edges < 2) begin
      release_edges++;
      if (release_edges == 1) begin
        release_cycle = gw_cycle;
      end
    end else if (ram_ready) begin
      if (ready_edges < 3) begin
        ready_edges++;
        if (ready_edges == 1) begin
          ready_cycle = gw_cycle;
        end
      end
    end else begin
      ready_edges = 0;
    end
    ready_predicted_q = (ready_edges == 3);

    // Advance the gateway
    if (manual) begin
      // the test task drives the bus
    end else if (handshake) begin
      gw_beat++;
      if (gw_beat == gw_len) begin
        gw_in_packet = 1'b0;
        gw_next += ucount_t'(gw_len);
      end
    end
    if (manual || (tvalid && !tready)) begin
      // hold the beat, as AXI requires
    end else if (gw_in_packet) begin
      present_beat();
    end else if (gw_resume && ready_predicted_q) begin
      gw_resume = 1'b0;
      gw_run = 1'b1;
      gw_next = count_due_now(gw_cycle);
      gw_resume_count = gw_next;
      gw_packet_delay = gw_delay;
      gw_shift = 0;
      gw_in_packet = 1'b1;
      gw_beat = 0;
      present_beat();
    end else if (gw_run) begin
      forever begin
        gw_packet_delay = (gw_burst_packets > 0) ? gw_burst_delay : gw_delay;
        late = gw_cycle - due_cycle(gw_next, gw_packet_delay);
        if (gw_skip > 0 || late > LateLimit) begin
          if (gw_skip > 0) begin
            gw_skip--;
          end else begin
            gw_late_skips++;
          end
          if (gw_burst_packets > 0) begin
            gw_burst_packets--;
          end
          gw_skipped_counts += ucount_t'(gw_len);
          gw_next += ucount_t'(gw_len);
        end else begin
          break;
        end
      end
      if (late >= 0) begin
        if (gw_burst_packets > 0) begin
          gw_burst_packets--;
        end

        // Send a requested packet with counts from the past
        gw_shift = gw_rewind;
        gw_rewind = 0;
        gw_in_packet = 1'b1;
        gw_beat = 0;
        present_beat();
      end else begin
        tvalid <= 1'b0;
      end
    end else begin
      tvalid <= 1'b0;
    end
  end

  // Lock runs, arming events and quiet windows
  lock_run_t runs            [$];
  quiet_t    quiet           [$];
  longint    arm_time = 0;
  bit        run_open = 1'b0;

  function automatic longint floor_div(longint value, longint divisor);
    longint result;
    result = value / divisor;
    if ((value % divisor != 0) && (value < 0)) begin
      result--;
    end
    return result;
  endfunction

  function automatic longint unsigned time_at(lock_run_t run, longint at);
    return run.t0 + ucount_t'(floor_div(at - run.first, SlotTime));
  endfunction

  function automatic bit disturbed(longint start, longint stop);
    foreach (quiet[index]) begin
      if ((quiet[index].stop >= start) && (quiet[index].start <= stop)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int run_of(longint at);
    for (int index = runs.size() - 1; index >= 0; index--) begin
      if ((runs[index].arm <= at) && (at < runs[index].stop)) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic bit must_take(lock_run_t run, longint unsigned count, longint at,
                                   longint slot_time);
    longint lead;
    if (count < run.lock_count || at < run.arm) begin
      return 1'b0;
    end
    if (slot_time - at < TakeMargin || disturbed(at - QuietBefore, slot_time)) begin
      return 1'b0;
    end
    lead = longint'(count - time_at(run, at));
    return lead <= 60;
  endfunction

  // Core-side monitor
  longint          core_cycle = 0;
  longint unsigned last_count = 0;
  bit              last_valid = 1'b0;
  bit              locked_q = 1'b0;
  longint          slots_seen = 0;
  longint          fills_seen = 0;
  longint          fills_unwritten = 0;
  longint          fills_ambiguous = 0;
  longint          takes_seen = 0;
  longint          stale_pulses = 0;
  longint          window_pulses = 0;
  longint          fill_pulses = 0;
  longint          overflow_pulses = 0;
  longint          lol_pulses = 0;
  longint          first_lol_time = 0;
  bit              measuring = 1'b0;
  longint          stale_run = 0;
  longint          window_run = 0;
  longint          fill_run = 0;
  bit              relock_seen = 1'b0;

  // Sizes of the ingest specification and of the count-FIFO case
  localparam int CountEntries = 32;
  localparam int StartEntries = 16;
  localparam int LockWindow = 64;
  localparam int BlockBeats = 12;
  localparam int FillPackets = 36;
  localparam int StalePacket = 10;
  localparam int EarlyPacket = 20;

  typedef enum int {
    FateTaken,
    FateStale,
    FateOutOfWindow,
    FateWriteDrop
  } fate_t;

  // Beats of the count-FIFO case in the order presented, and their predicted fates
  longint unsigned case_counts                 [$];
  bit              case_firsts                 [$];
  fate_t           case_fates                  [$];
  bit              write_drop_counts           [longint unsigned];

  // Write-side drops of the count-FIFO case leave written beats untaken
  bit              write_drops_expected = 1'b0;
  longint          fills_written = 0;
  longint          allowed_unaccounted = 0;
  longint          stale_off_slot = 0;

  always @(posedge clk_core) begin
    longint unsigned count;
    core_cycle++;
    if (!rst_core_n) begin
      locked_q   = 1'b0;
      last_valid = 1'b0;
    end else begin
      if (status.stale) stale_pulses++;
      if (status.stale && !(time_base.locked && time_base.slot)) stale_off_slot++;
      if (status.out_of_window) window_pulses++;
      if (status.filled) fill_pulses++;
      if (status.overflow) overflow_pulses++;
      if (status.loss_of_lock && measuring) begin
        lol_pulses++;
        if (first_lol_time < 0) first_lol_time = $time;
      end
      if (status.locked != time_base.locked) begin
        fail("status locked differs from time base locked");
      end

      // Model the loss-of-lock runs from the event pulses
      begin
        bit expect_lol;
        bit take_now;
        longint limit;
        limit = longint'(cfg.lol_limit);
        take_now = time_base.locked && time_base.slot && !slot.fill;
        expect_lol = 1'b0;
        if (relock_seen || take_now || !status.locked) begin
          stale_run  = 0;
          window_run = 0;
          fill_run   = 0;
        end else begin
          if (status.stale) begin
            stale_run++;
            expect_lol |= (stale_run == limit + 1);
          end
          if (status.out_of_window) begin
            window_run++;
            expect_lol |= (window_run == limit + 1);
          end
          if (status.filled) begin
            fill_run++;
            expect_lol |= (fill_run == limit + 1);
          end
        end
        if (status.loss_of_lock != expect_lol) begin
          fail($sformatf(
               "loss of lock %0b, run model expects %0b (runs %0d %0d %0d)",
               status.loss_of_lock,
               expect_lol,
               stale_run,
               window_run,
               fill_run
               ));
        end
        relock_seen = cfg.relock;
      end

      // Open a lock run when lock rises
      if (time_base.locked && !locked_q) begin
        lock_run_t run;
        if (!ram_ready) begin
          fail("locked before RAM ready");
        end
        run.arm = arm_time;
        run.first = $time;
        run.t0 = time_base.count;
        run.lock_count = time_base.count + ucount_t'(cfg.playout);
        run.stop = Forever;
        runs.push_back(run);
        run_open   = 1'b1;
        last_valid = 1'b0;
        $display("[%0t] locked: T0 %0h, lock count %0h", $time, run.t0, run.lock_count);
      end
      if (!time_base.locked && locked_q && run_open) begin
        runs[runs.size()-1].stop = $time;
        run_open = 1'b0;
        $display("[%0t] lock dropped", $time);
      end
      locked_q = time_base.locked;

      // Check every slot against the gateway log
      if (time_base.locked && time_base.slot) begin
        count = time_base.count;
        slots_seen++;
        if (last_valid && count != last_count + 1) begin
          fail($sformatf("T jumped from %0h to %0h", last_count, count));
        end
        last_count = count;
        last_valid = 1'b1;
        if (!slot.fill) begin
          takes_seen++;
          if (!written_time.exists(count)) begin
            fail($sformatf("count %0h taken but never written", count));
          end else if (slot.samples != sample_of(count)) begin
            fail($sformatf(
                 "count %0h carries %0h, expected %0h", count, slot.samples, sample_of(count)));
          end
          if (taken.exists(count)) begin
            fail($sformatf("count %0h taken twice", count));
          end
          taken[count] = 1'b1;
        end else begin
          if (slot.samples != '0) begin
            fail("filled slot carries data");
          end
          if (measuring) fills_seen++;
          if (!written_time.exists(count)) begin
            if (measuring) fills_unwritten++;
          end else if (write_drop_counts.exists(count) || write_drops_expected) begin
            if (measuring) fills_written++;
          end else if (must_take(runs[runs.size()-1], count, written_time[count], $time)) begin
            fail($sformatf(
                 "count %0h filled, written %0d ns before its slot",
                 count,
                 $time - written_time[count]
                 ));
          end else if (measuring) begin
            fills_ambiguous++;
          end
        end
      end
    end
  end

  // FIFO occupancy while locked and on time
  bit occupancy_check = 1'b0;
  property occupancy_p;
    @(posedge clk_ingest) disable iff (!occupancy_check) dut.u_data_fifo.wr_level_o < 7'd64;
  endproperty
  occupancy_a :
  assert property (occupancy_p)
  else fail("data FIFO full while locked and on time");

  // Stimulus helpers
  task automatic wait_samples(int samples);
    repeat (samples) @(posedge clk_ingest);
  endtask

  task automatic wait_core(int cycles);
    repeat (cycles) @(posedge clk_core);
  endtask

  task automatic wait_locked(int timeout);
    int waited;
    waited = 0;
    while (!time_base.locked && waited < timeout) begin
      @(posedge clk_core);
      waited++;
    end
    if (!time_base.locked) begin
      fail("no lock within the time-out");
    end
  endtask

  task automatic wait_beat(int beat, bit last_beat);
    int waited;
    waited = 0;
    do begin
      @(posedge clk_ingest);
      waited++;
    end while (!(tvalid && tready && (last_beat ? tlast : (gw_beat == beat))) && waited < 10000);
    if (waited >= 10000) fail("gateway never reached the beat");
  endtask

  task automatic core_reset(int samples, bit resume);
    quiet_t window;
    #1;
    window.start = $time;
    window.stop  = Forever;
    quiet.push_back(window);
    rst_core_n = 1'b0;
    ram_ready  = 1'b0;
    gw_resume  = resume;
    $display("[%0t] core reset for %0d samples", $time, samples);
    wait_samples(samples);
    @(posedge clk_core);
    rst_core_n <= 1'b1;
    arm_time = $time;
    wait_core(RamClearCycles);
    @(posedge clk_core);
    ram_ready <= 1'b1;
    quiet[quiet.size()-1].stop = $time + QuietAfter;
  endtask

  task automatic ingest_reset(int samples, bit resume);
    quiet_t window;
    #1;
    window.start = $time;
    window.stop  = Forever;
    quiet.push_back(window);
    rst_ingest_n = 1'b0;
    gw_resume = resume;
    $display("[%0t] ingest reset for %0d samples", $time, samples);
    wait_samples(samples);
    @(posedge clk_ingest);
    rst_ingest_n <= 1'b1;
    quiet[quiet.size()-1].stop = $time + QuietAfter;
  endtask

  task automatic relock_pulse();
    quiet_t window;
    @(posedge clk_core);
    cfg.relock <= 1'b1;
    @(posedge clk_core);
    cfg.relock <= 1'b0;
    arm_time = $time;
    window.start = $time;
    window.stop = $time + QuietAfter;
    quiet.push_back(window);
    $display("[%0t] relock", $time);
  endtask

  task automatic stop_gateway();
    gw_run = 1'b0;
    while (gw_in_packet) @(posedge clk_ingest);
    measuring = 1'b0;
    occupancy_check = 1'b0;
    wait_core(400);
  endtask

  task automatic start_up(int playout, int lol_limit, int packet_length);
    rst_core_n   = 1'b1;
    rst_ingest_n = 1'b1;
    #1;
    rst_core_n = 1'b0;
    rst_ingest_n = 1'b0;
    ram_ready = 1'b0;
    tvalid = 1'b0;
    tdata = '0;
    tuser = '0;
    tlast = 1'b0;
    cfg.relock = 1'b0;
    cfg.playout = 6'(playout);
    cfg.lol_limit = 16'(lol_limit);
    gw_len = packet_length;
    gw_offset = 200;
    gw_next = CountBase;
    gw_run = 1'b1;
    first_lol_time = -1;
    measuring = 1'b1;
    wait_samples(10);
    @(posedge clk_ingest);
    rst_ingest_n <= 1'b1;
    wait_core(4);
    @(posedge clk_core);
    rst_core_n <= 1'b1;
    arm_time = $time;
    wait_core(RamClearCycles);
    @(posedge clk_core);
    ram_ready <= 1'b1;
    wait_locked(4000);
  endtask

  // Expected lock: first eligible packet accepted after arming, or one in flight at a relock
  function automatic void check_lock(int index, longint unsigned forbidden);
    bit found;
    bit allowed;
    longint unsigned expected;
    if (index >= runs.size()) begin
      fail($sformatf("lock run %0d missing", index));
      return;
    end
    found = 1'b0;
    allowed = 1'b0;
    expected = 0;
    foreach (eligible_starts[start]) begin
      if (eligible_times[start] > runs[index].arm - QuietBefore &&
          eligible_times[start] <= runs[index].arm &&
          eligible_starts[start] == runs[index].lock_count) begin
        allowed = 1'b1;
      end
      if (!found && eligible_times[start] > runs[index].arm) begin
        found = 1'b1;
        expected = eligible_starts[start];
      end
    end
    foreach (eligible_starts[start]) begin
      if (eligible_starts[start] == runs[index].lock_count) begin
        $display("run %0d: lock seen %0d core cycles after its first beat was transferred", index,
                 (runs[index].first - eligible_times[start]) / CoreTime);
      end
    end
    if (!found) begin
      fail("no eligible packet after arming");
    end else if (runs[index].lock_count != expected && !allowed) begin
      fail($sformatf("run %0d locked to %0h, expected %0h", index, runs[index].lock_count, expected
           ));
    end
    if (forbidden != 0 && runs[index].lock_count <= forbidden) begin
      fail("locked at or before the packet held through reset");
    end
  endfunction

  // Account for every written beat
  longint must_stale = 0;
  longint must_window = 0;
  longint flushed = 0;
  longint prelock = 0;
  longint unaccounted = 0;

  function automatic void classify_beats();
    foreach (written_time[count]) begin
      int        index;
      lock_run_t run;
      longint    at;
      longint    slot_time;
      at = written_time[count];
      if (taken.exists(count)) continue;
      index = run_of(at);
      if (index < 0) begin
        unaccounted++;
        continue;
      end
      run = runs[index];
      slot_time = run.first + longint'(count - run.t0) * SlotTime;
      if (count < run.lock_count) begin
        prelock++;
      end else if (disturbed(
              at - QuietBefore, slot_time + QuietAfter
          ) || slot_time > run.stop) begin
        flushed++;
      end else if (longint'(count - time_at(run, at)) < -1) begin
        must_stale++;
      end else if (longint'(count - time_at(run, at)) > 72) begin
        must_window++;
      end else begin
        unaccounted++;
        if (unaccounted <= 5) begin
          $display("unaccounted beat %0h written at %0t, T then %0h", count, at, time_at(run, at));
        end
      end
    end
  endfunction

  function automatic void expect_range(string what, longint value, longint low, longint high);
    if (value < low || value > high) begin
      fail($sformatf("%s is %0d, expected %0d to %0d", what, value, low, high));
    end
  endfunction

  function automatic void report(bit conservation);
    classify_beats();
    $display("accepted %0d, written %0d, taken %0d, stale %0d, out of window %0d", accepted,
             written, takes_seen, stale_pulses, window_pulses);
    $display("fills %0d (unwritten %0d, ambiguous %0d), loss of lock %0d, overflow %0d",
             fills_seen, fills_unwritten, fills_ambiguous, lol_pulses, overflow_pulses);
    $display(
        "must stale %0d, must out of window %0d, flushed %0d, before lock %0d, unaccounted %0d",
        must_stale, must_window, flushed, prelock, unaccounted);
    $display("max FIFO level %0d, TREADY low cycles %0d, late skips %0d", max_level,
             tready_low_cycles, gw_late_skips);
    if (conservation && written != takes_seen + stale_pulses + window_pulses) begin
      fail("written beats are not all taken, stale or out of window");
    end
    if (stale_pulses < must_stale) fail("fewer stale drops than late beats");
    if (window_pulses < must_window) fail("fewer out-of-window drops than early beats");
    if (fill_pulses != slots_seen - takes_seen) fail("fill pulses differ from filled slots");
    expect_range("unaccounted beats", unaccounted, 0, allowed_unaccounted);
    expect_range("overflow pulses", overflow_pulses, tb_overflow, tb_overflow);
  endfunction

  // Tests
  task automatic test_gap();
    start_up(32, 256, 48);
    wait_samples(1500);
    gw_skip = 1;
    wait_samples(1000);
    gw_skip = 2;
    wait_samples(1500);
    stop_gateway();
    report(1'b1);
    check_lock(0, 0);
    expect_range("fills", fills_seen, 32 + 3 * 48, 32 + 3 * 48);
    expect_range("ambiguous fills", fills_ambiguous, 0, 0);
    expect_range("loss of lock", lol_pulses, 0, 0);
    expect_range("stale", stale_pulses, 0, 0);
  endtask

  task automatic test_late_burst();
    start_up(32, 300, 64);
    wait_samples(1500);
    gw_burst_delay   = 100;
    gw_burst_packets = 2;
    wait_samples(1500);
    stop_gateway();
    report(1'b1);
    check_lock(0, 0);
    expect_range("must-stale beats", must_stale, 128, 128);
    expect_range("stale", stale_pulses, must_stale, must_stale);
    expect_range("loss of lock", lol_pulses, 0, 0);
    expect_range("out of window", window_pulses, 0, 0);
  endtask

  task automatic test_latency_step();
    longint step_time;
    start_up(32, 100, 64);
    wait_samples(1500);
    wait_beat(0, 1'b1);
    gw_delay  = 40;
    step_time = $time;
    $display("[%0t] gateway latency +40 samples", $time);
    wait_samples(600);
    expect_range("loss of lock before relock", lol_pulses, 1, 2);
    if (first_lol_time >= 0) begin
      $display("loss of lock %0d samples after the step", (first_lol_time - step_time) / SlotTime);
    end
    lol_pulses = 0;
    relock_pulse();
    wait_samples(2000);
    stop_gateway();
    report(1'b0);
    check_lock(0, 0);
    check_lock(1, 0);
    expect_range("lock runs", runs.size(), 2, 2);
    expect_range("loss of lock after relock", lol_pulses, 0, 0);
  endtask

  task automatic test_early_step();
    start_up(32, 100, 64);
    wait_samples(1500);
    wait_beat(0, 1'b1);
    gw_delay = -100;
    $display("[%0t] gateway latency -100 samples", $time);
    wait_samples(600);
    expect_range("loss of lock before relock", lol_pulses, 1, 2);
    if (window_pulses < 100) fail("too few out-of-window drops after the early step");
    lol_pulses = 0;
    relock_pulse();
    wait_samples(2000);
    stop_gateway();
    report(1'b0);
    check_lock(0, 0);
    check_lock(1, 0);
    expect_range("lock runs", runs.size(), 2, 2);
    expect_range("loss of lock after relock", lol_pulses, 0, 0);
    expect_range("overflow", overflow_pulses, 0, 0);
  endtask

  task automatic test_overflow();
    start_up(48, 256, 64);
    wait_samples(1500);
    wait_beat(0, 1'b1);
    gw_delay = -30;
    $display("[%0t] gateway latency -30 samples", $time);
    wait_samples(1500);
    stop_gateway();
    report(1'b1);
    check_lock(0, 0);
    if (overflow_pulses == 0) fail("no overflow with the gateway 30 samples early");
    expect_range("lock runs", runs.size(), 1, 1);
    expect_range("out of window", window_pulses, 0, 0);
  endtask

  task automatic test_relock();
    start_up(32, 256, 64);
    wait_samples(1500);
    wait_beat(12, 1'b0);
    relock_pulse();
    wait_samples(1500);
    stop_gateway();
    report(1'b0);
    check_lock(0, 0);
    check_lock(1, 0);
    expect_range("lock runs", runs.size(), 2, 2);
    expect_range("loss of lock", lol_pulses, 0, 0);
    expect_range("stale", stale_pulses, 0, 0);
  endtask

  task automatic test_playout_max();
    start_up(48, 256, 64);
    wait_samples(200);
    occupancy_check = 1'b1;
    wait_samples(20000);
    stop_gateway();
    report(1'b1);
    check_lock(0, 0);
    expect_range("TREADY low cycles", tready_low_cycles, 0, 0);
    expect_range("overflow", overflow_pulses, 0, 0);
    expect_range("ambiguous fills", fills_ambiguous, 0, 0);
    expect_range("fills", fills_seen, 48, 48);
  endtask

  task automatic test_playout_small();
    start_up(4, 256, 64);
    wait_samples(3000);
    stop_gateway();
    report(1'b1);
    check_lock(0, 0);
    expect_range("fills", fills_seen, 4, 4);
    expect_range("stale", stale_pulses, 0, 0);
    expect_range("taken", takes_seen, written, written);
  endtask

  task automatic test_ingest_reset();
    start_up(32, 1000, 64);
    wait_samples(1500);
    wait_beat(20, 1'b0);
    ingest_reset(40, 1'b0);
    wait_samples(1500);
    stop_gateway();
    report(1'b0);
    check_lock(0, 0);
    expect_range("lock runs", runs.size(), 1, 1);
    expect_range("loss of lock", lol_pulses, 0, 0);
    expect_range("held packets", held_starts.size(), 1, 1);
  endtask

  task automatic test_core_reset(bit at_packet_start);
    longint fills_before;
    longint unsigned held;
    start_up(32, 256, 64);
    wait_samples(1500);
    if (at_packet_start) begin
      wait_beat(0, 1'b1);
    end else begin
      wait_beat(20, 1'b0);
    end
    fills_before = fills_seen;
    core_reset(40, 1'b0);
    wait_locked(4000);
    held = (held_starts.size() > 0) ? held_starts[0] : 0;
    wait_samples(1500);
    stop_gateway();
    report(1'b0);
    check_lock(0, 0);
    check_lock(1, held);
    expect_range("lock runs", runs.size(), 2, 2);
    expect_range("held packets", held_starts.size(), 1, 1);
    if (runs.size() == 2) begin
      $display("held packet %0h, relocked to %0h", held, runs[1].lock_count);
    end
    expect_range("fills after relock", fills_seen - fills_before, 32, 32);
    expect_range("loss of lock", lol_pulses, 0, 0);
  endtask

  task automatic test_first_cycle(bit core_domain);
    longint unsigned resumed;
    start_up(32, 1000, 64);
    wait_samples(1000);
    stop_gateway();
    measuring = 1'b1;
    if (core_domain) begin
      core_reset(40, 1'b1);
    end else begin
      ingest_reset(40, 1'b1);
    end
    wait (!gw_resume);
    resumed = gw_resume_count;
    @(posedge clk_ingest);
    @(posedge clk_ingest);
    if (!written_time.exists(resumed)) begin
      fail("beat presented in the first TREADY cycle was not written");
    end
    $display("first transfer at ingest edge R+%0d, E+%0d", first_ready_edge - release_cycle,
             first_ready_edge - ready_cycle);
    if (core_domain) begin
      wait_locked(4000);
    end
    wait_samples(1000);
    stop_gateway();
    report(1'b0);
    if (!taken.exists(resumed)) begin
      fail("first beat after reset was not taken");
    end
    if (core_domain) begin
      check_lock(1, 0);
      if (runs.size() > 1 && runs[1].lock_count != resumed) begin
        fail("did not lock to the packet sent in the first TREADY cycle");
      end
    end else begin
      expect_range("lock runs", runs.size(), 1, 1);
    end
    expect_range("held packets", held_starts.size(), 0, 0);
  endtask

  // One packet carries counts 2^20 samples in the past, far outside the head's exact range
  task automatic test_far_stale();
    start_up(32, 256, 64);
    wait_samples(1500);
    wait_beat(10, 1'b0);
    gw_rewind = 64'd1 << 20;
    $display("[%0t] next packet rewound by 2^20 samples", $time);
    wait_beat(0, 1'b1);
    wait_samples(1000);
    stop_gateway();
    report(1'b1);
    check_lock(0, 0);
    expect_range("stale", stale_pulses, 64, 64);
    expect_range("out of window", window_pulses, 0, 0);
    expect_range("fills", fills_seen, 32 + 64, 32 + 64);
    expect_range("loss of lock", lol_pulses, 0, 0);
  endtask

  // Relock twice in a gap, the second time while the flush pops, and lock on the packet after it
  task automatic test_relock_gap();
    start_up(48, 256, 64);
    wait_samples(1500);
    wait_beat(10, 1'b0);
    gw_skip = 1;
    wait_beat(0, 1'b1);
    wait_samples(12);
    relock_pulse();
    wait_core(2);
    relock_pulse();
    wait_locked(4000);
    wait_samples(1500);
    stop_gateway();
    report(1'b0);
    check_lock(0, 0);
    check_lock(1, 0);
    expect_range("lock runs", runs.size(), 2, 2);
    expect_range("loss of lock", lol_pulses, 0, 0);
    expect_range("stale", stale_pulses, 0, 0);
  endtask

  // Present one packet of consecutive counts from a test task, holding each beat until taken
  task automatic manual_packet(longint unsigned first, int beats, bit idle_after = 1'b1);
    for (int i = 0; i < beats; i++) begin
      manual_counts.push_back(first + ucount_t'(i));
      tvalid <= 1'b1;
      tdata  <= sample_of(first + ucount_t'(i));
      tuser  <= (i == 0) ? first : ~first;
      tlast  <= (i == beats - 1);
      do @(posedge clk_ingest); while (!tready);
    end
    if (idle_after) begin
      tvalid <= 1'b0;
      tlast  <= 1'b0;
    end
  endtask

  task automatic hand_over();
    gw_run = 1'b0;
    while (gw_in_packet) @(posedge clk_ingest);
    @(posedge clk_ingest);
    manual = 1'b1;
  endtask

  // Stale beats queued behind waiting ones must drain at one per core cycle, not one per slot
  task automatic test_stale_drain();
    longint unsigned now;
    longint stale_before;
    int taken_late;
    start_up(32, 1000, 64);
    wait_samples(1500);
    hand_over();
    now = time_base.count;
    stale_before = stale_pulses;
    $display("[%0t] 8 beats 40 ahead of T %0h, 56 stale beats, then 64 beats 92 ahead", $time, now);

    // The early packet holds the head while the stale one queues behind it
    manual_packet(now + 40, 8);
    manual_packet(now - 300, 56);

    // The last packet waits at the head only if the stale beats drained at one per cycle
    manual_packet(now + 92, 64);
    wait_samples(300);
    manual = 1'b0;
    stop_gateway();
    report(1'b1);
    taken_late = 0;
    for (int i = 0; i < 64; i++) if (!taken.exists(now + 92 + ucount_t'(i))) taken_late++;
    expect_range("stale drops of the queued packet", stale_pulses - stale_before, 56, 56);
    expect_range("beats of the last packet not taken", taken_late, 0, 0);
    if (stale_off_slot == 0) fail("no stale beat was dropped outside a slot cycle");
    $display("%0d of %0d stale drops fell in cycles without a slot", stale_off_slot,
             stale_pulses - stale_before);
  endtask

  // Hand over at playout 48 and let T pass the last gateway count
  task automatic drained_hand_over(output longint unsigned now, output longint window_before,
                                   output longint stale_before);
    start_up(48, 1000, 64);
    wait_samples(1500);
    hand_over();
    wait_samples(100);
    now = time_base.count;
    if (now < gw_next) fail($sformatf("T %0h has not passed the gateway count %0h", now, gw_next));
    window_before = window_pulses;
    stale_before  = stale_pulses;
  endtask

  function automatic void add_packet(longint unsigned first, int beats);
    for (int i = 0; i < beats; i++) begin
      case_counts.push_back(first + ucount_t'(i));
      case_firsts.push_back(i == 0);
    end
  endfunction

  // Predict every beat from the write-side and head rules of the ingest specification.
  // The blocking packet's first beat waits at the head, and the beats behind it are more than the
  // skid buffer holds, so only the blocking packet's entry leaves the count FIFO while the later
  // beats are written.
  function automatic void predict_fates(longint unsigned head_count);
    int              level;
    longint unsigned next_count;
    longint unsigned time_model;
    level = 0;
    next_count = case_counts[0] + ucount_t'(BlockBeats);
    case_fates.delete();
    foreach (case_counts[i]) begin
      case_fates.push_back(FateTaken);
      if (i < BlockBeats) continue;
      if (case_counts[i] != next_count) begin
        if (level == CountEntries) begin
          case_fates[i] = FateWriteDrop;
          continue;
        end
        level++;
      end else if (case_firsts[i] && level < StartEntries) begin
        level++;
      end
      next_count = case_counts[i] + 1;
    end

    // Judge each written beat against T when it reaches the head
    time_model = head_count;
    foreach (case_counts[i]) begin
      if (case_fates[i] == FateWriteDrop) continue;
      if (case_counts[i] < time_model) begin
        case_fates[i] = FateStale;
      end else if (case_counts[i] - time_model > LockWindow) begin
        case_fates[i] = FateOutOfWindow;
      end else begin
        time_model = case_counts[i] + 1;
      end
    end
  endfunction

  // A waiting head holds back one-beat packets with gaps until the count FIFO is full, and the
  // write side drops every further discontinuous beat
  task automatic test_count_fifo_full();
    longint unsigned now;
    longint unsigned head_count;
    longint unsigned time_at_last;
    longint window_before;
    longint stale_before;
    int expected[fate_t];
    int seen_taken;
    int wrong;
    drained_hand_over(now, window_before, stale_before);

    // Build the beats: a blocking packet 60 ahead of T, gapped one-beat packets with one stale and
    // one far early, and a two-beat packet
    head_count = now + 60;
    add_packet(head_count, BlockBeats);
    for (int i = 0; i < FillPackets; i++) begin
      if (i == StalePacket) add_packet(head_count - 200, 1);
      else if (i == EarlyPacket) add_packet(head_count + 500, 1);
      else add_packet(head_count + ucount_t'(BlockBeats + 3 * i), 1);
    end
    add_packet(head_count + ucount_t'(BlockBeats + 3 * FillPackets), 2);
    predict_fates(head_count);
    expected[FateTaken] = 0;
    expected[FateStale] = 0;
    expected[FateOutOfWindow] = 0;
    expected[FateWriteDrop] = 0;
    foreach (case_fates[i]) begin
      expected[case_fates[i]]++;
      if (case_fates[i] == FateWriteDrop) write_drop_counts[case_counts[i]] = 1'b1;
    end
    $display("[%0t] %0d beats from T %0h, expecting %0d taken, %0d stale, %0d out of window",
             $time, case_counts.size(), now, expected[FateTaken], expected[FateStale],
             expected[FateOutOfWindow]);
    $display("%0d beats expected to be dropped by the write side", expected[FateWriteDrop]);

    // Present the packets back to back
    for (int i = 0; i < case_counts.size(); i++) begin
      int beats;
      if (!case_firsts[i]) continue;
      beats = 1;
      while (i + beats < case_counts.size() && !case_firsts[i+beats]) beats++;
      manual_packet(case_counts[i], beats, i + beats == case_counts.size());
    end
    time_at_last = time_base.count;
    $display("[%0t] last beat written %0d samples before the head's slot", $time,
             longint'(head_count - time_at_last));
    if (time_at_last >= head_count) begin
      fail($sformatf(
           "stimulus: the head was taken before the count FIFO filled (T %0h)", time_at_last));
    end
    wait_samples(400);
    manual = 1'b0;
    stop_gateway();
    report(1'b1);

    // Check the fate of every beat and the drops by cause
    seen_taken = 0;
    wrong = 0;
    foreach (case_counts[i]) begin
      bit now_taken;
      if (case_fates[i] == FateStale) continue;
      now_taken = taken.exists(case_counts[i]);
      if (now_taken) seen_taken++;
      if (now_taken != (case_fates[i] == FateTaken) && wrong++ < 12) begin
        fail($sformatf(
             "beat %0d (count %0h) %s, expected %s",
             i,
             case_counts[i],
             now_taken ? "taken" : "not taken",
             case_fates[i].name()
             ));
      end
    end
    expect_range("beats taken", seen_taken, expected[FateTaken], expected[FateTaken]);
    expect_range("stale drops", stale_pulses - stale_before, expected[FateStale],
                 expected[FateStale]);
    expect_range("out-of-window drops, read and write side", window_pulses - window_before,
                 expected[FateOutOfWindow] + expected[FateWriteDrop],
                 expected[FateOutOfWindow] + expected[FateWriteDrop]);
    expect_range("fills of beats dropped by the write side", fills_written, expected[FateWriteDrop],
                 expected[FateWriteDrop]);
    expect_range("TREADY low cycles", tready_low_cycles, 0, 0);
    expect_range("overflow", overflow_pulses, 0, 0);
    expect_range("loss of lock", lol_pulses, 0, 0);
    $display("%0d taken, %0d stale, %0d out of window on both sides", seen_taken,
             stale_pulses - stale_before, window_pulses - window_before);
  endtask

  // 90 one-beat packets three counts apart from T + 24, sent once the gateway beats have left the
  // FIFO. A discontinuous beat that finds the count FIFO full is dropped as out of window, TREADY
  // stays high, and every other beat is taken.
  task automatic test_count_fifo_full_drained();
    longint unsigned now;
    longint window_before;
    longint stale_before;
    int taken_here;
    drained_hand_over(now, window_before, stale_before);
    write_drops_expected = 1'b1;
    $display("[%0t] 90 one-beat packets three counts apart from T %0h + 24, FIFO drained", $time,
             now);
    for (int i = 0; i < 90; i++) manual_packet(now + 24 + 3 * ucount_t'(i), 1, i == 89);
    wait_samples(400);
    manual = 1'b0;
    stop_gateway();
    allowed_unaccounted = window_pulses - window_before;
    report(1'b1);

    // Check every beat was taken or dropped as out of window
    taken_here = 0;
    for (int i = 0; i < 90; i++) begin
      if (taken.exists(now + 24 + 3 * ucount_t'(i))) taken_here++;
    end
    if (window_pulses == window_before) fail("no beat was dropped with the count FIFO full");
    expect_range("stale drops", stale_pulses - stale_before, 0, 0);
    expect_range("beats taken or dropped as out of window",
                 taken_here + window_pulses - window_before, 90, 90);
    expect_range("TREADY low cycles", tready_low_cycles, 0, 0);
    expect_range("fills of written beats", fills_written, window_pulses - window_before,
                 window_pulses - window_before);
    $display("%0d taken, %0d out of window, %0d stale", taken_here, window_pulses - window_before,
             stale_pulses - stale_before);
  endtask

  // The one-beat packets of count_fifo_full_drained sent while gateway beats up to about T + 50
  // are still queued, so the first of them repeat queued counts and go stale at the head. Their
  // number depends on when each beat reaches the head, so the case checks that every written beat
  // is taken, stale or out of window, and that each untaken count has a drop.
  task automatic test_count_fifo_full_queued();
    longint unsigned now;
    longint window_before;
    longint stale_before;
    int taken_here;
    start_up(48, 1000, 64);
    wait_samples(1500);
    hand_over();
    now = time_base.count;
    window_before = window_pulses;
    stale_before = stale_pulses;
    write_drops_expected = 1'b1;
    $display("[%0t] 90 one-beat packets three counts apart from T %0h + 24, gateway beats queued",
             $time, now);
    for (int i = 0; i < 90; i++) manual_packet(now + 24 + 3 * ucount_t'(i), 1, i == 89);
    wait_samples(400);
    manual = 1'b0;
    stop_gateway();
    allowed_unaccounted = window_pulses - window_before;
    report(1'b1);

    // Check each untaken count has a drop and the FIFO did fill
    taken_here = 0;
    for (int i = 0; i < 90; i++) begin
      if (taken.exists(now + 24 + 3 * ucount_t'(i))) taken_here++;
    end
    if (window_pulses == window_before) fail("no beat was dropped with the count FIFO full");
    expect_range("untaken beats, against stale and out-of-window drops", 90 - taken_here, 0,
                 stale_pulses - stale_before + window_pulses - window_before);
    expect_range("TREADY low cycles", tready_low_cycles, 0, 0);
    $display("%0d taken, %0d out of window, %0d stale", taken_here, window_pulses - window_before,
             stale_pulses - stale_before);
  endtask

  initial begin
    errors = 0;
    occupancy_check = 1'b0;
    first_ready_edge = -1;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "gap";
    end
    $display("ingest test %s", test_name);
    fork
      begin
        case (test_name)
          "gap": test_gap();
          "late_burst": test_late_burst();
          "latency_step": test_latency_step();
          "early_step": test_early_step();
          "overflow": test_overflow();
          "relock": test_relock();
          "playout_max": test_playout_max();
          "playout_small": test_playout_small();
          "ingest_reset": test_ingest_reset();
          "core_reset": test_core_reset(1'b0);
          "held_beat": test_core_reset(1'b1);
          "first_cycle_core": test_first_cycle(1'b1);
          "first_cycle_ingest": test_first_cycle(1'b0);
          "far_stale": test_far_stale();
          "relock_gap": test_relock_gap();
          "stale_drain": test_stale_drain();
          "count_fifo_full": test_count_fifo_full();
          "count_fifo_full_drained": test_count_fifo_full_drained();
          "count_fifo_full_queued": test_count_fifo_full_queued();
          default: fail({"unknown test ", test_name});
        endcase
      end
      begin
        wait_core(100000);
        fail("cycle watchdog expired");
      end
    join_any
    if (ingest_phase != 0) begin
      test_name = $sformatf("%s_phase%0d", test_name, ingest_phase);
    end
    $display("TEST ingest_%s %s", test_name, errors == 0 ? "PASS" : "FAIL");
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
