// Four-node ring tests

class ebc_tb_test_ring;
  localparam longint unsigned CorePeriod = 16;

  string name;
  longint unsigned seed;
  ebc_tb_env envs[$];
  int unsigned num_nodes;
  int unsigned num_streams;
  int unsigned max_log2n;
  ebc_tb_ring ring;
  ebc_tb_prng prng;

  // Beam plan: roles by node ('H', 'M', 'T' or '-'), direction, format and launch delay
  string roles[ebc_pkg::NumBeams];
  int unsigned dirs[ebc_pkg::NumBeams];
  int unsigned formats[ebc_pkg::NumBeams];
  int unsigned launches[ebc_pkg::NumBeams];
  // Largest launch delay and deadline of the build
  int unsigned delay_limit;

  int unsigned deadline_base = 1000;
  int unsigned deadline_step = 800;
  ebc_pkg::beam_cfg_t plan[4][ebc_pkg::NumBeams];
  bit [9:0] planned = '0;

  longint unsigned starts[$];
  longint unsigned beams_at;
  longint unsigned land_after = 0;
  int unsigned stream_epoch = 16'h0C00;
  int unsigned log2n;

  // FFT schedule of every stream, or the length's default when negative
  int fft_schedule = -1;

  // Gain words loaded per stream at Nmax = 1,024
  int unsigned gain_words = 448;

  // The long form (+LONG) keeps the full waits. The CI form ends each wait at
  // the first count from which its checks still hold, so that the beams go off
  // at the first landing that the arm before them allows.
  bit long_form = 1'b0;

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    this.name = name;
    this.seed = seed;
    this.envs = envs;
    this.num_nodes = envs.size();
    this.num_streams = num_streams;
    this.max_log2n = max_log2n;
    this.log2n = max_log2n;
    delay_limit = ebc_ref_delay_limit(max_log2n);
    prng = new(mix64(seed ^ 64'h7269_6E67));
    long_form = $test$plusargs("LONG");
  endfunction

  // Wait of the CI form or of the long form
  function int unsigned span(int unsigned ci_value, int unsigned long_value);
    return long_form ? long_value : ci_value;
  endfunction

  static task run_named(string name, longint unsigned seed, ebc_tb_env envs[$],
                        int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_ring test;
    test = new(name, seed, envs, num_streams, max_log2n);
    test.body();
  endtask

  function longint unsigned nmax();
    return longint'(1) << max_log2n;
  endfunction

  task body();
    if (envs.size() != 4) begin
      ebc_tb_log::error($sformatf("%s needs the four-node harness", name));
      return;
    end
    case (name)
      "ring_basic": test_basic();
      "ring_skew_ded_crc": test_skew_ded_crc();
      "ring_late": test_late();
      "ring_stopped_member": test_stopped_member();
      "ring_link_outage": test_link_outage();
      "ring_nonmember": test_nonmember();
      "ring_five_beams_256": test_five_beams_256();
      "ring_membership": test_membership();
      "ring_length_membership": test_length_membership();
      "ring_six_beams_256": test_six_beams_256();
      "ring_seven_beams_256": test_seven_beams_256();
      "ring_middle_reset": test_middle_reset();
      "ring_tail_ram_error": test_tail_ram_error();
      "ring_middle_reset_midpacket": test_middle_reset_midpacket();
      "ring_outage_five_beams": test_outage_five_beams();
      "ring_unit_carry": test_unit_carry();
      "throughput": test_throughput();
      default: ebc_tb_log::error($sformatf("no ring test named %s", name));
    endcase
  endtask

  // Put a beam on the ring: roles by node, direction 0 east or 1 west
  function void add_beam(int unsigned beam, string node_roles, int unsigned dir,
                         int unsigned format, int unsigned launch);
    roles[beam] = node_roles;
    dirs[beam] = dir;
    formats[beam] = format;
    launches[beam] = launch;
    planned[beam] = 1'b1;
  endfunction

  // Settings of every node, deadlines staggered by the distance from the head
  function void make_plan(int unsigned epoch);
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      int head;
      head = -1;
      for (int n = 0; n < num_nodes; n++) if (planned[b] && roles[b][n] == "H") head = n;
      for (int n = 0; n < num_nodes; n++) begin
        ebc_pkg::beam_cfg_t cfg;
        int unsigned distance;
        cfg = '0;
        cfg.deadline = 16'(ebc_ref_deadline_reset(max_log2n));
        if (planned[b]) begin
          case (roles[b][n])
            "H": cfg.role = ebc_pkg::RoleHead;
            "M": cfg.role = ebc_pkg::RoleMiddle;
            "T": cfg.role = ebc_pkg::RoleTail;
            default: cfg.role = ebc_pkg::RoleOff;
          endcase
          distance = head < 0 ? 1 : dirs[b] == 0 ? (n - head + 4) % 4 : (head - n + 4) % 4;
          cfg.dir = ebc_pkg::ring_dir_e'(dirs[b]);
          cfg.out_fmt = ebc_pkg::out_fmt_e'(formats[b]);
          cfg.epoch = 16'(epoch + b);
          cfg.launch_delay = 16'(launches[b]);
          cfg.deadline = 16'(launches[b] + deadline_base +
                             deadline_step * (distance > 0 ? distance - 1 : 0));
          for (int s = 0; s < 4; s++) begin
            cfg.phase_step[s] = 32'(prng.next64());
            cfg.phase[s] = 32'(prng.next64());
          end
        end
        plan[n][b] = cfg;
      end
    end

    // Every node steers a beam with its own weights
    for (int b = 0; b < ebc_pkg::NumBeams; b++)
      ebc_tb_log::info($sformatf("beam %0d: roles %s, %s, %s, launch %0d", b, planned[b] ? roles[b] : "----",
                                 dirs[b] == 0 ? "east" : "west", formats[b] == 1 ? "4+4" : "8+8",
                                 launches[b]));
  endfunction

  function ebc_pkg::stream_cfg_t stream_cfg(int unsigned node, int unsigned stream);
    return length_cfg(node, stream, log2n);
  endfunction

  function ebc_pkg::stream_cfg_t length_cfg(int unsigned node, int unsigned stream,
                                            int unsigned length_log2n);
    ebc_pkg::stream_cfg_t cfg;
    cfg = envs[node].stream_cfg(stream, stream == 3 ? ebc_pkg::FmtC4 : ebc_pkg::FmtC8,
                                stream_epoch + stream);
    if (length_log2n != max_log2n) begin
      cfg.log2n = ebc_pkg::log2n_t'(length_log2n);
      cfg.fft_scale = '0;
      for (int unsigned k = 0; k < length_log2n - 4; k++) cfg.fft_scale[13-length_log2n+k] = 1'b1;
    end
    return cfg;
  endfunction

  // Reset every node, load the tables and wait for the lock
  task bring_up();
    foreach (envs[i]) begin
      envs[i].first_tap = 4;
      envs[i].last_tap = 4;
      envs[i].branches = 256;
      envs[i].gain_channels = gain_words;

      // The constant delays of the streams use phase 256 only
      envs[i].first_phase = 252;
      envs[i].last_phase = 259;
      if (max_log2n > 10) begin
        envs[i].first_tap = 7;
        envs[i].last_tap = 7;
        envs[i].branches = 2048;
        envs[i].gain_channels = 1024;
      end
    end
    ring = new(envs, num_streams, max_log2n);
    $assertoff;
    #1;
    foreach (envs[i]) envs[i].assert_resets();
    repeat (4) @(posedge envs[0].nif.clk_core);
    $asserton;
    foreach (envs[i]) envs[i].sink.armed = 1'b1;
    foreach (envs[i]) begin
      envs[i].power_on();
      if (i == 1) clear_low = cycles_run - 8;
    end

    // Time the RAM clear of node 1 for a case that resets it later
    if (measure_clear) begin
      longint unsigned released;
      released = clear_low;
      poll_ram_ready(1, clear_low, clear_high);
      clear_low -= released;
      clear_high -= released;
    end

    // The ring outputs carry traffic now, which the link agents check
    foreach (envs[i]) envs[i].check_ring = 1'b0;
    ring.start();

    // Wait for the bring-ups alone, the ring process runs on
    fork
      begin
        foreach (envs[i]) begin
          automatic int index = i;
          fork
            envs[index].bring_up();
          join_none
        end
        wait fork;
      end
    join
    ring.check_delay_limit();
    exact_arrivals();
  endtask

  // Start every stream of every node with the same epochs, then land the beams
  task start();
    longint unsigned latest;
    latest = 0;
    foreach (envs[n]) begin
      int unsigned streams[$];
      longint unsigned at;
      for (int s = 0; s < num_streams; s++) begin
        ebc_pkg::stream_cfg_t cfg;
        cfg = stream_cfg(n, s);
        if (fft_schedule >= 0) cfg.fft_scale = 13'(fft_schedule);
        envs[n].cp.write_stream(s, cfg);
        streams.push_back(s);
      end
      envs[n].cp.start_streams(streams, at);
      starts.push_back(at);
      if (at > latest) latest = at;
    end
    check_plan();
    ring.land_beams(plan, planned, latest > land_after ? latest : land_after, beams_at);
    ebc_tb_log::info($sformatf("streams start by %0d, beams land at %0d", latest, beams_at));
  endtask

  // Check the settings to be armed, after a test's own changes, against the build's limit
  function void check_plan();
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      if (!planned[b]) continue;
      for (int n = 0; n < num_nodes; n++)
        if (plan[n][b].deadline > delay_limit || plan[n][b].launch_delay > delay_limit)
          ebc_tb_log::error($sformatf("beam %0d: the plan gives node %0d a deadline of %0d and a launch delay of %0d, above %0d",
                                      b, n, plan[n][b].deadline, plan[n][b].launch_delay, delay_limit));
    end
  endfunction

  // Check the ring, then stop the streams and check each node's own books
  task finish(int unsigned slack);
    int unsigned min_chunks;
    ring.finish();
    min_chunks = chunks_until(ring.end_unit) > slack ? chunks_until(ring.end_unit) - slack : 0;
    fork
      begin
        foreach (envs[i]) begin
          automatic int index = i;
          fork
            envs[index].finish(min_chunks, 8);
          join_none
        end
        wait fork;
      end
    join
  endtask

  // Chunks of a stream from the start to a count
  function int unsigned chunks_until(longint unsigned count);
    return count > starts[0] + 1024 ? int'((count - starts[0]) / 512) - 2 : 0;
  endfunction

  task wait_all(longint unsigned count);
    foreach (envs[n]) envs[n].wait_count(count);
  endtask

  task wait_units(int unsigned units);
    wait_all(ring.ring.nodes[0].ready(beams_at + 512 * units) + 6000);
  endtask

  // Read T of a node at several slot phases. The slot phase is known from the
  // core reset, so the reads decide in which cycle of the transfer TIME_LO
  // samples T, and from then on T is known for every cycle.
  task calibrate(int unsigned node, output ebc_tb_exact_time clock);
    longint unsigned starts[$];
    longint unsigned values[$];
    int unsigned fits;
    int unsigned offset;
    clock = new();
    clock.origin = envs[node].core_release_time + 2 * CorePeriod;
    for (int i = 0; i < 14; i++) begin
      bit [31:0] low;
      bit [31:0] high;
      bit error;
      @(posedge envs[node].nif.clk_core);
      while (clock.cycle_of($time) % 7 != i % 7) @(posedge envs[node].nif.clk_core);
      starts.push_back($time);
      envs[node].cp.transfer(1'b0, RegTimeLo, 32'h0, 4'h0, low, error);
      envs[node].cp.read(RegTimeHi, high);
      values.push_back({high, low});
    end

    // Keep the sampling cycle that explains every read
    fits = 0;
    offset = 0;
    for (int o = 0; o < 4; o++) begin
      longint unsigned anchor;
      bit fit;
      anchor = values[0] - ebc_tb_exact_time::slots_before(clock.cycle_of(starts[0]) + o);
      fit = 1'b1;
      foreach (values[i])
        if (values[i] != anchor + ebc_tb_exact_time::slots_before(clock.cycle_of(starts[i]) + o))
          fit = 1'b0;
      if (!fit) continue;
      fits++;
      offset = o;
      clock.anchor = anchor;
    end
    if (fits != 1) begin
      ebc_tb_log::error($sformatf("node%0d: %0d sampling cycles explain the 14 reads of TIME_LO, so T is not known by cycle",
                                  node, fits));
      return;
    end
    clock.valid = 1'b1;
    ebc_tb_log::info($sformatf("node%0d: TIME_LO samples T in cycle %0d of its transfer, T %0d now, tracker estimate %0d",
                               node, offset, clock.count_at($time),
                               envs[node].tracker.time_base_estimate()));
  endtask

  // Know T of every node by core cycle, and hand the model exact arrival
  // counts, so that it decides every packet at its arrival count as the ring
  // specification does (Receive). The bring-up has waited for every lock.
  task exact_arrivals();
    for (int n = 0; n < num_nodes; n++) begin
      ebc_tb_exact_time clock;
      calibrate(n, clock);
      if (clock.valid) ring.set_clock(n, clock);
    end
  endtask

  // Read T of a node again once it is locked. A core reset voids the reading.
  task recalibrate(int unsigned node);
    ebc_tb_exact_time clock;
    envs[node].cp.poll(RegLock, 32'h1, 32'h1, 20000, "lock");
    calibrate(node, clock);
    if (clock.valid) ring.set_clock(node, clock);
  endtask

  task test_basic();
    bring_up();

    // Five beams each way, every node a head, middle, tail and outside some beam
    add_beam(0, "HMMT", 0, 0, 150);
    add_beam(1, "THMM", 0, 1, 200);
    add_beam(2, "T-HM", 0, 0, 336);
    add_beam(3, "-HT-", 0, 0, 472);
    add_beam(4, "M-TH", 0, 1, 608);
    add_beam(5, "TMMH", 1, 0, 150);
    add_beam(6, "HTMM", 1, 0, 200);
    add_beam(7, "MHT-", 1, 1, 336);
    add_beam(8, "-TH-", 1, 0, 472);
    add_beam(9, "MH-T", 1, 0, 608);
    make_plan(16'h0D00);
    start();
    wait_units(span(9, 24));
    finish(0);
  endtask

  // The run starts from a count base just below 2^37 samples (+COUNT_BASE), so
  // that the unit count of every flow, the timestamp over 512, crosses a
  // multiple of 2^28 while the beams of ring_basic run
  task test_unit_carry();
    localparam longint unsigned Crossing = longint'(1) << 37;
    localparam int unsigned UnitsBefore = 16;
    localparam int unsigned UnitsAfter = 16;
    bring_up();
    if (ring.now(0) + 2 * StartGrid > Crossing - 512 * UnitsBefore || ring.now(0) > Crossing) begin
      ebc_tb_log::error($sformatf("node0: count %0d at the lock leaves no room before the crossing at %0d",
                                  ring.now(0), Crossing));
      return;
    end

    // Land the beams UnitsBefore units ahead of the crossing
    add_beam(0, "HMMT", 0, 0, 150);
    add_beam(1, "THMM", 0, 1, 200);
    add_beam(2, "T-HM", 0, 0, 336);
    add_beam(3, "-HT-", 0, 0, 472);
    add_beam(4, "M-TH", 0, 1, 608);
    add_beam(5, "TMMH", 1, 0, 150);
    add_beam(6, "HTMM", 1, 0, 200);
    add_beam(7, "MHT-", 1, 1, 336);
    add_beam(8, "-TH-", 1, 0, 472);
    add_beam(9, "MH-T", 1, 0, 608);
    make_plan(16'h2300);
    land_after = Crossing - 512 * UnitsBefore - 1;
    start();
    if (beams_at != Crossing - 512 * UnitsBefore)
      ebc_tb_log::error($sformatf("beams landed at %0d, not %0d units before the crossing at %0d",
                                  beams_at, UnitsBefore, Crossing));
    ebc_tb_log::info($sformatf("ring: unit %0d (timestamp %0d) is the first of a multiple of 2^28 units",
                               Crossing / 512, Crossing));
    wait_all(ring.ring.nodes[0].ready(Crossing + 512 * UnitsAfter) + 6000);
    finish(0);

    // Every tail sent every flow's units on both sides of the crossing
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      int tail;
      tail = -1;
      for (int n = 0; n < num_nodes; n++) if (roles[b][n] == "T") tail = n;
      if (tail < 0) continue;
      for (int s = 0; s < num_streams; s++) begin
        ebc_tb_scoreboard board;
        board = envs[tail].scoreboard;
        if (!board.beam_any[b*4+s] || board.beam_last[b*4+s] < Crossing + 512 * UnitsAfter)
          ebc_tb_log::error($sformatf("node%0d: beam %0d stream %0d sent no unit %0d units past the crossing",
                                      tail, b, s, UnitsAfter));
      end
    end
  endtask

  task test_skew_ded_crc();
    longint unsigned frame;
    longint unsigned gap1, gap2;
    longint unsigned flip_on, flip_off;
    virtual ebc_tb_link_if link;
    bring_up();
    add_beam(0, "HMMT", 0, 0, 150);
    add_beam(1, "HMMT", 0, 0, 400);
    add_beam(5, "TMMH", 1, 0, 150);
    add_beam(6, "MHTM", 1, 1, 400);
    make_plan(16'h0E00);
    start();

    // Fill flags from two gaps frame the injection window on node 1, so that its
    // edges fall on rows that are never read. Frame F + 8 between them is clean.
    frame = beams_at / nmax() + 2;
    gap1 = frame * nmax() + nmax() / 2 - 12;
    gap2 = (frame + 9) * nmax() + nmax() / 2 - 12;
    envs[1].gateway.skip(gap1, gap1 + 128);
    ebc_tb_log::info($sformatf("node1: gaps at %0d and %0d, clean frame %0d", gap1, gap2,
                               (frame + 8) * nmax()));
    fork
      ring.inject_skew(1, (frame + 4) * nmax() + 2 * nmax() + 220 + 512,
                       (frame + 12) * nmax() + 2 * nmax() + 220 + 512);
      begin
        envs[1].wait_count(gap1 + 256);
        envs[1].gateway.skip(gap2, gap2 + 128);
      end
      begin
        // CRC errors on the link into node 1 while the clean frame's units travel
        flip_on = ring.ring.nodes[1].ready((frame + 7) * nmax());
        flip_off = ring.ring.nodes[1].ready((frame + 10) * nmax());
        link = ring.link(0, 0);
        envs[0].wait_count(flip_on);
        link.flip_percent = 40;
        ebc_tb_log::info("link 0E flips a bit in 40% of packets");
        envs[0].wait_count(flip_off);
        link.flip_percent = 0;
      end
    join
    wait_units(span(0, 40));
    finish(40);

    // The case must have happened
    if (ring.ring.nodes[1].drops[0][ebc_pkg::DropCrc] == 0)
      ebc_tb_log::error("no CRC error reached node 1");
    if (ring.ring.nodes[1].blanks[0] + ring.ring.nodes[1].blanks[1] == 0)
      ebc_tb_log::error("no skew-buffer row was blanked on node 1");
    if (ring.ring.nodes[1].drops[0][ebc_pkg::DropCrc] != 0 &&
        ring.ring.nodes[1].blanks[0] + ring.ring.nodes[1].blanks[1] != 0)
      ring.coverage.sample_ded_with_crc();
    ring.coverage.sample_ram(int'(ebc_pkg::RamSkew), 1'b1);
  endtask

  task test_late();
    virtual ebc_tb_link_if link;
    bring_up();

    // Beam 0: node 1 gives up on the head long before the head launches
    add_beam(0, "HMMT", 0, 0, 2000);
    add_beam(1, "HMMT", 0, 0, 150);
    add_beam(5, "TMMH", 1, 0, 150);
    make_plan(16'h0F00);
    plan[1][0].deadline = 700;
    plan[2][0].deadline = 3000;
    plan[3][0].deadline = 3800;
    start();
    wait_units(8);

    // Then the link from node 1 to node 2 gets slower than node 2 waits for
    // beam 1, and beam 0 still arrives in time
    link = ring.link(1, 0);
    link.latency = 3400;
    ebc_tb_log::info("link 1E latency steps to 3400 cycles");
    wait_units(span(9, 24));
    finish(0);
    if (ring.ring.nodes[1].drops[0][ebc_pkg::DropLate] == 0 ||
        ring.ring.nodes[2].drops[0][ebc_pkg::DropLate] == 0)
      ebc_tb_log::error("no late packet was dropped on node 1 or node 2");
  endtask

  task test_stopped_member();
    longint unsigned stop;
    longint unsigned restart;
    bring_up();
    add_beam(0, "HMMT", 0, 0, 150);
    add_beam(1, "HMMT", 0, 1, 300);
    add_beam(5, "TMMH", 1, 0, 150);
    make_plan(16'h1000);
    start();
    wait_units(4);

    // Stop stream 2 on middle node 1 and stream 1 on tail node 3, then restart both
    envs[1].cp.stop_stream(2, stop);
    envs[3].cp.stop_stream(1, stop);
    ebc_tb_log::info($sformatf("streams stopped at %0d", stop));
    wait_all(stop + 6 * nmax());
    envs[1].cp.start_stream(2, stream_cfg(1, 2), restart);
    envs[3].cp.start_stream(1, stream_cfg(3, 1), restart);
    ebc_tb_log::info($sformatf("streams restart at %0d", restart));
    wait_all(restart + 10 * nmax() + 4096);
    finish(40);

    // A stopped member forwards, and its restart neither floods nor skips
    foreach (ring.ring.nodes[n]) begin
      if (ring.ring.nodes[n].skips_sent[0] + ring.ring.nodes[n].skips_sent[1] != 0)
        ebc_tb_log::error($sformatf("node%0d sent skip packets", n));
      for (int d = 0; d < 2; d++)
        if (ring.ring.nodes[n].drops[d][ebc_pkg::DropLate] + ring.ring.nodes[n].drops[d][ebc_pkg::DropEarly] != 0)
          ebc_tb_log::error($sformatf("node%0d dropped late or early packets", n));
    end
  endtask

  task test_link_outage();
    longint unsigned flits_before;
    longint unsigned skips_before;
    longint unsigned burst;
    longint unsigned bound;
    int unsigned arrivals;
    bring_up();
    add_beam(0, "HMMT", 0, 0, 150);
    add_beam(1, "HMMT", 0, 1, 400);
    add_beam(5, "TMMH", 1, 0, 150);

    // Node 1 has four units outstanding when the link returns, so its catch-up
    // sends three skip packets per flow. More than five back to back would
    // overflow the receive queue of node 2, which the model does not predict.
    deadline_base = 2100;
    deadline_step = 700;
    make_plan(16'h1100);
    start();
    wait_units(8);

    // Cut the link from node 0 to node 1 for 100 us (43,750 core cycles), or
    // 20 us in the CI form, which still outlasts every deadline of the plan
    outage_link_0e(span(8750, 43750));
    arrivals = ring.agent(0, 0).arrivals;

    // Measure what node 1 sends while it catches up
    skips_before = ring.ring.nodes[1].skips_sent[0];
    while (ring.agent(0, 0).arrivals == arrivals) @(posedge envs[0].nif.clk_core);
    flits_before = ring.agent(1, 0).flits_seen;
    repeat (2000) @(posedge envs[0].nif.clk_core);
    burst = ring.agent(1, 0).flits_seen - flits_before;

    // Each of the 8 east flows sends at most 2000 / 896 + 3 data packets in
    // the window, the catch-up's generated packet among them, and one flit
    // per skipped unit (the window bound of the ring document's receive
    // rules). The mean rate would miss the whole packets at the window's ends
    // and the last deadline before the first arrival.
    bound = (ring.ring.nodes[1].skips_sent[0] - skips_before) + 8 * (2000 / 896 + 3) * 33;
    ebc_tb_log::info($sformatf("node1: %0d flits in 2000 cycles after the outage, bound %0d, %0d skips",
                               burst, bound, ring.ring.nodes[1].skips_sent[0] - skips_before));
    if (burst > bound) ebc_tb_log::error("the catch-up burst exceeds its bound");
    if (ring.ring.nodes[1].skips_sent[0] == skips_before)
      ebc_tb_log::error("node 1 sent no skip packet after the outage");
    wait_units(span(0, 80));
    finish(40);
  endtask

  // Take link 0E down for a number of core cycles
  task outage_link_0e(int unsigned cycles);
    virtual ebc_tb_link_if link;
    link = ring.link(0, 0);
    link.outage = 1'b1;
    ebc_tb_log::info($sformatf("link 0E outage for %0d cycles", cycles));
    repeat (cycles) @(posedge envs[0].nif.clk_core);
    link.outage = 1'b0;
  endtask

  // Five beams each way at the largest length, and link 0E down for 100 us, so
  // that node 1 catches up every east flow while its other units fall due. The
  // model predicts no tag miss, so every unit whose rows were in the buffer at
  // its deadline must be summed.
  task test_outage_five_beams();
    bring_up();
    for (int b = 0; b < 5; b++) add_beam(b, "HMMT", 0, b % 2, 150 + 100 * b);
    for (int b = 5; b < 10; b++) add_beam(b, "TMMH", 1, b % 2, 150 + 100 * (b - 5));

    // Node 1 waits 1,400 samples past each launch. A packet arrives about 100
    // samples after its launch, so two lost units of its flow are still
    // outstanding when the first packet after the outage arrives, and the
    // catch-up generates one and skips the other.
    deadline_base = 1400;
    make_plan(16'h1C00);
    start();
    wait_units(8);

    // Cut the link from node 0 to node 1 for 100 us (43,750 core cycles), or
    // 20 us in the CI form, which still outlasts every deadline of the plan
    outage_link_0e(span(8750, 43750));
    wait_units(span(0, 80));
    finish(40);

    // Report the rows lost, which the counters compare with the model
    foreach (ring.ring.nodes[n]) begin
      longint unsigned misses;
      misses = 0;
      for (int s = 0; s < num_streams; s++) misses += ring.ring.nodes[n].tag_misses[s];
      ebc_tb_log::info($sformatf("node%0d: %0d tag misses predicted, %0d skips sent east", n, misses,
                                 ring.ring.nodes[n].skips_sent[0]));
    end
    if (ring.ring.nodes[1].skips_sent[0] != 20)
      ebc_tb_log::error($sformatf("node 1 sent %0d skip packets after the outage in the model, expected one for each of the 20 east flows",
                                  ring.ring.nodes[1].skips_sent[0]));
  endtask

  task test_nonmember();
    bring_up();

    // Off nodes between members in both directions, and a beam that has no tail
    add_beam(0, "H-MT", 0, 0, 150);
    add_beam(1, "T--H", 1, 0, 200);
    add_beam(2, "-HT-", 0, 1, 336);
    add_beam(3, "--H-", 0, 0, 472);
    make_plan(16'h1200);

    // Node 1 drops the headless beam's packets at the hop limit
    envs[1].cp.write(16'(EBC_RING_CFG), 32'd2);
    ring.ring.nodes[1].hop_limit = 2;
    start();
    wait_units(span(9, 24));
    finish(0);
    if (ring.ring.nodes[1].drops[0][ebc_pkg::DropHops] == 0)
      ebc_tb_log::error("node 1 dropped no packet at the hop limit");
  endtask

  task test_five_beams_256();
    longint unsigned flits[3], cycles[3];
    bring_up();
    log2n = 8;
    for (int b = 0; b < 5; b++) add_beam(b, "HMMT", 0, b % 2, 150 + 100 * b);
    make_plan(16'h1300);
    start();
    wait_units(4);

    // Load of the three loaded links, from their counters
    for (int n = 0; n < 3; n++) begin
      ring.clear_load(n, 0);
      ring.agent(n, 0).start_window();
    end
    wait_units(20);
    for (int n = 0; n < 3; n++) begin
      real counted, seen;
      ring.read_load(n, 0, flits[n], cycles[n]);
      counted = cycles[n] == 0 ? 0.0 : 100.0 * real'(flits[n]) / real'(cycles[n]);
      seen = 100.0 * ring.agent(n, 0).load();
      ebc_tb_log::info($sformatf("link %0dE: %0d flits in %0d cycles, load %0.2f %% (%0.2f %% on the wire)",
                                 n, flits[n], cycles[n], counted, seen));
      if (cycles[n] == 0 || counted >= 75.0) ebc_tb_log::error($sformatf("link %0dE load is not below 75 %%", n));
      if (counted - seen > 1.0 || seen - counted > 1.0)
        ebc_tb_log::error($sformatf("link %0dE counters disagree with the wire", n));
    end
    finish(0);
  endtask

  task test_membership();
    ebc_pkg::beam_cfg_t change[4][ebc_pkg::NumBeams];
    ebc_pkg::stream_cfg_t cfg;
    longint unsigned at;
    longint unsigned stop;
    longint unsigned restart;
    bring_up();
    add_beam(0, "HMMT", 0, 0, 150);
    add_beam(1, "HMMT", 0, 0, 300);
    add_beam(5, "TMMH", 1, 0, 150);
    make_plan(16'h1400);
    start();
    wait_all(ring.last_arm + 8 * nmax() + 64);

    // Beam 0 drops node 2, and beam 5 takes node 1 out of its middle, with new epochs
    change = plan;
    change[2][0].role = ebc_pkg::RoleOff;
    change[1][5].role = ebc_pkg::RoleOff;
    for (int n = 0; n < 4; n++) begin
      change[n][0].epoch = 16'h1480;
      change[n][5].epoch = 16'h1485;
    end
    ring.land_beams(change, 10'h021, 0, at);
    ebc_tb_log::info($sformatf("membership of beams 0 and 5 changes at %0d", at));
    wait_all(ring.ring.nodes[0].ready(at) + span(2, 8) * 512);

    // Stream 1 of node 2 alone takes a new epoch, as after an arm refused elsewhere
    envs[2].cp.stop_stream(1, stop);
    wait_all(stop + 2 * nmax());
    cfg = stream_cfg(2, 1);
    cfg.epoch = 16'h14F1;
    envs[2].cp.start_stream(1, cfg, restart);
    ebc_tb_log::info($sformatf("node2: stream 1 restarts at %0d with epoch 0x%04h", restart,
                               cfg.epoch));
    wait_all(ring.ring.nodes[0].ready(restart + 8 * nmax()) + span(1000, 4096));
    finish(40);
    if (ring.ring.nodes[2].drops[0][ebc_pkg::DropMismatch] == 0)
      ebc_tb_log::error("node 2 dropped no packet of the other stream epoch");
  endtask

  task test_length_membership();
    ebc_pkg::beam_cfg_t change[4][ebc_pkg::NumBeams];
    ebc_pkg::stream_cfg_t shorter[4][4];
    longint unsigned at;
    bring_up();
    add_beam(0, "HMMT", 0, 0, 150);
    add_beam(1, "H-MT", 0, 1, 300);
    add_beam(5, "TMMH", 1, 0, 150);
    make_plan(16'h1600);
    start();
    wait_units(4);

    // Beam 0 drops node 2 and beam 1 takes node 1 in, in the arm that takes stream 2 to 256 points
    change = plan;
    change[2][0].role = ebc_pkg::RoleOff;
    change[1][1].role = ebc_pkg::RoleMiddle;
    for (int n = 0; n < 4; n++) begin
      change[n][0].epoch = 16'h1680;
      change[n][1].epoch = 16'h1681;
      for (int s = 0; s < 4; s++) shorter[n][s] = '0;
      shorter[n][2] = length_cfg(n, 2, 8);
      shorter[n][2].epoch = 16'h16F2;
      shorter[n][2].model_load = 1'b0;
      shorter[n][2].enable = 1'b1;
    end
    ring.land_beams_streams(change, 10'h003, shorter, 4'b0100, 0, at);
    ebc_tb_log::info($sformatf("beams 0 and 1 change members and stream 2 goes to 256 points at %0d",
                               at));
    wait_all(ring.ring.nodes[0].ready(at) + span(0, 16 * 512 + 6000));
    finish(40);

    // The new length must have reached the tails with the new members
    if (ring.ring.nodes[3].combined(2, 8) == 0)
      ebc_tb_log::error("tail node 3 combined no 256-point unit of beam 0 stream 2");
    if (ring.ring.nodes[3].combined(6, 8) == 0)
      ebc_tb_log::error("tail node 3 combined no 256-point unit of beam 1 stream 2");
    if (ring.ring.nodes[1].combined(6, 8) == 0)
      ebc_tb_log::error("new member node 1 combined no 256-point unit of beam 1 stream 2");
    if (ring.ring.nodes[0].combined(22, 8) == 0)
      ebc_tb_log::error("tail node 0 combined no 256-point unit of beam 5 stream 2");
  endtask

  task test_middle_reset();
    longint unsigned reset_count;
    longint unsigned at;
    longint unsigned value;
    longint unsigned generated_at_reset[2];
    int unsigned at_release[2][string];
    int unsigned at_rejoin[2][string];
    int unsigned slacks[4];
    int unsigned busy;
    bit [31:0] data;
    bit error;
    bring_up();

    // Node 1 is a middle node of three beams and outside two, in both directions
    add_beam(0, "HMMT", 0, 0, 150);
    add_beam(1, "HMMT", 0, 1, 400);
    add_beam(2, "H-MT", 0, 0, 650);
    add_beam(5, "MMHT", 1, 0, 150);
    add_beam(6, "M-HT", 1, 1, 400);

    // The node after node 1 waits 2,000 samples past the launch, so that the first
    // packet forwarded after the reset finds three of its units outstanding
    deadline_base = 1000;
    deadline_step = 1000;
    make_plan(16'h1700);
    start();
    wait_units(8);

    // Reset the core of node 1 between packets on its outputs, with its input links down
    wait_ring_idle(1);
    ring.link(0, 0).outage = 1'b1;
    ring.link(2, 1).outage = 1'b1;
    ring.ring.nodes[1].in_reset = 1'b1;
    envs[1].core_reset_assert();
    envs[1].coverage.sample_reset(1'b1);
    ring.coverage.sample_reset(1, 1'b1);
    reset_count = ring.now(1);
    for (int d = 0; d < 2; d++) generated_at_reset[d] = ring.ring.nodes[2 - 2 * d].generated[d];
    ebc_tb_log::info($sformatf("node1: core reset near count %0d, links 0E and 2W down", reset_count));

    // Hold the reset for 4,000 cycles, with both ring outputs idle
    busy = 0;
    repeat (4000) begin
      @(posedge envs[1].nif.clk_core);
      if (envs[1].nif.east_valid !== 1'b0 || envs[1].nif.west_valid !== 1'b0) busy++;
    end
    if (busy != 0) ebc_tb_log::error($sformatf("node1: ring outputs busy in %0d cycles of its reset", busy));

    // Release it and start its models over
    ring.reset_node(1);
    envs[1].core_reset_release(0);
    envs[1].model.ring = ring.ring.nodes[1];
    ring.ring.nodes[1].in_reset = 1'b0;
    for (int d = 0; d < 2; d++) at_release[d] = ring.agent(1, d).actions;

    // Read in the first cycle after the release, then check that arms and banks are back at reset
    envs[1].cp.transfer(1'b0, RegArmPending, 32'h0, 4'h0, data, error);
    if (error || data != 0)
      ebc_tb_log::error($sformatf("node1: ARM_PENDING reads 0x%08h (PSLVERR %b) after a core reset",
                                  data, error));
    envs[1].cp.read(RegArmDraining, data);
    if (data != 0) ebc_tb_log::error($sformatf("node1: ARM_DRAINING reads 0x%08h after a core reset", data));
    envs[1].cp.read(RegActiveBanks, data);
    if (data != 0) ebc_tb_log::error($sformatf("node1: ACTIVE_BANKS reads 0x%08h after a core reset", data));
    for (int s = 0; s < num_streams; s++) envs[1].cp.check_shadow(s, "after a core reset");
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      if (!planned[b]) continue;
      for (int bank = 0; bank < 2; bank++) begin
        envs[1].cp.read(ring.beam_bank(b, bank[0]) + BeamCtrl, data);
        if (data != 0)
          ebc_tb_log::error($sformatf("node1: beam %0d bank %0d CTRL reads 0x%08h after a core reset", b,
                                      bank, data));
        envs[1].cp.read(ring.beam_bank(b, bank[0]) + BeamDeadline, data);
        if (data != ebc_ref_deadline_reset(max_log2n))
          ebc_tb_log::error($sformatf("node1: beam %0d bank %0d DEADLINE reads %0d after a core reset", b,
                                      bank, data));
      end
    end

    // Bring the input links back once the RAMs are cleared
    for (int i = 0; i <= 20000; i++) begin
      envs[1].cp.read(RegLock, data);
      if (data[1]) break;
      if (i == 20000) begin
        ebc_tb_log::error("node1: RAMs not ready 20000 reads after the core reset");
        break;
      end
    end
    ring.link(0, 0).outage = 1'b0;
    ebc_tb_log::info($sformatf("node1: RAMs ready at count %0d, link 0E back", ring.now(0)));
    for (int d = 0; d < 2; d++)
      if (ring.ring.nodes[2 - 2 * d].generated[d] == generated_at_reset[d])
        ebc_tb_log::error($sformatf("node%0d generated no unit while node 1 was down", 2 - 2 * d));

    // Software brings node 1 back while its neighbours catch up, west after east
    fork
      begin
        envs[1].bring_up();
        recalibrate(1);
        rejoin(1, at);
      end
      begin
        measure_catch_up(1, 2, 0);
        ring.link(2, 1).outage = 1'b0;
        ebc_tb_log::info($sformatf("node1: link 2W back at count %0d", ring.now(0)));
        measure_catch_up(1, 0, 1);
      end
    join

    // Until its beams land node 1 only forwards, and its counters say so
    envs[1].wait_count(ring.ring.nodes[1].ready(at) - 512);
    for (int link = 0; link < 2; link++) begin
      envs[1].cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(link) + LinkGenerated, value);
      if (value != 0)
        ebc_tb_log::error($sformatf("node1: link %0d counted %0d generated units before its beams landed",
                                    link, value));
      envs[1].cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(link) + LinkSkipSent, value);
      if (value != 0)
        ebc_tb_log::error($sformatf("node1: link %0d counted %0d skip packets before its beams landed",
                                    link, value));
    end
    for (int d = 0; d < 2; d++) begin
      at_rejoin[d] = ring.agent(1, d).actions;
      check_actions(d, at_release[d], at_rejoin[d], "forward, off");
    end

    // Node 1 sums again from its first valid frame, which every tail must show
    envs[3].scoreboard.quality_from = at + 8 * nmax();
    wait_all(ring.ring.nodes[0].ready(at + 8 * nmax() + span(512, 8 * 512)) + span(1000, 4000));
    slacks = '{0, int'((at - reset_count) / 512) + 16, 0, 0};
    finish_nodes(slacks);
    for (int d = 0; d < 2; d++) begin
      int unsigned combined;
      combined = ring.agent(1, d).actions.exists("combine") ? ring.agent(1, d).actions["combine"] : 0;
      if (at_rejoin[d].exists("combine")) combined -= at_rejoin[d]["combine"];
      if (combined == 0) ebc_tb_log::error($sformatf("node1 combined no unit on link %s after it rejoined",
                                                     d == 0 ? "E" : "W"));
    end
    for (int f = 0; f < ebc_pkg::NumFlows; f++) begin
      int unsigned members;
      if (!planned[f/4] || f % 4 >= num_streams) continue;
      members = 0;
      for (int n = 0; n < 4; n++) if (roles[f/4][n] != "-") members++;
      if (envs[3].scoreboard.beam_fewest[f] != members)
        ebc_tb_log::error($sformatf("tail node3: beam %0d stream %0d has a unit of %0d contributors after the rejoin, not %0d",
                                    f / 4, f % 4, envs[3].scoreboard.beam_fewest[f], members));
    end
  endtask

  // Wait until no ring output of a node is inside a packet, three time units after an edge
  task wait_ring_idle(int unsigned node);
    virtual ebc_tb_node_if nif;
    bit known[2];
    int unsigned left[2];
    nif = envs[node].nif;
    known = '{1'b0, 1'b0};
    left = '{0, 0};
    forever begin
      bit valid[2];
      bit sop[2];
      bit [7:0] kind[2];
      @(posedge nif.clk_core);
      #3;
      if (known[0] && known[1] && left[0] == 0 && left[1] == 0) return;

      // Count the flit that the next edge takes
      valid = '{nif.east_valid === 1'b1, nif.west_valid === 1'b1};
      sop = '{nif.east_sop === 1'b1, nif.west_sop === 1'b1};
      kind = '{nif.east_data[7:0], nif.west_data[7:0]};
      for (int d = 0; d < 2; d++) begin
        if (valid[d] && sop[d]) begin
          known[d] = 1'b1;
          left[d] = kind[d] == 8'd1 ? 0 : ebc_pkg::RingPacketFlits - 1;
        end else if (valid[d]) begin
          if (left[d] > 0) left[d]--;
        end else begin
          known[d] = 1'b1;
          left[d] = 0;
        end
      end
    end
  endtask

  // Arm a reset node's streams and beams of the plan together at one count
  task rejoin(int unsigned node, output longint unsigned at);
    ebc_pkg::beam_cfg_t node_cfg[ebc_pkg::NumBeams];
    longint unsigned now;
    bit accepted;
    for (int s = 0; s < num_streams; s++) begin
      ebc_pkg::stream_cfg_t cfg;
      cfg = stream_cfg(node, s);
      cfg.enable = 1'b1;
      envs[node].cp.write_stream(s, cfg);
    end
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      node_cfg[b] = plan[node][b];
      if (planned[b]) ring.write_beam(node, b, plan[node][b]);
    end
    envs[node].cp.read_time(now);
    at = next_multiple(now + StartLead + 2 * ArmMargin, StartGrid);
    ring.arm_beams(node, node_cfg, planned, 4'((1 << num_streams) - 1), at, accepted);
    ring.last_arm = at;
    ebc_tb_log::info($sformatf("node%0d: streams and beams land again at %0d", node, at));
  endtask

  // Flits a node sends in the 2,000 cycles after the first packet from its restarted upstream arrives
  task measure_catch_up(int unsigned upstream, int unsigned node, int unsigned dir);
    int unsigned arrivals;
    int unsigned flows;
    longint unsigned skips_before;
    longint unsigned flits_before;
    longint unsigned skips;
    longint unsigned burst;
    longint unsigned bound;
    longint unsigned longest;
    flows = 0;
    longest = 0;
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      if (!planned[b] || dirs[b] != dir || roles[b][node] != "M") continue;
      flows += num_streams;
      if (plan[node][b].deadline > longest) longest = plan[node][b].deadline;
    end
    arrivals = ring.agent(upstream, dir).arrivals;
    skips_before = ring.ring.nodes[node].skips_sent[dir];
    while (ring.agent(upstream, dir).arrivals == arrivals) @(posedge envs[0].nif.clk_core);
    flits_before = ring.agent(node, dir).flits_seen;
    repeat (2000) @(posedge envs[0].nif.clk_core);
    burst = ring.agent(node, dir).flits_seen - flits_before;
    skips = ring.ring.nodes[node].skips_sent[dir] - skips_before;

    // One packet plus one flit per skipped unit of each flow, on top of the steady load
    bound = skips + flows * 2 * 33 + 2000 * flows * 33 / 896;
    ebc_tb_log::info($sformatf("node%0d: %0d flits in 2000 cycles after node %0d came back, bound %0d, %0d skips over %0d flows",
                               node, burst, upstream, bound, skips, flows));
    if (burst > bound) ebc_tb_log::error($sformatf("node%0d: the catch-up burst exceeds its bound", node));
    if (skips == 0) ebc_tb_log::error($sformatf("node%0d sent no skip packet after node %0d came back", node, upstream));
    if (skips > flows * (longest / 512))
      ebc_tb_log::error($sformatf("node%0d skipped %0d units, more than its deadline spans", node, skips));
  endtask

  // The packets a node sent between two snapshots were all of one action
  function void check_actions(int unsigned dir, int unsigned earlier[string], int unsigned later[string],
                              string only);
    int unsigned count;
    count = 0;
    foreach (later[action]) begin
      int unsigned added;
      added = later[action] - (earlier.exists(action) ? earlier[action] : 0);
      if (added == 0) continue;
      if (action == only) count += added;
      else ebc_tb_log::error($sformatf("node1: link %s sent %0d packets (%s) before its beams landed",
                                       dir == 0 ? "E" : "W", added, action));
    end
    ebc_tb_log::info($sformatf("node1: link %s forwarded %0d packets between the release and the landing",
                               dir == 0 ? "E" : "W", count));
    if (count == 0) ebc_tb_log::error($sformatf("node1: link %s forwarded nothing before its beams landed",
                                               dir == 0 ? "E" : "W"));
  endfunction

  // Check the ring, then each node's own books with its own minimum of chunks
  task finish_nodes(int unsigned slacks[4]);
    int unsigned min_chunks[4];
    int unsigned spreads[4];
    ring.finish();
    foreach (min_chunks[i])
      min_chunks[i] = chunks_until(ring.end_unit) > slacks[i] ? chunks_until(ring.end_unit) - slacks[i] : 0;

    // The output reader alternates whole antenna and beam packets, so at a tail
    // each antenna packet can also wait for one 8+8 beam packet per stream
    foreach (spreads[n]) begin
      spreads[n] = 8;
      for (int b = 0; b < ebc_pkg::NumBeams; b++)
        if (planned[b] && roles[b][n] == "T") spreads[n] = 8 + 4 * (ebc_pkg::AntennaBeatsC8 + 1);
    end
    fork
      begin
        foreach (envs[i]) begin
          automatic int index = i;
          fork
            envs[index].finish(min_chunks[index], spreads[index]);
          join_none
        end
        wait fork;
      end
    join
  endtask

  // Load of the loaded east links over a window of units, from their counters
  task measure_east_loads(int unsigned links, int unsigned from_unit, int unsigned to_unit,
                          output real loads[$], output longint unsigned windows[$]);
    longint unsigned flits[$], cycles[$];
    wait_units(from_unit);
    for (int n = 0; n < links; n++) begin
      ring.clear_load(n, 0);
      ring.agent(n, 0).start_window();
    end
    wait_units(to_unit);
    loads.delete();
    windows.delete();
    for (int n = 0; n < links; n++) begin
      longint unsigned link_flits, link_cycles;
      real counted, seen;
      ring.read_load(n, 0, link_flits, link_cycles);
      counted = link_cycles == 0 ? 0.0 : 100.0 * real'(link_flits) / real'(link_cycles);
      seen = 100.0 * ring.agent(n, 0).load();
      ebc_tb_log::info($sformatf("link %0dE: %0d flits in %0d cycles, load %0.2f %% (%0.2f %% on the wire)",
                                 n, link_flits, link_cycles, counted, seen));
      if (counted - seen > 1.0 || seen - counted > 1.0)
        ebc_tb_log::error($sformatf("link %0dE counters disagree with the wire", n));
      loads.push_back(counted);
      windows.push_back(link_cycles);
    end
  endtask

  task test_six_beams_256();
    real loads[$];
    longint unsigned windows[$];
    longint unsigned values[$];
    bring_up();
    log2n = 8;
    for (int b = 0; b < 6; b++) add_beam(b, "HMMT", 0, b % 2, 150 + 100 * b);
    make_plan(16'h1800);
    start();
    measure_east_loads(3, span(2, 4), span(10, 20), loads, windows);

    // The figure of 88 % is 24 flows of 33 flits per 896 cycles (88.39 %) rounded to
    // a whole percent. A window whose ends fall anywhere in the period can miscount
    // by up to 792 x 104 / 896 flits of the pattern, plus the cycles between the
    // two counter reads.
    foreach (loads[n]) begin
      real tolerance;
      tolerance = 0.5 + 100.0 * (792.0 * 104.0 / 896.0 + 4.0) / real'(windows[n]);
      ebc_tb_log::info($sformatf("link %0dE: six beams load %0.2f %%, specified 88 %% +- %0.2f", n,
                                 loads[n], tolerance));
      if (windows[n] == 0 || loads[n] >= 100.0 || loads[n] > 88.0 + tolerance ||
          loads[n] < 88.0 - tolerance)
        ebc_tb_log::error($sformatf("link %0dE load %0.2f %% is not within %0.2f of 88 %%", n,
                                    loads[n], tolerance));
    end
    finish(0);

    // Nothing is dropped at 88 %, whatever the model predicts
    foreach (envs[n]) begin
      read_faults(n, values);
      for (int i = 0; i < 2 * (ebc_pkg::NumDropCauses + 2); i++)
        if (values[i] != 0)
          ebc_tb_log::error($sformatf("node%0d: %s counted %0d at six beams", n, fault_name(i),
                                      values[i]));
    end
  endtask

  // Tail outputs of claimed units, by what the tail did
  bit draining = 1'b0;
  int unsigned tail_combined = 0;
  int unsigned tail_generated = 0;
  int unsigned tail_skips = 0;
  int unsigned tail_blank = 0;
  int unsigned tail_claim_matched = 0;
  int unsigned tail_claim_differ = 0;

  // A claimed beam packet must be the tail's unit as started some hops upstream.
  // Beam packets carry no hop count, so the run whose contributor count matches is
  // compared.
  function void check_tail_claim(int unsigned node, ebc_ref_packet got);
    ebc_ref_ring_packet unit;
    ebc_ref_packet want;
    ebc_pkg::beam_cfg_t cfg;
    bit skip;
    string why;
    skip = got.flags[ebc_pkg::RingFlagSkip];
    cfg = ring.ring.nodes[node].beam_at(got.beam, got.timestamp);
    unit = null;
    for (int hops = 0; hops < num_nodes; hops++) begin
      ebc_ref_ring_packet run;
      run = ring.ring.claimed(got.beam, got.stream, got.timestamp, node, int'(cfg.dir),
                              skip ? 1 : 0, hops);
      if (run != null && (unit == null || run.contributors == got.contributors)) unit = run;
      if (unit != null && unit.contributors == got.contributors) break;
    end
    if (skip) tail_skips++;
    else if (got.contributors == 1) tail_generated++;
    else if (got.contributors > 1) tail_combined++;
    else tail_blank++;
    if (unit == null) begin
      tail_claim_differ++;
      ebc_tb_log::error($sformatf("node%0d: tail packet %s starts at no member", node,
                                  got.sprint()));
      return;
    end
    want = ring.ring.nodes[node].claim_tail(unit);
    if (!want.compare(got, why)) begin
      tail_claim_differ++;
      ebc_tb_log::error($sformatf("node%0d: tail packet of beam %0d stream %0d unit %0d differs from its claim: %s",
                                  node, got.beam, got.stream, got.timestamp, why));
      ebc_tb_log::info($sformatf("node%0d:   expected %s", node, want.sprint()));
      ebc_tb_log::info($sformatf("node%0d:   seen     %s", node, got.sprint()));
    end else begin
      tail_claim_matched++;
    end
  endfunction

  // Take claimed beam packets from the scoreboards, then let each flow's model
  // predictions through once its last claimed unit has left the tail
  task drain_claims();
    while (draining) begin
      @(posedge envs[0].nif.clk_core);
      foreach (envs[n]) begin
        ebc_tb_scoreboard board;
        ebc_ref_ring_node model;
        board = envs[n].scoreboard;
        model = ring.ring.nodes[n];
        for (int f = 0; f < ebc_pkg::NumFlows; f++) begin
          while (board.beam_seen[f].size() > 0 &&
                 model.claimed_unit(board.beam_seen[f][0].packet.timestamp)) begin
            check_tail_claim(n, board.beam_seen[f][0].packet);
            void'(board.beam_seen[f].pop_front());
          end
          if (model.beam_held[f] && model.claim_to != '1 && board.beam_any[f] &&
              board.beam_last[f] + 512 >= model.claim_to)
            model.release_beam(f);
        end
      end
    end
  endtask

  task test_seven_beams_256();
    ebc_pkg::beam_cfg_t change[4][ebc_pkg::NumBeams];
    longint unsigned leave_at;
    longint unsigned settled[4][$], ended[4][$];
    longint unsigned generated[4];
    longint unsigned overflows;
    longint unsigned late_total;
    longint unsigned late_drops[4];
    longint unsigned full_drops[4];
    longint unsigned skip_counts[4];
    int unsigned rx_base;
    bring_up();
    log2n = 8;

    // Seven beams east launch together, and every node waits 400 samples longer
    // than the one before it
    for (int b = 0; b < 7; b++) add_beam(b, "HMMT", 0, b % 2, 150);
    deadline_base = 400;
    deadline_step = 400;
    make_plan(16'h1900);
    start();

    // Check every unit of the overload against the contributors it claims
    foreach (ring.ring.nodes[n]) begin
      ring.ring.nodes[n].claim_from = beams_at;
      for (int f = 0; f < ebc_pkg::NumFlows; f++) ring.ring.nodes[n].beam_held[f] = 1'b1;
    end
    draining = 1'b1;
    fork
      drain_claims();
      watch_east_units();
    join_none

    // Beams 5 and 6 leave after 32 units. The other five then wait 2,300 samples past
    // the launch at node 1 and 700 more at each node after it, so that the backlog
    // left by the overload drains before their deadlines.
    change = plan;
    foreach (envs[n]) begin
      change[n][5].role = ebc_pkg::RoleOff;
      change[n][6].role = ebc_pkg::RoleOff;
      for (int b = 0; b < 5; b++)
        if (n > 0) change[n][b].deadline = 16'(change[n][b].launch_delay + 1600 + 700 * n);
    end
    ring.land_beams(change, 10'h07F, beams_at + StartGrid, leave_at);
    foreach (ring.ring.nodes[n]) ring.ring.nodes[n].claim_to = leave_at;
    ebc_tb_log::info($sformatf("overload from unit %0d, beams 5 and 6 leave at unit %0d", beams_at,
                               leave_at));

    // Take the counters once every unit of the overload is decided on every node
    wait_all(ring.ring.nodes[0].ready(leave_at + 8 * 512) + span(4000, 6000));
    foreach (envs[n]) read_faults(n, settled[n]);
    ring.check_counts = 1'b0;
    finish(0);
    draining = 1'b0;

    // Drops and skips stop once two beams have left
    overflows = 0;
    late_total = 0;
    foreach (envs[n]) begin
      read_faults(n, ended[n]);
      envs[n].cp.read_counter(RegLinkCntBase + LinkGenerated, generated[n]);
      for (int i = 0; i < 2 * (ebc_pkg::NumDropCauses + 2); i++) begin
        int cause;
        cause = i % (ebc_pkg::NumDropCauses + 2);
        ebc_tb_log::info($sformatf("node%0d: %s %0d by the settled count, %0d at the end", n,
                                   fault_name(i), settled[n][i], ended[n][i]));
        if (ended[n][i] != settled[n][i])
          ebc_tb_log::error($sformatf("node%0d: %s still rose after beams 5 and 6 left", n,
                                      fault_name(i)));
        if (cause == int'(ebc_pkg::DropOverflow)) overflows += ended[n][i];
        if (cause == int'(ebc_pkg::DropLate)) late_total += ended[n][i];
        else if (cause != int'(ebc_pkg::DropLate) && cause != ebc_pkg::NumDropCauses &&
                 ended[n][i] != 0)
          ebc_tb_log::error($sformatf("node%0d: overload gave %0d of %s", n, ended[n][i],
                                      fault_name(i)));
      end
      // No row is blanked, and no sum can saturate, because four weighted 8-bit
      // channels stay below 4 x 5,793 in each part, far inside 18 bits
      for (int s = 0; s < num_streams; s++)
        for (int k = 0; k < 3; k++)
          if (ended[n][16+3*s+k] != 0)
            ebc_tb_log::error($sformatf("node%0d: %s counted %0d", n, fault_name(16 + 3 * s + k),
                                        ended[n][16+3*s+k]));
    end
    // The overload must have dropped packets, late or at a full receive queue
    if (overflows + late_total == 0) ebc_tb_log::error("the overload dropped no packet");

    // Every packet that reached a node was either counted as a drop or passed on
    rx_base = ebc_pkg::NumDropCauses + 2;
    for (int n = 1; n < 4; n++) begin
      longint unsigned dropped;
      longint unsigned passed;
      dropped = 0;
      for (int c = 0; c < ebc_pkg::NumDropCauses; c++) dropped += ended[n][rx_base+c];
      if (n < 3) begin
        passed = ring.agent(n, 0).sent_forwarded;
      end else begin
        // Every claimed unit leaves the tail once, passed on unless generated or
        // skipped there, and the units after the overload are combined
        passed = tail_claim_matched + tail_claim_differ - generated[n] -
                 ended[n][ebc_pkg::NumDropCauses] + ring.ring.nodes[n].data_units;
      end
      ebc_tb_log::info($sformatf("node%0d: %0d packets arrived, %0d dropped, %0d passed on", n,
                                 ring.agent(n - 1, 0).arrivals, dropped, passed));
      if (ring.agent(n - 1, 0).arrivals != dropped + passed)
        ebc_tb_log::error($sformatf("node%0d: %0d packets arrived, but %0d were dropped and %0d passed on",
                                    n, ring.agent(n - 1, 0).arrivals, dropped, passed));
    end

    // Generated and skip counters agree with the packets on the wire
    for (int n = 0; n < 3; n++) begin
      if (generated[n] != ring.agent(n, 0).sent_generated ||
          ended[n][ebc_pkg::NumDropCauses] != ring.agent(n, 0).sent_skips)
        ebc_tb_log::error($sformatf(
            "node%0d: link 0 counted %0d generated and %0d skips, the wire carried %0d and %0d", n,
            generated[n], ended[n][ebc_pkg::NumDropCauses], ring.agent(n, 0).sent_generated,
            ring.agent(n, 0).sent_skips));
    end

    // Every claimed unit was checked, and every held prediction was compared
    for (int n = 0; n < 3; n++)
      ebc_tb_log::info($sformatf("link %0dE: %0d claimed units match, %0d differ", n,
                                 ring.agent(n, 0).claim_matched, ring.agent(n, 0).claim_differ));
    ebc_tb_log::info($sformatf(
        "node3: %0d claimed beam packets match (%0d combined, %0d generated, %0d skips, %0d empty), %0d differ",
        tail_claim_matched, tail_combined, tail_generated, tail_skips, tail_blank, tail_claim_differ));
    if (tail_claim_matched + tail_claim_differ == 0)
      ebc_tb_log::error("node3 sent no beam packet of the overload");
    foreach (ring.ring.nodes[n])
      for (int f = 0; f < ebc_pkg::NumFlows; f++)
        if (ring.ring.nodes[n].beam_waiting[f].size() > 0)
          ebc_tb_log::error($sformatf("node%0d: %0d predictions of beam %0d stream %0d were never compared",
                                      n, ring.ring.nodes[n].beam_waiting[f].size(), f / 4, f % 4));

    // Which queued packet is decided when is left open, so the split of the drops into
    // late and queue full is bounded from both sides rather than predicted
    foreach (envs[n]) begin
      for (int i = 0; i < ebc_pkg::NumDropCauses; i++) begin
        if (i == int'(ebc_pkg::DropLate)) late_drops[n] = ended[n][rx_base+i];
        if (i == int'(ebc_pkg::DropOverflow)) full_drops[n] = ended[n][rx_base+i];
      end
      skip_counts[n] = ended[n][ebc_pkg::NumDropCauses];
    end
    check_overload_bounds(late_drops, full_drops, skip_counts);

    // Sample the queue full drops on the counters, because the model counts none
    for (int n = 1; n < 4; n++)
      if (full_drops[n] != 0)
        ring.coverage.sample_drop(2 * ring.ring.upstream(n, 0), int'(ebc_pkg::DropOverflow));
  endtask

  task test_throughput();
    longint unsigned valid_from;
    longint unsigned counted_to;
    longint unsigned flits[8], cycles[8];
    longint unsigned at_start[8][$], at_end[8][$];
    int unsigned tails[ebc_pkg::NumBeams];
    bit failed;
    bring_up();

    // Node 0 east and node 3 west carry all five beams of their direction
    add_beam(0, "HMMT", 0, 0, 150);
    add_beam(1, "MMTH", 0, 0, 400);
    add_beam(2, "MTHM", 0, 0, 736);
    add_beam(3, "MMTH", 0, 0, 1072);
    add_beam(4, "HMMT", 0, 0, 1408);
    add_beam(5, "TMMH", 1, 0, 150);
    add_beam(6, "HTMM", 1, 0, 400);
    add_beam(7, "MHTM", 1, 0, 736);
    add_beam(8, "HTMM", 1, 0, 1072);
    add_beam(9, "TMMH", 1, 0, 1408);
    make_plan(16'h1500);
    start();

    // Count 200,000 samples per stream from the first valid frame of every stream
    valid_from = starts[0];
    foreach (starts[i]) if (starts[i] > valid_from) valid_from = starts[i];
    valid_from += ebc_pkg::RefillFrames * nmax();
    if (beams_at > valid_from) begin
      ebc_tb_log::info($sformatf("throughput: beams land at %0d, after the first valid frame at %0d",
                                 beams_at, valid_from));
      valid_from = beams_at;
    end
    counted_to = valid_from + next_multiple(200000, nmax());
    foreach (envs[n]) begin
      envs[n].scoreboard.quality_from = valid_from;
      envs[n].scoreboard.quality_to = counted_to;
    end
    ebc_tb_log::info($sformatf("throughput: counting samples %0d to %0d", valid_from, counted_to));

    // Open the load window and take the fault counters when the first counted unit is ready
    wait_all(valid_from + ring.ring.nodes[0].ready(0));
    foreach (envs[n]) begin
      for (int l = 0; l < 2; l++) begin
        ring.clear_load(n, l);
        ring.agent(n, l).start_window();
      end
      read_faults(n, at_start[n]);
    end
    while (ring.ring.nodes[0].ready(counted_to) > ring.now(0)) begin
      wait_all(ring.now(0) + 16384);
      ebc_tb_log::info($sformatf("throughput: count %0d of %0d", ring.now(0) - 2 * nmax() - 1024,
                                 counted_to));
    end
    foreach (envs[n]) begin
      for (int l = 0; l < 2; l++) ring.read_load(n, l, flits[2*n+l], cycles[2*n+l]);
      read_faults(n, at_end[n]);
    end
    finish(0);

    // Link load from the counters
    failed = 1'b0;
    foreach (envs[n]) begin
      for (int l = 0; l < 2; l++) begin
        real load;
        load = cycles[2*n+l] == 0 ? 100.0 : 100.0 * real'(flits[2*n+l]) / real'(cycles[2*n+l]);
        ebc_tb_log::info($sformatf(
            "throughput: node%0d link %s load %0.2f %% (counters, %0d flits in %0d cycles), %0.2f %% (wire)",
            n, l == 0 ? "E" : "W", load, flits[2*n+l], cycles[2*n+l], 100.0 * ring.agent(n, l).load()));
        if (cycles[2*n+l] == 0) ebc_tb_log::info($sformatf("throughput: node%0d link %0d counted no cycle", n, l));
        if (load >= 75.0) failed = 1'b1;
      end
    end

    // No drop, skip, blank, tag miss or saturation counted in the window
    foreach (envs[n]) begin
      foreach (at_start[n][i]) begin
        if (at_end[n][i] != at_start[n][i]) begin
          ebc_tb_log::info($sformatf("throughput: node%0d %s counted %0d in the window", n,
                                     fault_name(i), at_end[n][i] - at_start[n][i]));
          failed = 1'b1;
        end
      end
    end

    // Flagged outputs and compared samples
    foreach (envs[n]) begin
      ebc_tb_log::info($sformatf(
          "throughput: node%0d %0d antenna and %0d beam packets flagged among the counted samples",
          n, envs[n].scoreboard.antenna_flagged, envs[n].scoreboard.beam_flagged));
      if (envs[n].scoreboard.beam_flagged != 0 || envs[n].scoreboard.antenna_flagged != 0)
        failed = 1'b1;
      for (int s = 0; s < num_streams; s++) begin
        longint unsigned samples;
        samples = longint'(envs[n].scoreboard.quality_chunks[s]) * 512;
        ebc_tb_log::info($sformatf("throughput: node%0d stream %0d %0d valid samples compared", n, s,
                                   samples));
        if (samples < 200000) failed = 1'b1;
      end
    end

    // Every flow reaches its tail with every member summed, and no other node outputs it
    foreach (tails[b]) begin
      tails[b] = 4;
      for (int m = 0; m < 4; m++) if (roles[b][m] == "T") tails[b] = m;
    end
    foreach (envs[n]) begin
      for (int f = 0; f < ebc_pkg::NumFlows; f++) begin
        int unsigned members;
        int unsigned fewest;
        members = 0;
        for (int m = 0; m < 4; m++) if (roles[f/4][m] != "-") members++;
        fewest = envs[n].scoreboard.beam_fewest[f];
        if (tails[f/4] != n) begin
          if (fewest != '1) begin
            ebc_tb_log::info($sformatf("throughput: node%0d sent beam %0d stream %0d, which it is not the tail of",
                                       n, f / 4, f % 4));
            failed = 1'b1;
          end
        end else if (fewest == '1) begin
          ebc_tb_log::info($sformatf("throughput: tail node%0d sent no counted unit of beam %0d stream %0d",
                                     n, f / 4, f % 4));
          failed = 1'b1;
        end else if (fewest != members) begin
          ebc_tb_log::info($sformatf("throughput: node%0d beam %0d stream %0d had a unit of %0d contributors, not %0d",
                                     n, f / 4, f % 4, fewest, members));
          failed = 1'b1;
        end
      end
    end
    if (failed) ebc_tb_log::error("throughput target missed");
  endtask

  // Units of the overload on the east links, by node, from the headers on the wire.
  // A node's run of generated and skip units that holds a skip shows a catch-up,
  // and from the unit before its first skip to its last skip every upstream packet
  // was dropped before the packet that started it arrived.
  int unsigned wire_arrived[4] = '{0, 0, 0, 0};
  int unsigned wire_skips_in[4] = '{0, 0, 0, 0};
  int unsigned wire_forwarded[4] = '{0, 0, 0, 0};
  int unsigned wire_generated[4] = '{0, 0, 0, 0};
  int unsigned wire_skips[4] = '{0, 0, 0, 0};
  int unsigned wire_caught[4] = '{0, 0, 0, 0};
  int unsigned run_length[4][ebc_pkg::NumFlows];
  int unsigned since_skip[4][ebc_pkg::NumFlows];
  bit run_skipped[4][ebc_pkg::NumFlows];

  task watch_east_units();
    foreach (run_length[n, f]) begin
      run_length[n][f] = 0;
      since_skip[n][f] = 0;
      run_skipped[n][f] = 1'b0;
    end
    while (draining) begin
      @(posedge envs[0].nif.clk_core);
      #1;
      for (int n = 0; n < 3; n++) begin
        virtual ebc_tb_link_if link;
        ebc_pkg::ring_hdr_t header;
        int unsigned flow;
        link = ring.link(n, 0);

        // Sent by node n
        if (link.trace_valid === 1'b1 && link.trace_sop === 1'b1) begin
          header = link.trace_data;
          flow = int'(header.beam) * 4 + int'(header.stream);
          if (flow < ebc_pkg::NumFlows && ring.ring.nodes[n].claimed_unit(header.timestamp))
            take_sent_unit(n, flow, header);
        end

        // Arrived at node n + 1
        if (link.out_valid === 1'b1 && link.out_sop === 1'b1) begin
          header = link.out_data;
          if (ring.ring.nodes[n+1].claimed_unit(header.timestamp)) begin
            wire_arrived[n+1]++;
            if (header.kind == 8'd1) wire_skips_in[n+1]++;
          end
        end
      end
    end
  endtask

  function void take_sent_unit(int unsigned n, int unsigned flow, ebc_pkg::ring_hdr_t header);
    if (header.hops != 0) begin
      wire_forwarded[n]++;
      run_length[n][flow] = 0;
      since_skip[n][flow] = 0;
      run_skipped[n][flow] = 1'b0;
    end else if (header.kind != 8'd1) begin
      wire_generated[n]++;
      run_length[n][flow]++;
      since_skip[n][flow]++;
    end else begin
      wire_skips[n]++;
      if (run_length[n][flow] == 0)
        ebc_tb_log::error($sformatf("node%0d: skip packet of beam %0d stream %0d unit %0d follows no generated unit",
                                    n, header.beam, header.stream, header.timestamp));
      else if (!run_skipped[n][flow]) wire_caught[n] += 2;
      else wire_caught[n] += since_skip[n][flow] + 1;
      run_length[n][flow]++;
      since_skip[n][flow] = 0;
      run_skipped[n][flow] = 1'b1;
    end
  endfunction

  // Bound the overload's drops by cause from both sides, from the units on the wire
  function void check_overload_bounds(longint unsigned late_drops[4], longint unsigned full_drops[4],
                                      longint unsigned skip_counts[4]);
    for (int n = 0; n < 4; n++) begin
      longint unsigned late;
      longint unsigned full;
      longint unsigned handled;
      longint unsigned unmade;
      longint unsigned known;
      longint unsigned skips;
      late = late_drops[n];
      full = full_drops[n];
      if (ring.ring.nodes[n].drops_after_claims != 0)
        ebc_tb_log::error($sformatf("node%0d: the model drops %0d packets of units after the overload, which the bounds leave out",
                                    n, ring.ring.nodes[n].drops_after_claims));
      if (n == 0) begin
        if (late + full != 0) ebc_tb_log::error($sformatf("node0: head dropped %0d late and %0d receive queue full",
                                                          late, full));
        continue;
      end

      // Count the units made here and the known queue full drops
      if (n < 3) begin
        skips = wire_skips[n];
        unmade = wire_generated[n] + skips;
        handled = wire_forwarded[n] + unmade;
        known = wire_caught[n];
      end else begin
        // The tail's skip units go to its output with the ones it forwards, so its own
        // skip counter is only bounded by the two
        skips = skip_counts[3];
        handled = tail_claim_matched + tail_claim_differ;
        unmade = tail_generated + skips;
        known = skips;
        ebc_tb_log::info($sformatf("node3: %0d skips counted, %0d skip beam packets, %0d skip packets arrived",
                                   skips, tail_skips, wire_skips_in[3]));
        if (skips > tail_skips || skips + wire_skips_in[3] < tail_skips)
          ebc_tb_log::error($sformatf("node3: %0d skips counted, outside %0d to %0d", skips,
                                      tail_skips > wire_skips_in[3] ? tail_skips - wire_skips_in[3] : 0,
                                      tail_skips));
      end
      ebc_tb_log::info($sformatf(
          "node%0d: %0d packets arrived for %0d units, %0d made here, late %0d and queue full %0d, queue full bounded by %0d to %0d",
          n, wire_arrived[n], handled, unmade, late, full, known, unmade));

      // Check each unit handled once and each drop accounted for
      if (wire_arrived[n] != handled)
        ebc_tb_log::error($sformatf("node%0d: %0d packets arrived for %0d units handled", n,
                                    wire_arrived[n], handled));
      if (late + full != unmade)
        ebc_tb_log::error($sformatf("node%0d: %0d late and %0d queue full drops for %0d units made here", n,
                                    late, full, unmade));
      if (full < known || full > unmade)
        ebc_tb_log::error($sformatf("node%0d: %0d queue full drops, outside %0d to %0d", n, full, known,
                                    unmade));
    end
  endfunction

  // Core cycles since the case started its count
  longint unsigned cycles_run = 0;

  task count_cycles();
    forever begin
      @(posedge envs[0].nif.clk_core);
      cycles_run++;
    end
  endtask

  // Lost-row check of held tail units
  bit checking_lost = 1'b0;
  int unsigned lossy_checked = 0;
  int unsigned lost_units = 0;
  int unsigned lost_rows = 0;
  int unsigned unclear_rows = 0;
  int unsigned last_lost_job = 0;
  int unsigned last_lost_row = 0;
  int unsigned last_row_reach = 0;
  int unsigned zero_rows = 0;
  int unsigned tail_sigma = 40;
  bit [12:0] tail_scale = 13'h1555;
  int unsigned tail_gain = 16;
  bit watching = 1'b0;
  int unsigned stray_flits = 0;

  task test_tail_ram_error();
    longint unsigned unit;
    longint unsigned value;
    longint unsigned opened;
    longint unsigned closed;
    bit [31:0] capture;
    bit [31:0] inject;
    bit [19:0] address;
    bit found;
    ebc_ref_ring_node tail;

    // Load every kept channel's gain, because a channel without one is zero in
    // every row of its unit and a lost row there would look kept
    gain_words = 7 * int'(nmax()) / 8;
    foreach (envs[n]) envs[n].all_gains = 1'b1;
    bring_up();

    // Beam 0 alone reaches node 3, its tail, so only beam 0 writes the group 9 RAMs there
    add_beam(0, "HMMT", 0, 0, 150);
    add_beam(1, "HMT-", 0, 1, 400);
    add_beam(5, "TMH-", 1, 0, 300);
    make_plan(16'h1A00);

    // Raise the noise and scale fewer FFT stages, so that every row of a beam
    // packet holds a value that requantizes to nonzero and a lost row shows
    void'($value$plusargs("RING_SIGMA=%d", tail_sigma));
    void'($value$plusargs("RING_SCALE=%h", tail_scale));
    foreach (envs[n])
      for (int s = 0; s < 4; s++) envs[n].signal.sigma[s] = real'(tail_sigma);
    fft_schedule = int'(tail_scale);

    // Raise every gain 16 times (+RING_GAIN sets another factor). At unity
    // gain the kept channels requantize to a few LSB, and the four weighted
    // contributions stay below one LSB of the tail's 8+8 output in whole rows.
    void'($value$plusargs("RING_GAIN=%d", tail_gain));
    fork
      begin
        foreach (envs[n]) begin
          automatic int node = n;
          fork
            load_scaled_gains(node, tail_gain);
          join_none
        end
        wait fork;
      end
    join
    start();
    fork
      count_cycles();
    join_none
    wait_units(6);
    tail = ring.ring.nodes[3];

    // Hold one unit of beam 0 at the tail
    unit = (ring.now(3) - 2 * nmax() - ebc_pkg::RingReadyMargin) / 512 * 512 + 3 * 512;
    for (int s = 0; s < num_streams; s++) tail.lossy[s][unit] = 1'b1;
    checking_lost = 1'b1;
    fork
      drain_lost_rows(3);
    join_none
    envs[3].cp.read(16'(EBC_ECC_CAPTURE), capture);
    if (capture[31])
      ebc_tb_log::error($sformatf("node3: ECC_CAPTURE reads 0x%08h before the injection", capture));

    // Open the window once the unit's last packet is in the receive queue, so that
    // it covers that packet's job and the end of the job before it
    wait_packet_end(ring.link(2, 0), 0, num_streams - 1, unit, found);
    if (!found) return;
    repeat (4) @(posedge envs[0].nif.clk_core);
    stray_flits = 0;
    watching = 1'b1;
    fork
      watch_quiet(3);
    join_none
    inject = {6'h0, 10'd17, 10'd3, 1'b1, 4'(ebc_pkg::RamTxQueue), 1'b1};
    envs[3].cp.write(16'(EBC_ECC_INJECT), inject);
    opened = cycles_run;
    repeat (300) @(posedge envs[0].nif.clk_core);
    envs[3].cp.write(16'(EBC_ECC_INJECT), 32'h0);
    closed = cycles_run;
    watching = 1'b0;
    ebc_tb_log::info($sformatf("node3: group 9 errors injected for %0d cycles after unit %0d of beam 0 arrived",
                               closed - opened, unit));

    // Check that no other group 9 RAM was written
    if (stray_flits != 0)
      ebc_tb_log::error($sformatf("node3: %0d flits crossed its links during the injection, so another group 9 RAM was written",
                                  stray_flits));

    // Wait for the held units
    wait_all(ring.ring.nodes[0].ready(unit + 4 * 512) + span(2000, 6000));
    for (int s = 0; s < num_streams; s++)
      if (tail.tail_lossy[s].size() != 0)
        ebc_tb_log::error($sformatf("node3: beam 0 stream %0d unit %0d never left the tail", s, unit));
    checking_lost = 1'b0;
    ebc_tb_log::info($sformatf("node3: %0d held units checked, %0d rows lost in %0d units, %0d rows zero in the model",
                               lossy_checked, lost_rows, lost_units, unclear_rows));
    if (lossy_checked != num_streams)
      ebc_tb_log::error($sformatf("node3: %0d of %0d held units were checked", lossy_checked, num_streams));
    ebc_tb_log::info($sformatf("node3: %0d rows of the held units requantize to zero in the model (noise %0d, FFT schedule 0x%04h)",
                               zero_rows, tail_sigma, tail_scale));
    if (zero_rows != 0)
      ebc_tb_log::error($sformatf("node3: %0d rows of the held units are zero in the model, so a lost row there looks kept",
                                  zero_rows));
    if (lost_rows == 0) ebc_tb_log::error("node3: no staging row was lost");
    else ring.coverage.sample_ram(int'(ebc_pkg::RamTxQueue), 1'b1);

    // Check the capture of the last lost row
    envs[3].cp.read(16'(EBC_ECC_CAPTURE), capture);
    address = {4'h1, 16'(32 * (last_lost_job % 3) + last_lost_row)};
    ebc_tb_log::info($sformatf("node3: ECC_CAPTURE reads 0x%08h, expected group 9, instance 0, address 0x%05h to 0x%05h (job %0d)",
                               capture, address, address + 20'(last_row_reach - last_lost_row), last_lost_job));
    if (!capture[31] || capture[23:20] != 4'(ebc_pkg::RamTxQueue) || capture[25:24] != 2'd0 ||
        capture[19:0] < address || capture[19:0] > address + 20'(last_row_reach - last_lost_row))
      ebc_tb_log::error($sformatf("node3: ECC_CAPTURE reads 0x%08h, expected 0x%08h", capture,
                                  {1'b1, 5'h0, 2'd0, 4'(ebc_pkg::RamTxQueue), address}));

    // Check the RAM error counters of every node
    foreach (envs[n]) begin
      for (int g = 0; g < ebc_pkg::NumRamGroups; g++) begin
        envs[n].cp.read_counter(16'h0300 + 16'(8 * g), value);
        if (value != 0)
          ebc_tb_log::error($sformatf("node%0d: group %0d counted %0d single-bit errors", n, g, value));
        envs[n].cp.read_counter(16'h0304 + 16'(8 * g), value);
        if (n == 3 && g == int'(ebc_pkg::RamTxQueue)) begin
          ebc_tb_log::info($sformatf("node3: group 9 counted %0d double-bit errors", value));
          if (value < lost_rows || value > lost_rows + unclear_rows)
            ebc_tb_log::error($sformatf("node3: group 9 counted %0d double-bit errors for %0d lost rows",
                                        value, lost_rows));
        end else if (value != 0) begin
          ebc_tb_log::error($sformatf("node%0d: group %0d counted %0d double-bit errors", n, g, value));
        end
      end
    end
    finish(0);
  endtask

  // Load gain bank 0 of every stream again, scaled, before the streams start
  task load_scaled_gains(int unsigned node, int unsigned scale);
    ebc_tb_cp cp;
    ebc_tb_prng gains;
    cp = envs[node].cp;
    gains = new(mix64(seed ^ 64'h6761_696E ^ longint'(node)));
    cp.write(RegTblSel, 32'(ebc_pkg::TblGain) | (32'((1 << num_streams) - 1) << 4));
    cp.write(RegTblIndex, 0);
    for (int unsigned c = 0; c < gain_words; c++) begin
      int re;
      int im;
      re = int'(scale) * (192 + int'(gains.below(129)));
      im = int'(scale) * (int'(gains.below(97)) - 48);
      cp.write(RegTblData, {16'(im), 16'(re)});
      for (int s = 0; s < num_streams; s++) cp.model.set_gain(s, 0, c, re, im);
    end
    ebc_tb_log::info($sformatf("node%0d: %0d gains of bank 0 loaded at %0d times the usual level", node,
                               gain_words, scale));
  endtask

  // Wait for the last flit of one packet at the far end of a link
  task wait_packet_end(virtual ebc_tb_link_if link, int unsigned beam, int unsigned stream,
                       longint unsigned t, output bit found);
    ebc_pkg::ring_hdr_t header;
    int unsigned left;
    found = 1'b0;
    left = 0;
    for (int cycle = 0; cycle < 40000; cycle++) begin
      @(posedge envs[0].nif.clk_core);
      #1;
      if (link.out_valid !== 1'b1) continue;
      if (link.out_sop === 1'b1) begin
        header = link.out_data;
        found = header.beam == 8'(beam) && header.stream == 8'(stream) && header.timestamp == t;
        left = header.kind == 8'd1 ? 0 : ebc_pkg::RingPacketFlits - 1;
      end else if (left > 0) begin
        left--;
      end
      if (found && left == 0) return;
    end
    found = 1'b0;
    ebc_tb_log::error($sformatf("beam %0d stream %0d unit %0d did not arrive within 40000 cycles", beam,
                                stream, t));
  endtask

  // Count the flits on a node's inputs and outputs while watching is set
  task watch_quiet(int unsigned node);
    virtual ebc_tb_link_if east_in;
    virtual ebc_tb_link_if west_in;
    east_in = ring.link(ring.ring.upstream(node, 0), 0);
    west_in = ring.link(ring.ring.upstream(node, 1), 1);
    while (watching) begin
      @(posedge envs[0].nif.clk_core);
      #1;
      if (east_in.out_valid === 1'b1) stray_flits++;
      if (west_in.out_valid === 1'b1) stray_flits++;
      if (envs[node].nif.east_valid === 1'b1) stray_flits++;
      if (envs[node].nif.west_valid === 1'b1) stray_flits++;
    end
  endtask

  // Take the held units' beam packets from the scoreboard before it compares them
  task drain_lost_rows(int unsigned node);
    ebc_tb_scoreboard board;
    ebc_ref_ring_node model;
    board = envs[node].scoreboard;
    model = ring.ring.nodes[node];
    while (checking_lost) begin
      @(posedge envs[0].nif.clk_core);
      for (int f = 0; f < ebc_pkg::NumFlows; f++) begin
        while (board.beam_seen[f].size() > 0 && model.tail_lossy[f].size() > 0 &&
               board.beam_seen[f][0].packet.timestamp == model.tail_lossy[f][0].timestamp) begin
          ebc_ref_ring_packet unit;
          ebc_tb_seen item;
          unit = model.tail_lossy[f].pop_front();
          item = board.beam_seen[f].pop_front();
          check_lost_rows(node, unit, item.packet);
        end
      end
    end
  endtask

  // One value of a beam packet's payload, in kept-channel order
  static function bit [15:0] beam_value(ebc_ref_packet packet, int unsigned channel);
    int unsigned beat;
    beat = packet.fmt == 1 ? 1 + channel / 64 : 1 + channel / 32;
    if (beat >= packet.beats.size()) return 16'hFFFF;
    if (packet.fmt == 1) return {8'h0, packet.beats[beat][8*(channel%64)+:8]};
    return packet.beats[beat][16*(channel%32)+:16];
  endfunction

  // A held unit may have lost staging rows. Each row must be the model's sum or
  // zero, the lost rows must be one run, and the rest of the packet must be exact.
  // A row whose sum requantizes to zero may or may not have been lost.
  function void check_lost_rows(int unsigned node, ebc_ref_ring_packet unit, ebc_ref_packet got);
    ebc_ref_ring_node model;
    ebc_ref_packet full;
    ebc_ref_packet want;
    bit [31:0] lost;
    bit [31:0] maybe;
    bit [31:0] wrong;
    bit flagged;
    int low;
    int high;
    int unsigned job;
    string why;
    model = ring.ring.nodes[node];
    full = model.tail_with_lost_rows(unit, '0);
    lost = '0;
    maybe = '0;
    wrong = '0;
    flagged = got.flags[ebc_pkg::RingFlagRamError];
    lossy_checked++;
    for (int r = 0; r < ebc_pkg::ChunkRows; r++) begin
      bit exact;
      bit zero;
      bit model_zero;
      exact = 1'b1;
      zero = 1'b1;
      model_zero = 1'b1;
      for (int i = 0; i < ebc_pkg::BeamLanes; i++) begin
        if (beam_value(got, 14 * r + i) != beam_value(full, 14 * r + i)) exact = 1'b0;
        if (beam_value(got, 14 * r + i) != 0) zero = 1'b0;
        if (beam_value(full, 14 * r + i) != 0) model_zero = 1'b0;
      end
      if (model_zero) zero_rows++;
      if (zero && !exact) lost[r] = 1'b1;
      else if (zero) maybe[r] = 1'b1;
      else if (!exact) wrong[r] = 1'b1;
    end
    if (wrong != 0)
      ebc_tb_log::error($sformatf("node%0d: beam %0d stream %0d unit %0d rows 0x%08h are neither the model's sums nor zero",
                                  node, unit.beam, unit.stream, unit.timestamp, wrong));

    // Find the run of lost rows and how far it can reach into rows that are zero anyway
    low = -1;
    high = -1;
    for (int r = 0; r < ebc_pkg::ChunkRows; r++) begin
      if (!lost[r]) continue;
      if (low < 0) low = r;
      high = r;
    end
    if (low >= 0) begin
      for (int r = low; r <= high; r++) begin
        if (!lost[r] && !maybe[r])
          ebc_tb_log::error($sformatf("node%0d: beam %0d stream %0d unit %0d lost rows 0x%08h, not one run",
                                      node, unit.beam, unit.stream, unit.timestamp, lost));
      end
      lost_rows += high - low + 1;
      while (low > 0 && maybe[low-1]) begin
        low--;
        unclear_rows++;
      end
      for (int r = high + 1; r < ebc_pkg::ChunkRows && maybe[r]; r++) unclear_rows++;
    end else if (flagged) begin
      lost_rows++;
      unclear_rows += $countones(maybe) > 0 ? $countones(maybe) - 1 : 0;
      for (int r = 0; r < ebc_pkg::ChunkRows; r++) if (maybe[r] && low < 0) low = r;
      high = low;
    end

    // Compare the packet with the lost rows zeroed and the flag set when a row went
    want = model.tail_with_lost_rows(unit, lost != 0 ? lost : flagged ? maybe : '0);
    if (!want.compare(got, why)) begin
      ebc_tb_log::error($sformatf("node%0d: beam %0d stream %0d unit %0d with lost rows 0x%08h differs: %s",
                                  node, unit.beam, unit.stream, unit.timestamp, lost, why));
      ebc_tb_log::info($sformatf("node%0d:   expected %s", node, want.sprint()));
      ebc_tb_log::info($sformatf("node%0d:   seen     %s", node, got.sprint()));
    end
    ebc_tb_log::info($sformatf("node%0d: beam %0d stream %0d unit %0d lost rows 0x%08h, rows zero in the model 0x%08h, flags 0x%02h",
                               node, unit.beam, unit.stream, unit.timestamp, lost, maybe, got.flags));
    if (lost == 0 && !flagged) return;

    // The row path takes the three staging banks in turn from bank 0, one per data job
    job = int'((unit.timestamp - beams_at) / 512) * num_streams + unit.stream;
    lost_units++;
    if (lost_units == 1 || job >= last_lost_job) begin
      last_lost_job = job;
      last_lost_row = high < 0 ? 0 : high;
      last_row_reach = last_lost_row;
      while (last_row_reach + 1 < ebc_pkg::ChunkRows && maybe[last_row_reach+1]) last_row_reach++;
    end
  endfunction

  // Header arrivals at a node's two inputs, by core cycle
  longint unsigned header_cycles[$];
  bit recording = 1'b0;

  task record_headers(int unsigned node);
    virtual ebc_tb_link_if inputs[2];
    for (int d = 0; d < 2; d++) inputs[d] = ring.link(ring.ring.upstream(node, d), d);
    recording = 1'b1;
    while (recording) begin
      @(posedge envs[0].nif.clk_core);
      #1;
      for (int d = 0; d < 2; d++)
        if (inputs[d].out_valid === 1'b1 && inputs[d].out_sop === 1'b1) header_cycles.push_back(cycles_run);
    end
  endtask

  // Wait until a node sends inside a data packet and receives inside one, three time units after an edge
  task wait_mid_packet(int unsigned node, output bit found);
    virtual ebc_tb_node_if nif;
    virtual ebc_tb_link_if inputs[2];
    int unsigned left[4];
    nif = envs[node].nif;
    for (int d = 0; d < 2; d++) inputs[d] = ring.link(ring.ring.upstream(node, d), d);
    left = '{0, 0, 0, 0};
    found = 1'b0;
    for (int cycle = 0; cycle < 200000; cycle++) begin
      bit valid[4];
      bit sop[4];
      bit [7:0] kind[4];
      bit sending;
      bit receiving;
      @(posedge nif.clk_core);
      #3;
      valid = '{nif.east_valid === 1'b1, nif.west_valid === 1'b1, inputs[0].out_valid === 1'b1,
                inputs[1].out_valid === 1'b1};
      sop = '{nif.east_sop === 1'b1, nif.west_sop === 1'b1, inputs[0].out_sop === 1'b1,
              inputs[1].out_sop === 1'b1};
      kind = '{nif.east_data[7:0], nif.west_data[7:0], inputs[0].out_data[7:0], inputs[1].out_data[7:0]};
      for (int k = 0; k < 4; k++) begin
        if (valid[k] && sop[k]) left[k] = kind[k] == 8'd1 ? 0 : ebc_pkg::RingPacketFlits - 1;
        else if (valid[k] && left[k] > 0) left[k]--;
        else if (!valid[k]) left[k] = 0;
      end

      // Stop on payload flits with more to come on both sides
      sending = (valid[0] && !sop[0] && left[0] > 1) || (valid[1] && !sop[1] && left[1] > 1);
      receiving = (valid[2] && !sop[2] && left[2] > 1) || (valid[3] && !sop[3] && left[3] > 1);
      if (sending && receiving) begin
        found = 1'b1;
        ebc_tb_log::info($sformatf("node%0d: outputs E %0d W %0d and inputs E %0d W %0d flits from the end of their packets",
                                   node, left[0], left[1], left[2], left[3]));
        return;
      end
    end
    ebc_tb_log::error($sformatf("node%0d: never sent and received inside packets at once", node));
  endtask

  // Close a packet that a core reset cut short at the sender, after checking the flits sent
  function void cut_sender(int unsigned node, int unsigned dir);
    ebc_tb_link_agent agent;
    ebc_tb_flight flight;
    ebc_pkg::ring_hdr_t header;
    ebc_ref_ring_packet want;
    int unsigned flow;
    agent = ring.agent(node, dir);
    flight = agent.open;
    if (flight == null) return;
    agent.open = null;
    flight.closed = 1'b1;
    flight.closed_cycle = agent.cycle;
    flight.checked = 1'b1;
    header = flight.flits[0];
    flow = int'(header.beam) * 4 + int'(header.stream);
    want = null;
    if (flow < ebc_pkg::NumFlows) begin
      for (int i = 0; i < ring.ring.nodes[node].sent[dir][flow].size(); i++) begin
        if (ring.ring.nodes[node].sent[dir][flow][i].timestamp == header.timestamp) begin
          want = ring.ring.nodes[node].sent[dir][flow][i];
          ring.ring.nodes[node].sent[dir][flow].delete(i);
          break;
        end
      end
    end
    if (want == null) begin
      ebc_tb_log::error($sformatf("%s: the cut packet of beam %0d stream %0d unit %0d was not predicted",
                                  agent.name, header.beam, header.stream, header.timestamp));
      return;
    end
    foreach (flight.flits[k])
      if (k < want.flits.size() && flight.flits[k] != want.flits[k])
        ebc_tb_log::error($sformatf("%s: flit %0d of the cut packet %s differs", agent.name, k, want.sprint()));
    flight.model = want;
    ebc_tb_log::info($sformatf("%s: reset cut %s after %0d of %0d flits", agent.name, want.sprint(),
                               flight.flits.size(), want.flits.size()));

    // Hand the cut packet to its receiver, which drops it as a CRC failure
    if (flight.emerged == flight.delivered && flight.delivered > 0 && !flight.arrived) begin
      flight.arrived = 1'b1;
      flight.arrival_count = ring.now(agent.receiver);
      agent.arrivals++;
    end
  endfunction

  // Poll LOCK until the RAMs are ready, giving the cycles between which they became so
  task poll_ram_ready(int unsigned node, output longint unsigned low, output longint unsigned high);
    bit [31:0] data;
    low = cycles_run;
    high = '1;
    for (int i = 0; i <= 20000; i++) begin
      longint unsigned read_start;
      read_start = cycles_run;
      envs[node].cp.read(RegLock, data);
      if (data[1]) begin
        high = cycles_run;
        return;
      end
      low = read_start;
    end
    ebc_tb_log::error($sformatf("node%0d: RAMs not ready 20000 reads after the core reset", node));
  endtask

  // RAM clear of node 1 at power-on, in cycles after the release of its reset
  bit measure_clear = 1'b0;
  longint unsigned clear_low = 0;
  longint unsigned clear_high = 0;

  // First release, from a cycle on, after which the clear ends at least a margin away from
  // every header that the inputs' 896-cycle pattern brings
  function longint unsigned quiet_release(longint unsigned earliest, longint unsigned since);
    longint unsigned margin;
    margin = 48;
    for (longint unsigned release_at = earliest; release_at < earliest + 896; release_at++) begin
      longint unsigned first;
      longint unsigned last;
      bit clear;
      first = release_at + clear_low - margin;
      last = release_at + clear_high + margin;
      clear = 1'b1;
      foreach (header_cycles[i]) begin
        if (header_cycles[i] < since) continue;
        if ((last - header_cycles[i]) / 896 != (first - 1 - header_cycles[i]) / 896) clear = 1'b0;
      end
      if (clear) return release_at;
    end
    ebc_tb_log::info("no release keeps the end of the clear clear of the input headers");
    return earliest;
  endfunction

  task test_middle_reset_midpacket();
    longint unsigned reset_count;
    longint unsigned reset_cycle;
    longint unsigned release_at;
    longint unsigned release_cycle;
    longint unsigned ready_low;
    longint unsigned ready_high;
    longint unsigned at;
    longint unsigned value;
    longint unsigned generated_at_reset[2];
    longint unsigned crc_at_reset[2];
    int unsigned at_release[2][string];
    int unsigned at_rejoin[2][string];
    int unsigned slacks[4];
    int unsigned busy;
    int unsigned ignored;
    bit cut[2];
    bit found;
    bit [31:0] data;
    bit error;
    fork
      count_cycles();
    join_none
    measure_clear = 1'b1;
    bring_up();
    ebc_tb_log::info($sformatf("node1: RAM clear at power-on ended %0d to %0d cycles after the release",
                               clear_low, clear_high));

    // Node 1 is a middle node of three beams and outside two, in both directions
    add_beam(0, "HMMT", 0, 0, 150);
    add_beam(1, "HMMT", 0, 1, 400);
    add_beam(2, "H-MT", 0, 0, 650);
    add_beam(5, "MMHT", 1, 0, 150);
    add_beam(6, "M-HT", 1, 1, 400);

    // The node after node 1 waits 2,000 samples past the launch, so that the first
    // packet forwarded after the clear finds three of its units outstanding
    deadline_base = 1000;
    deadline_step = 1000;
    make_plan(16'h1B00);
    start();
    fork
      record_headers(1);
    join_none
    wait_units(8);

    // Reset node 1 inside packets, links running
    wait_mid_packet(1, found);
    if (!found) return;
    ring.ring.nodes[1].in_reset = 1'b1;
    envs[1].core_reset_assert();
    envs[1].coverage.sample_reset(1'b1);
    ring.coverage.sample_reset(1, 1'b1);
    reset_cycle = cycles_run;
    reset_count = ring.now(1);
    for (int d = 0; d < 2; d++) begin
      generated_at_reset[d] = ring.ring.nodes[2-2*d].generated[d];
      crc_at_reset[d] = ring.ring.nodes[2-2*d].drops[d][ebc_pkg::DropCrc];
    end
    ebc_tb_log::info($sformatf("node1: core reset inside packets near count %0d, links running", reset_count));

    // Close the packets that the reset cut
    repeat (4) @(posedge envs[1].nif.clk_core);
    for (int d = 0; d < 2; d++) begin
      cut[d] = ring.agent(1, d).open != null;
      cut_sender(1, d);
    end
    if (!cut[0] && !cut[1]) ebc_tb_log::error("node1: the reset cut no packet on its outputs");

    // Hold the reset for at least 4,000 cycles, and release it so that the clear ends
    // between the input headers, because a header next to its end cannot be called
    release_at = quiet_release(reset_cycle + 4000, reset_cycle - 2 * 896);
    busy = 0;
    while (cycles_run + 1 < release_at) begin
      @(posedge envs[1].nif.clk_core);
      if (envs[1].nif.east_valid !== 1'b0 || envs[1].nif.west_valid !== 1'b0) busy++;
    end
    if (busy != 0) ebc_tb_log::error($sformatf("node1: ring outputs busy in %0d cycles of its reset", busy));

    // Release node 1 and keep its ring model in reset through the clear
    ring.reset_node(1);
    envs[1].core_reset_release(0);
    release_cycle = cycles_run;
    envs[1].model.ring = ring.ring.nodes[1];
    for (int d = 0; d < 2; d++) at_release[d] = ring.agent(1, d).actions;
    envs[1].cp.transfer(1'b0, RegArmPending, 32'h0, 4'h0, data, error);
    if (error || data != 0)
      ebc_tb_log::error($sformatf("node1: ARM_PENDING reads 0x%08h (PSLVERR %b) after a core reset",
                                  data, error));
    poll_ram_ready(1, ready_low, ready_high);
    ebc_tb_log::info($sformatf("node1: reset held %0d cycles, RAMs ready %0d to %0d cycles after the release",
                               release_cycle - reset_cycle, ready_low - release_cycle,
                               ready_high - release_cycle));

    // Drop what arrived during the clear from the model
    foreach (header_cycles[i])
      if (header_cycles[i] + 2 >= ready_low && header_cycles[i] <= ready_high + 2)
        ebc_tb_log::error($sformatf("node1: a header arrived in cycle %0d, too close to the end of the clear (%0d to %0d) to call",
                                    header_cycles[i], ready_low, ready_high));
    ignored = 0;
    for (int d = 0; d < 2; d++) begin
      ebc_tb_link_agent agent;
      agent = ring.agent(ring.ring.upstream(1, d), d);
      foreach (agent.flights[i]) begin
        if (agent.flights[i].handled || agent.flights[i].emerged == 0) continue;
        agent.flights[i].handled = 1'b1;
        ignored++;
      end
    end
    ring.ring.nodes[1].in_reset = 1'b0;
    ebc_tb_log::info($sformatf("node1: %0d packets in flight at the end of the clear are ignored", ignored));

    // Check arms and banks after the reset
    envs[1].cp.read(RegArmDraining, data);
    if (data != 0) ebc_tb_log::error($sformatf("node1: ARM_DRAINING reads 0x%08h after a core reset", data));
    envs[1].cp.read(RegActiveBanks, data);
    if (data != 0) ebc_tb_log::error($sformatf("node1: ACTIVE_BANKS reads 0x%08h after a core reset", data));
    for (int s = 0; s < num_streams; s++) envs[1].cp.check_shadow(s, "after a core reset");
    for (int d = 0; d < 2; d++)
      if (ring.ring.nodes[2-2*d].generated[d] == generated_at_reset[d])
        ebc_tb_log::error($sformatf("node%0d generated no unit while node 1 was down", 2 - 2 * d));

    // Rejoin node 1 while its neighbours catch up
    fork
      begin
        envs[1].bring_up();
        recalibrate(1);
        rejoin(1, at);
      end
      measure_catch_up(1, 2, 0);
      measure_catch_up(1, 0, 1);
    join

    // Check one CRC drop per cut packet
    for (int d = 0; d < 2; d++) begin
      longint unsigned crc;
      crc = ring.ring.nodes[2-2*d].drops[d][ebc_pkg::DropCrc] - crc_at_reset[d];
      ebc_tb_log::info($sformatf("node%0d: %0d CRC drops predicted for the cut on link 1%s", 2 - 2 * d,
                                 crc, d == 0 ? "E" : "W"));
      if (crc != (cut[d] ? 1 : 0))
        ebc_tb_log::error($sformatf("node%0d: the model predicts %0d CRC drops for %0d cut packets", 2 - 2 * d,
                                    crc, cut[d]));
    end

    // Until its beams land node 1 only forwards, and its counters say so
    envs[1].wait_count(ring.ring.nodes[1].ready(at) - 512);
    for (int link = 0; link < 2; link++) begin
      envs[1].cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(link) + LinkGenerated, value);
      if (value != 0)
        ebc_tb_log::error($sformatf("node1: link %0d counted %0d generated units before its beams landed",
                                    link, value));
      envs[1].cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(link) + LinkSkipSent, value);
      if (value != 0)
        ebc_tb_log::error($sformatf("node1: link %0d counted %0d skip packets before its beams landed",
                                    link, value));
    end
    for (int d = 0; d < 2; d++) begin
      at_rejoin[d] = ring.agent(1, d).actions;
      check_actions(d, at_release[d], at_rejoin[d], "forward, off");
    end

    // Check the sums and every counter after the rejoin
    recording = 1'b0;
    envs[3].scoreboard.quality_from = at + 8 * nmax();
    wait_all(ring.ring.nodes[0].ready(at + 8 * nmax() + span(512, 8 * 512)) + span(1000, 4000));
    slacks = '{0, int'((at - reset_count) / 512) + 16, 0, 0};
    finish_nodes(slacks);
    foreach (ring.ring.nodes[n])
      ebc_tb_log::info($sformatf("node%0d: drops W-in crc %0d late %0d early %0d, E-in crc %0d late %0d early %0d, skips %0d/%0d",
                                 n, ring.ring.nodes[n].drops[0][ebc_pkg::DropCrc],
                                 ring.ring.nodes[n].drops[0][ebc_pkg::DropLate],
                                 ring.ring.nodes[n].drops[0][ebc_pkg::DropEarly],
                                 ring.ring.nodes[n].drops[1][ebc_pkg::DropCrc],
                                 ring.ring.nodes[n].drops[1][ebc_pkg::DropLate],
                                 ring.ring.nodes[n].drops[1][ebc_pkg::DropEarly],
                                 ring.ring.nodes[n].skips_sent[0], ring.ring.nodes[n].skips_sent[1]));
    for (int d = 0; d < 2; d++) begin
      int unsigned combined;
      combined = ring.agent(1, d).actions.exists("combine") ? ring.agent(1, d).actions["combine"] : 0;
      if (at_rejoin[d].exists("combine")) combined -= at_rejoin[d]["combine"];
      if (combined == 0) ebc_tb_log::error($sformatf("node1 combined no unit on link %s after it rejoined",
                                                     d == 0 ? "E" : "W"));
    end
    for (int f = 0; f < ebc_pkg::NumFlows; f++) begin
      int unsigned members;
      if (!planned[f/4] || f % 4 >= num_streams) continue;
      members = 0;
      for (int n = 0; n < 4; n++) if (roles[f/4][n] != "-") members++;
      if (envs[3].scoreboard.beam_fewest[f] != members)
        ebc_tb_log::error($sformatf("tail node3: beam %0d stream %0d has a unit of %0d contributors after the rejoin, not %0d",
                                    f / 4, f % 4, envs[3].scoreboard.beam_fewest[f], members));
    end
  endtask

  // Fault counters of one node in a fixed order, named by fault_name
  task read_faults(int unsigned node, output longint unsigned values[$]);
    longint unsigned value;
    values.delete();
    for (int link = 0; link < 2; link++) begin
      for (int c = 0; c < ebc_pkg::NumDropCauses; c++) begin
        envs[node].cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(link) + LinkDropOffset[c],
                                   value);
        values.push_back(value);
      end
      envs[node].cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(link) + LinkSkipSent, value);
      values.push_back(value);
      envs[node].cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(link) + LinkBeamOutDrop,
                                 value);
      values.push_back(value);
    end
    for (int s = 0; s < num_streams; s++) begin
      for (int k = 0; k < 3; k++) begin
        envs[node].cp.read_counter(RegStreamRingCntBase + StreamCntStride * 16'(s) + 16'(4 * k),
                                   value);
        values.push_back(value);
      end
    end
  endtask

  function string fault_name(int index);
    int link_counters;
    link_counters = ebc_pkg::NumDropCauses + 2;
    if (index < 2 * link_counters) begin
      int link;
      int k;
      link = index / link_counters;
      k = index % link_counters;
      if (k < ebc_pkg::NumDropCauses) return $sformatf("link %0d drop cause %0d", link, k);
      return $sformatf("link %0d %s", link, k == ebc_pkg::NumDropCauses ? "skips sent" :
                       "beam output drops");
    end
    index -= 2 * link_counters;
    case (index % 3)
      0: return $sformatf("stream %0d blanked rows", index / 3);
      1: return $sformatf("stream %0d tag misses", index / 3);
      default: return $sformatf("stream %0d beam saturations", index / 3);
    endcase
  endfunction
endclass
