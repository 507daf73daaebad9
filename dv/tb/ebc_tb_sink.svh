// Output sink and packet monitor

class ebc_tb_seen;
  ebc_ref_packet packet;
  longint unsigned header_time;
endclass

class ebc_tb_sink;
  virtual ebc_tb_axis_out_if vif;
  ebc_tb_prng prng;
  string name;

  // Backpressure: percent of cycles held low, and long stalls on request
  int unsigned low_percent = 0;
  int unsigned stall_cycles = 0;
  bit ever_stalled = 1'b0;

  // TREADY patterns: single low cycles at low_percent, ready in one cycle of
  // every period, the next header or last beat held for 1 to hold_max of its
  // valid cycles, or alternating runs of 1 to run_max cycles
  typedef enum int {
    ReadyRandom,
    ReadySingleLow,
    ReadyEveryNth,
    ReadyLowAtLast,
    ReadyLowAtFirst,
    ReadyLowAtBoth,
    ReadyRuns
  } ready_pattern_e;
  ready_pattern_e pattern = ReadyRandom;
  int unsigned period = 2;
  int unsigned hold_max = 4;
  int unsigned run_max = 8;
  int unsigned boundary_holds = 0;
  longint unsigned cycle = 0;
  local bit boundary_active = 1'b0;
  local int unsigned boundary_left = 0;
  local bit run_low = 1'b0;
  local int unsigned run_left = 0;

  // Antenna packets leave in the order of their reservations, by timestamp and then stream
  bit check_antenna_order = 1'b0;
  bit antenna_any = 1'b0;
  longint unsigned antenna_last_key;
  int unsigned order_errors = 0;

  // Dump packets of streams that share their length and integration leave in
  // the order of their first words, by integration and then packet number
  bit check_dump_order = 1'b0;
  bit dump_any = 1'b0;
  longint unsigned dump_last_key;
  int unsigned dumps_ordered = 0;

  // Beam packets of one engine leave in the order of its decisions, which is
  // timestamp order while every beam of the engine has the same deadline
  bit check_beam_order = 1'b0;
  int unsigned beam_engine[ebc_pkg::NumBeams];
  bit beam_engine_any[2] = '{1'b0, 1'b0};
  longint unsigned beam_engine_last[2];
  int unsigned beams_ordered = 0;

  ebc_tb_seen packets[$];
  bit [511:0] beats[$];
  longint unsigned header_time;
  int unsigned packets_total = 0;
  int unsigned beats_total = 0;
  int unsigned cut_packets = 0;

  bit previous_valid;
  bit armed = 1'b0;
  bit previous_ready;
  bit [511:0] previous_data;
  bit previous_last;

  function new(string name, virtual ebc_tb_axis_out_if vif, longint unsigned seed);
    this.name = name;
    this.vif = vif;
    this.prng = new(seed);
  endfunction

  function void stall(int unsigned cycles);
    stall_cycles = cycles;
    ever_stalled = 1'b1;
  endfunction

  // Drop a packet cut by a core reset
  function void forget_partial();
    if (beats.size() > 0)
      ebc_tb_log::info($sformatf("%s: %0d beats of a packet cut by the core reset discarded", name,
                                 beats.size()));
    beats.delete();
    previous_valid = 1'b0;
    antenna_any = 1'b0;
    dump_any = 1'b0;
    beam_engine_any = '{1'b0, 1'b0};
  endfunction

  local function void take_beat();
    int unsigned expected_beats;
    ebc_tb_seen seen;
    if (beats.size() == 0) header_time = $time;
    beats.push_back(vif.tdata);
    beats_total++;
    expected_beats = 1 + int'(beats[0][159:152]);
    if (beats.size() == 1 && beats[0][3:0] == 4'(ebc_pkg::PktAntenna)) begin
      int unsigned payload;
      payload = beats[0][7:4] == 4'd1 ? ebc_pkg::AntennaBeatsC4 : ebc_pkg::AntennaBeatsC8;
      if (beats[0][159:152] != 8'(payload))
        ebc_tb_log::error($sformatf("%s: antenna header gives %0d payload beats, format needs %0d",
                                    name, beats[0][159:152], payload));
    end

    // Check the length of a beam packet, a skip unit being its header alone
    if (beats.size() == 1 && beats[0][3:0] == 4'(ebc_pkg::PktBeam)) begin
      ebc_pkg::out_hdr_t header;
      int unsigned payload;
      bit skip;
      header = beats[0];
      skip = header.flags[ebc_pkg::RingFlagSkip];
      if (skip) payload = 0;
      else payload = header.format == 4'd1 ? ebc_pkg::AntennaBeatsC4 : ebc_pkg::AntennaBeatsC8;
      if (int'(header.payload_beats) != payload)
        ebc_tb_log::error($sformatf("%s: beam header (skip %0d) gives %0d payload beats, %0d expected",
                                    name, skip, header.payload_beats, payload));
    end
    if (vif.tlast !== 1'b1 && beats.size() < expected_beats) return;
    if (vif.tlast !== 1'b1 || beats.size() != expected_beats) begin
      cut_packets++;
      ebc_tb_log::error($sformatf("%s: packet of %0d beats ended with TLAST %b, header says %0d",
                                  name, beats.size(), vif.tlast, expected_beats));
    end
    seen = new();
    seen.packet = new();
    foreach (beats[i]) seen.packet.beats.push_back(beats[i]);
    seen.packet.decode();
    seen.header_time = header_time;
    if (check_antenna_order && seen.packet.kind == int'(ebc_pkg::PktAntenna)) begin
      longint unsigned key;
      key = seen.packet.timestamp * 4 + longint'(seen.packet.stream);
      if (antenna_any && key <= antenna_last_key) begin
        order_errors++;
        ebc_tb_log::error($sformatf(
                          "%s: antenna packet of stream %0d at %0d left after stream %0d at %0d",
                          name, seen.packet.stream, seen.packet.timestamp, antenna_last_key % 4,
                          antenna_last_key / 4));
      end
      antenna_any = 1'b1;
      antenna_last_key = key;
    end
    if (check_dump_order && seen.packet.kind == int'(ebc_pkg::PktSpectrum)) check_dump(seen.packet);
    if (check_beam_order && seen.packet.kind == int'(ebc_pkg::PktBeam)) check_beam(seen.packet);
    packets.push_back(seen);
    packets_total++;
    beats.delete();
  endfunction

  local function void check_dump(ebc_ref_packet packet);
    longint unsigned key;
    key = packet.timestamp * 16 + longint'(packet.chunk);
    if (dump_any && key < dump_last_key) begin
      order_errors++;
      ebc_tb_log::error($sformatf(
                        "%s: dump packet %0d of stream %0d at %0d left after packet %0d at %0d",
                        name, packet.chunk, packet.stream, packet.timestamp, dump_last_key % 16,
                        dump_last_key / 16));
    end
    dump_any = 1'b1;
    dump_last_key = key;
    dumps_ordered++;
  endfunction

  local function void check_beam(ebc_ref_packet packet);
    int unsigned engine;
    if (packet.beam >= ebc_pkg::NumBeams) return;
    engine = beam_engine[packet.beam];
    if (beam_engine_any[engine] && packet.timestamp < beam_engine_last[engine]) begin
      order_errors++;
      ebc_tb_log::error($sformatf(
                        "%s: beam %0d stream %0d unit %0d left after unit %0d of its engine %0d",
                        name, packet.beam, packet.stream, packet.timestamp,
                        beam_engine_last[engine], engine));
    end
    beam_engine_any[engine] = 1'b1;
    beam_engine_last[engine] = packet.timestamp;
    beams_ordered++;
  endfunction

  task run();
    vif.tready <= 1'b0;
    previous_valid = 1'b0;
    forever begin
      @(posedge vif.clk);

      // Check the output against reset and AXI rules
      if (!armed) continue;
      if (vif.rst_n !== 1'b1 && vif.tvalid !== 1'b0)
        ebc_tb_log::error($sformatf("%s: TVALID is %b during core reset", name, vif.tvalid));
      if (vif.rst_n === 1'b1 && previous_valid && !previous_ready) begin
        if (vif.tvalid !== 1'b1 || vif.tdata !== previous_data || vif.tlast !== previous_last)
          ebc_tb_log::error($sformatf("%s: output beat dropped or changed while stalled", name));
      end
      previous_valid = vif.tvalid === 1'b1;
      previous_ready = vif.tready === 1'b1;
      previous_data = vif.tdata;
      previous_last = vif.tlast;

      if (vif.rst_n === 1'b1 && vif.tvalid === 1'b1 && vif.tready === 1'b1) take_beat();

      // Drive ready for the next cycle
      cycle++;
      if (vif.rst_n === 1'b1 && vif.tvalid === 1'b1 && vif.tready === 1'b1)
        boundary_active = 1'b0;
      if (stall_cycles > 0) begin
        stall_cycles--;
        vif.tready <= 1'b0;
      end else begin
        bit ready;
        ready = next_ready();
        if (!ready) ever_stalled = 1'b1;
        vif.tready <= ready;
      end
    end
  endtask

  // The next beat is a header when no packet is open, and a last beat when one beat is left
  local function bit next_ready();
    bit next_first;
    bit next_last;
    next_first = beats.size() == 0;
    next_last = beats.size() > 0 && beats.size() == int'(beats[0][159:152]);
    case (pattern)
      ReadySingleLow: begin
        run_low = !run_low && prng.chance(low_percent);
        return !run_low;
      end
      ReadyEveryNth: return (cycle + 1) % period == 0;
      ReadyLowAtLast: return hold_boundary(next_last);
      ReadyLowAtFirst: return hold_boundary(next_first);
      ReadyLowAtBoth: return hold_boundary(next_first || next_last);
      ReadyRuns: begin
        if (run_left == 0) begin
          run_low  = !run_low;
          run_left = 1 + prng.below(run_max);
        end
        run_left--;
        return !run_low;
      end
      default: return !prng.chance(low_percent);
    endcase
  endfunction

  // Keep TREADY low at a boundary beat until it has been valid for 1 to hold_max cycles
  local function bit hold_boundary(bit boundary);
    if (!boundary) return !prng.chance(low_percent);
    if (!boundary_active) begin
      boundary_active = 1'b1;
      boundary_left = 1 + prng.below(hold_max);
    end
    if (vif.tvalid === 1'b1 && vif.tready !== 1'b1 && boundary_left > 0) begin
      boundary_left--;
      if (boundary_left == 0) boundary_holds++;
    end
    return boundary_left == 0;
  endfunction
endclass
