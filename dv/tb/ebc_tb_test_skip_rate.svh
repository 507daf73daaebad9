// Beam skip headers at the output rate

class ebc_tb_test_skip_rate extends ebc_tb_test_ring;
  localparam int unsigned TailDeadline = 400;

  // Skip packets of every flow reach the node 200 samples after their unit is
  // ready. For one unit, TREADY falls 50 samples before its burst and rises
  // 250 cycles after the burst's first flit.
  localparam int unsigned ArrivalDelay = 200;
  localparam int unsigned StallLead = 50;
  localparam int unsigned StallCycles = 250;
  localparam int unsigned UnitsBefore = 4;
  localparam int unsigned UnitsAfter = 3;

  // An antenna header leaves after its packet is complete, so the earliest
  // departure seen before the stall bounds the completion of each later chunk
  // of its stream. A packet whose bound falls less than this many samples
  // after TREADY rises cannot be called waiting or not.
  localparam int unsigned DecideMargin = 256;

  // A line idle for this many cycles ends a burst of skip packets
  localparam int unsigned BurstGap = 100;

  typedef struct {
    int unsigned kind;
    int unsigned stream;
    int unsigned beam;
    longint unsigned timestamp;
    bit skip;
    int unsigned beats;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned first_count;
  } departure_t;

  ebc_tb_env env;
  int unsigned stream_epochs[4];

  // Output beats by cycle, packets as they left, and the first flit of every burst
  bit trace_valid[$];
  bit trace_ready[$];
  longint unsigned trace_count[$];
  departure_t departures[$];
  longint unsigned bursts[$];
  bit watching = 1'b1;

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    super.new(name, seed, envs, num_streams, max_log2n);
    env = envs[0];
  endfunction

  static task run_skip_rate(string name, longint unsigned seed, ebc_tb_env envs[$],
                            int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_skip_rate test;
    if (envs.size() != 1) begin
      ebc_tb_log::error($sformatf("%s needs the single-node harness", name));
      return;
    end
    test = new(name, seed, envs, num_streams, max_log2n);
    test.run_rate();
  endtask

  task wait_exact(longint unsigned count);
    while (ring.now(0) < count) @(posedge env.nif.clk_core);
  endtask

  // Record the output and the ring inputs of the node in every cycle. Cycle c
  // is sampled at the edge that ends it, with T of the cycle after it.
  task monitor();
    virtual ebc_tb_axis_out_if out;
    virtual ebc_tb_link_if east_in;
    virtual ebc_tb_link_if west_in;
    departure_t open;
    bit is_open;
    int unsigned left;
    longint unsigned idle;
    longint unsigned cycle;
    out = env.sink.vif;
    east_in = ring.link(0, 1);
    west_in = ring.link(0, 0);
    is_open = 1'b0;
    left = 0;
    idle = BurstGap;
    cycle = 0;
    while (watching) begin
      bit valid;
      bit ready;
      @(posedge env.nif.clk_core);
      valid = out.rst_n === 1'b1 && out.tvalid === 1'b1;
      ready = out.tready === 1'b1;
      trace_valid.push_back(valid);
      trace_ready.push_back(ready);
      trace_count.push_back(ring.now(0));

      // Note the first flit after a quiet line
      if (west_in.out_valid === 1'b1 || east_in.out_valid === 1'b1) begin
        if (idle >= BurstGap) bursts.push_back(cycle);
        idle = 0;
      end else begin
        idle++;
      end

      // Assemble packets from their header fields
      if (valid && ready) begin
        if (!is_open) begin
          ebc_pkg::out_hdr_t header;
          header = out.tdata;
          open.kind = int'(header.kind);
          open.stream = int'(header.stream);
          open.beam = int'(header.beam);
          open.timestamp = header.timestamp;
          open.skip = header.flags[ebc_pkg::RingFlagSkip];
          open.beats = 1 + int'(header.payload_beats);
          open.first_cycle = cycle;
          open.first_count = ring.now(0);
          left = int'(header.payload_beats);
          is_open = 1'b1;
        end else begin
          left--;
        end
        if (left == 0) begin
          open.last_cycle = cycle;
          departures.push_back(open);
          is_open = 1'b0;
        end
      end
      cycle++;
    end
  endtask

  // Skip packet of a unit as the upstream neighbour would send it
  function ebc_ref_ring_packet skip_header(int unsigned beam, int unsigned stream,
                                           longint unsigned unit);
    ebc_ref_ring_packet packet;
    packet = new();
    packet.kind = 1;
    packet.beam = beam;
    packet.stream = stream;
    packet.timestamp = unit;
    packet.log2n = 8;
    packet.chunk = 0;
    packet.beam_epoch = plan[0][beam].epoch;
    packet.stream_epoch = stream_epochs[stream];
    packet.contributors = 0;
    packet.flags = 1 << ebc_pkg::RingFlagSkip;
    packet.hops = 0;
    for (int c = 0; c < ebc_pkg::ChunkChannels; c++) begin
      packet.re[c] = 0;
      packet.im[c] = 0;
    end
    packet.seal();
    return packet;
  endfunction

  // Put the skip packets of every flow of one direction on its input, back to back
  function int unsigned start_burst(longint unsigned unit, int unsigned dir);
    virtual ebc_tb_link_if link;
    int unsigned count;
    link = ring.link(0, dir);
    count = 0;
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      if (int'(plan[0][b].dir) != int'(dir)) continue;
      for (int s = 0; s < num_streams; s++) begin
        ebc_ref_ring_packet packet;
        packet = skip_header(b, s, unit);
        link.inject_flits[count] = packet.flits[0];
        count++;
      end
    end
    link.inject_length = count;
    link.inject_headers = 1'b1;
    link.inject_gap = 1;
    link.inject_left = 1;
    return count;
  endfunction

  // Send a burst per direction for every unit until the beams go off
  task inject_all();
    int unsigned lead;
    longint unsigned unit;
    lead = (ring.link(0, 0).latency * 4 + 6) / 7;
    unit = beams_at;
    forever begin
      int unsigned expected[2];
      int unsigned injected_before[2];
      int unsigned cycles;
      wait_exact(ring.ring.nodes[0].ready(unit) + ArrivalDelay - lead);
      if (unit >= ring.end_unit) break;
      for (int d = 0; d < 2; d++) begin
        injected_before[d] = ring.agent(0, d).injected;
        expected[d] = start_burst(unit, d);
      end
      for (cycles = 0; cycles < 100; cycles++) begin
        if (ring.agent(0, 0).injected - injected_before[0] == expected[0] &&
            ring.agent(0, 1).injected - injected_before[1] == expected[1])
          break;
        @(posedge env.nif.clk_core);
      end
      if (cycles == 100)
        ebc_tb_log::error($sformatf("the skip packets of unit %0d were not all put on the inputs",
                                    unit));
      unit += 512;
    end
  endtask

  // Hold TREADY low from StallLead samples before a unit's burst until
  // StallCycles after its first flit, and return the cycle of that flit
  task stall_around(longint unsigned unit, output longint unsigned first_flit,
                    output longint unsigned stall_from);
    int unsigned seen;
    int unsigned cycles;
    wait_exact(ring.ring.nodes[0].ready(unit) + ArrivalDelay - StallLead);
    @(posedge env.nif.clk_core);
    #1;
    env.sink.stall(1000000);
    stall_from = trace_valid.size() + 1;
    seen = bursts.size();
    ebc_tb_log::info($sformatf("holding TREADY low from count %0d for the burst of unit %0d",
                               ring.now(0), unit));
    for (cycles = 0; bursts.size() == seen && cycles < 2000; cycles++) begin
      @(posedge env.nif.clk_core);
      #1;
    end
    if (bursts.size() == seen) begin
      ebc_tb_log::error($sformatf("the burst of unit %0d never reached the node", unit));
      first_flit = trace_valid.size();
      env.sink.stall_cycles = 0;
      return;
    end
    first_flit = bursts[seen];

    // The sink drives TREADY of the next cycle at the next edge
    env.sink.stall_cycles = int'(first_flit + StallCycles - trace_valid.size() - 1);
  endtask

  // Earliest departure of each stream's antenna packets, in samples after their timestamp
  function void antenna_bounds(longint unsigned before_cycle, output longint unsigned bound[4],
                               output bit known[4]);
    foreach (known[s]) known[s] = 1'b0;
    foreach (departures[i]) begin
      departure_t d;
      d = departures[i];
      if (d.kind != int'(ebc_pkg::PktAntenna) || d.first_cycle >= before_cycle || d.stream >= 4)
        continue;
      if (!known[d.stream] || d.first_count - d.timestamp < bound[d.stream])
        bound[d.stream] = d.first_count - d.timestamp;
      known[d.stream] = 1'b1;
    end
  endfunction

  // After TREADY rises, TVALID must stay high until the last packet that waited has left
  task check_rate(longint unsigned unit, longint unsigned first_flit, longint unsigned stall_from);
    longint unsigned rise;
    longint unsigned rise_count;
    longint unsigned bound[4];
    bit known[4];
    longint unsigned last;
    int unsigned skips;
    int unsigned antenna;
    int unsigned beats;
    int unsigned low_valid;
    int unsigned low_ready;
    int unsigned last_skip;
    int unsigned flows;
    flows = 0;
    for (int b = 0; b < ebc_pkg::NumBeams; b++) if (planned[b]) flows += num_streams;

    // Let the backlog and the next chunk boundary leave
    repeat (StallCycles + 3000) @(posedge env.nif.clk_core);
    #1;
    rise = first_flit;
    while (rise < trace_ready.size() && !trace_ready[rise]) rise++;
    if (rise >= trace_ready.size()) begin
      ebc_tb_log::error("TREADY never rose after the stall");
      return;
    end
    if (rise != first_flit + StallCycles)
      ebc_tb_log::error($sformatf("TREADY rose %0d cycles after the first flit, not %0d",
                                  rise - first_flit, StallCycles));
    for (longint unsigned c = stall_from; c < rise; c++)
      if (trace_ready[c]) begin
        ebc_tb_log::error($sformatf("TREADY was high %0d cycles into the stall", c - stall_from));
        break;
      end
    rise_count = trace_count[rise];
    antenna_bounds(stall_from, bound, known);
    for (int s = 0; s < num_streams; s++) begin
      if (!known[s]) begin
        ebc_tb_log::error($sformatf("no antenna packet of stream %0d left before the stall", s));
        return;
      end
      ebc_tb_log::info($sformatf("stream %0d: antenna headers left %0d samples after their timestamp at the earliest",
                                 s, bound[s]));
    end

    // Skip headers of the unit, and antenna packets complete by the rise
    last = rise;
    skips = 0;
    antenna = 0;
    beats = 0;
    last_skip = 0;
    foreach (departures[i]) begin
      departure_t d;
      bit waiting;
      d = departures[i];
      if (d.last_cycle < rise) continue;
      waiting = 1'b0;
      if (d.kind == int'(ebc_pkg::PktBeam) && d.timestamp == unit) begin
        if (!d.skip)
          ebc_tb_log::error($sformatf("beam %0d stream %0d unit %0d left as a data unit", d.beam,
                                      d.stream, unit));
        waiting = 1'b1;
        skips++;
        if (d.last_cycle - rise + 1 > last_skip) last_skip = int'(d.last_cycle - rise + 1);
      end else if (d.kind == int'(ebc_pkg::PktAntenna) && d.stream < num_streams) begin
        longint unsigned complete;
        complete = d.timestamp + bound[d.stream];
        if (complete <= rise_count) begin
          waiting = 1'b1;
          antenna++;
        end else if (complete <= rise_count + DecideMargin) begin
          ebc_tb_log::error($sformatf(
                            "antenna packet of stream %0d at %0d is complete by %0d, too close to the rise at %0d to call",
                            d.stream, d.timestamp, complete, rise_count));
        end
      end
      if (!waiting) continue;
      beats += d.beats;
      if (d.last_cycle > last) last = d.last_cycle;
    end
    if (skips != flows)
      ebc_tb_log::error($sformatf("%0d skip headers of unit %0d left after the stall, %0d expected",
                                  skips, unit, flows));

    // Count the cycles in which no beat was offered
    low_valid = 0;
    low_ready = 0;
    for (longint unsigned c = rise; c <= last; c++) begin
      if (!trace_valid[c]) low_valid++;
      if (!trace_ready[c]) low_ready++;
    end
    ebc_tb_log::info($sformatf(
                     "unit %0d: TREADY low from %0d cycles before the burst to %0d after it, then %0d skip headers and %0d antenna packets (%0d beats) left in %0d cycles, the last skip header in cycle %0d",
                     unit, first_flit - stall_from, rise - first_flit, skips, antenna, beats,
                     last - rise + 1, last_skip));
    ebc_tb_log::info($sformatf("TVALID low in %0d of %0d cycles after TREADY rose", low_valid,
                               last - rise + 1));
    if (low_ready != 0)
      ebc_tb_log::error($sformatf("TREADY was low in %0d cycles of the drain", low_ready));
    if (low_valid != 0)
      ebc_tb_log::error($sformatf(
                        "TVALID was low in %0d of the %0d cycles until the last of %0d waiting packets left, expected high in every cycle",
                        low_valid, last - rise + 1, skips + antenna));
  endtask

  // The decisions and the tail path do not see TREADY, so a header that left
  // an earlier unit's burst with TREADY high within StallCycles of its first
  // flit shows that the stalled unit's headers were in their banks by the rise
  function void check_delivery(longint unsigned stalled);
    longint unsigned latest;
    int unsigned units;
    latest = 0;
    units = 0;
    for (longint unsigned unit = beams_at; unit < stalled; unit += 512) begin
      longint unsigned first;
      longint unsigned last;
      longint unsigned burst;
      int unsigned count;
      int unsigned low;
      int index;
      count = 0;
      first = '1;
      last = 0;
      foreach (departures[i]) begin
        if (departures[i].kind != int'(ebc_pkg::PktBeam) || departures[i].timestamp != unit)
          continue;
        count++;
        if (departures[i].first_cycle < first) first = departures[i].first_cycle;
        if (departures[i].last_cycle > last) last = departures[i].last_cycle;
      end
      if (count == 0) continue;
      index = -1;
      foreach (bursts[i]) if (bursts[i] <= first) index = i;
      burst = index >= 0 ? bursts[index] : first;
      low = 0;
      for (longint unsigned c = first; c <= last; c++) if (!trace_valid[c]) low++;
      ebc_tb_log::info($sformatf(
                       "unit %0d, TREADY high: %0d beam headers left from %0d to %0d cycles after the burst's first flit, TVALID low in %0d of those %0d cycles",
                       unit, count, first - burst, last - burst, low, last - first + 1));
      if (index < 0) continue;
      units++;
      if (last - burst > latest) latest = last - burst;
    end
    if (units == 0)
      ebc_tb_log::error("no unit before the stall shows when its skip headers reach the banks");
    else if (latest >= StallCycles)
      ebc_tb_log::error($sformatf(
                        "a skip header left %0d cycles after its burst with TREADY high, so the headers of the stalled unit may not all have waited %0d cycles after theirs",
                        latest, StallCycles));
  endfunction

  task run_rate();
    longint unsigned start;
    longint unsigned stalled;
    longint unsigned first_flit;
    longint unsigned stall_from;
    int unsigned streams[$];
    bring_up();
    env.sink.check_antenna_order = 1'b1;
    env.sink.check_beam_order = 1'b1;

    // Ten tails on one deadline, even beams east and odd beams west
    for (int b = 0; b < ebc_pkg::NumBeams; b++) add_beam(b, "T", b % 2, 0, 0);
    deadline_base = TailDeadline;
    make_plan(16'h2A00);
    for (int b = 0; b < ebc_pkg::NumBeams; b++) env.sink.beam_engine[b] = int'(plan[0][b].dir);

    // Every stream at 256 points, the last in 4+4
    for (int s = 0; s < num_streams; s++) begin
      ebc_pkg::stream_cfg_t cfg;
      cfg = length_cfg(0, s, 8);
      cfg.out_fmt = s + 1 == num_streams ? ebc_pkg::FmtC4 : ebc_pkg::FmtC8;
      stream_epochs[s] = int'(cfg.epoch);
      env.cp.write_stream(s, cfg);
      streams.push_back(s);
    end
    env.cp.start_streams(streams, start);
    starts.push_back(start);
    check_plan();
    ring.land_beams(plan, planned, start + StartGrid - 1, beams_at);
    ebc_tb_log::info($sformatf("streams start at %0d, beams land at %0d", start, beams_at));

    fork
      monitor();
      inject_all();
    join_none

    // Stall around one unit's burst and check the drain
    stalled = beams_at + 512 * UnitsBefore;
    stall_around(stalled, first_flit, stall_from);
    check_delivery(stalled);
    check_rate(stalled, first_flit, stall_from);
    wait_exact(ring.ring.nodes[0].ready(stalled + 512 * UnitsAfter) + ArrivalDelay + 1000);

    // Beams off, every unit and antenna packet compared, counters checked
    finish(2);
    watching = 1'b0;
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < ebc_pkg::NumDropCauses; c++)
        if (ring.ring.nodes[0].drops[d][c] != 0)
          ebc_tb_log::error($sformatf("the model dropped %0d packets of direction %0d by cause %0d",
                                      ring.ring.nodes[0].drops[d][c], d, c));
    ebc_tb_log::info($sformatf("%0d beam packets matched, %0d skip packets put on the inputs",
                               env.scoreboard.beam_matched,
                               ring.agent(0, 0).injected + ring.agent(0, 1).injected));
    if (env.scoreboard.beam_matched == 0) ebc_tb_log::error("no beam packet matched");
  endtask
endclass
