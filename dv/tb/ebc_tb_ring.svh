// Ring links, beam settings and ring checks

// Link interfaces, set by the harness
class ebc_tb_ring_vifs;
  static virtual ebc_tb_link_if links[8];
endclass

// Register offsets of the beam windows and the ring counters
localparam bit [15:0] RegBeamBase = 16'h2000;
localparam bit [15:0] BeamStride = 16'h0100;
localparam bit [15:0] BeamBankStride = 16'h0080;
localparam bit [15:0] BeamCtrl = 16'h0000;
localparam bit [15:0] BeamEpoch = 16'h0004;
localparam bit [15:0] BeamLaunch = 16'h0008;
localparam bit [15:0] BeamDeadline = 16'h000C;
localparam bit [15:0] BeamPhaseStep = 16'h0010;
localparam bit [15:0] BeamPhase = 16'h0014;
localparam bit [15:0] RegLinkCntBase = 16'h0400;
localparam bit [15:0] LinkCntStride = 16'h0040;
localparam bit [15:0] RegStreamRingCntBase = 16'h0154;

// Link counter offsets, in the order of ebc_pkg::ring_drop_e
localparam bit [15:0] LinkDropOffset[ebc_pkg::NumDropCauses] = '{
    16'h00, 16'h04, 16'h08, 16'h0C, 16'h10, 16'h14
};
localparam bit [15:0] LinkSkipSent = 16'h18;
localparam bit [15:0] LinkGenerated = 16'h1C;
localparam bit [15:0] LinkTxFlits = 16'h20;
localparam bit [15:0] LinkCycles = 16'h24;
localparam bit [15:0] LinkBeamOutDrop = 16'h28;

// Time base of one node by core cycle. The slot phase counts from 0 in the
// first cycle after the core reset leaves its two-stage synchronizer, and T
// advances at the end of the cycles of phases 0, 2, 4 and 6 (ingest
// specification), so one exact reading of T fixes every later cycle.
class ebc_tb_exact_time;
  longint unsigned origin;
  longint unsigned anchor;
  bit valid = 1'b0;

  static function longint unsigned slots_before(longint unsigned cycle);
    return cycle / 7 * 4 + (cycle % 7 + 1) / 2;
  endfunction

  function longint unsigned cycle_of(longint unsigned start);
    return (start - origin) / 16;
  endfunction

  // T in the core cycle that starts at a rising edge
  function longint unsigned count_at(longint unsigned start);
    return anchor + slots_before(cycle_of(start));
  endfunction
endclass

// Time window of injected double-bit errors in RAM group 9 of one node, and the
// units whose upstream packets reached its receive queue in that window
class ebc_tb_ram_window;
  longint unsigned from_time = '1;
  longint unsigned to_time = '1;
  bit units[int unsigned][longint unsigned];

  // Take a packet whose last flit arrived up to 40 cycles after the window,
  // because its earlier flits were written inside it
  function bit covers(longint unsigned at);
    return from_time != '1 && at >= from_time && (to_time == '1 || at <= to_time + 40 * 16);
  endfunction
endclass

// One packet on one link, from the sender's first flit to the receiver
class ebc_tb_flight;
  bit [511:0] flits[$];
  int unsigned length;
  int unsigned delivered = 0;
  int unsigned emerged = 0;
  bit flipped = 1'b0;
  bit closed = 1'b0;
  bit checked = 1'b0;
  bit arrived = 1'b0;
  bit handled = 1'b0;
  bit rewritten = 1'b0;
  bit held = 1'b0;
  bit extra = 1'b0;
  bit tx_error = 1'b0;
  bit unlocked = 1'b0;
  ebc_tb_flight source;
  longint unsigned position;
  longint unsigned last_time;
  bit [511:0] header_out;
  longint unsigned closed_cycle;
  longint unsigned arrival_count;
  ebc_ref_ring_packet model;
endclass

// Sender side and receiver side of one link
class ebc_tb_link_agent;
  string name;
  virtual ebc_tb_link_if vif;
  ebc_ref_ring ring;
  ebc_tb_env envs[$];
  int unsigned node;
  int unsigned dir;
  int unsigned receiver;

  ebc_tb_flight flights[$];
  ebc_tb_flight open;
  longint unsigned cycle = 0;
  int unsigned wait_limit = 6000;

  // Results
  int unsigned matched = 0;
  int unsigned mismatched = 0;
  int unsigned lost = 0;
  int unsigned corrupted = 0;
  int unsigned cut = 0;
  int unsigned rewrites = 0;
  int unsigned arrivals = 0;
  int unsigned actions[string];
  bit matched_units[ebc_pkg::NumFlows][longint unsigned];
  longint unsigned flits_seen = 0;
  longint unsigned window_flits = 0;
  longint unsigned window_cycles = 0;
  bit window_on = 1'b0;
  bit trace = 1'b0;

  // Packets the link held back, and packets the link put on the line itself
  ebc_tb_flight held_flights[$];
  int unsigned released = 0;
  int unsigned injected = 0;

  // Exact time base of the receiver. The agent sees a flit in the step after
  // the cycle in which it is at the receiver's input, and the arrival count is
  // T two cycles after that cycle.
  ebc_tb_exact_time exact;
  longint unsigned arrival_offset = 16;
  ebc_tb_flight exact_arrivals[$];
  bit keep_arrivals = 1'b0;

  // Packets that arrived after a core reset of the receiver, before its time
  // base was read again
  ebc_tb_flight unclocked[$];

  // While set, a sent packet that differs from the model may carry flits read
  // with a double-bit error from the transmit queue, and must go out with a bad CRC
  bit tx_errors = 1'b0;
  int unsigned tx_error_packets = 0;
  int unsigned tx_error_flits = 0;
  longint unsigned tx_error_last = 0;

  // While set, a sent packet that differs from the model may also hold staging
  // rows lost to a double-bit error (zero rows and the RAM error flag), and rows
  // of a unit whose upstream packet was written to the receive queue in the
  // window, which are unknown (ring specification, Row path). The packet as it
  // left goes on to the next node's model.
  bit ram_errors = 1'b0;
  ebc_tb_ram_window rx_window;

  // Window in which this link's arrivals are written to the receiver's queue with errors
  ebc_tb_ram_window arrival_window;
  int unsigned ram_packets = 0;
  int unsigned ram_zero_rows = 0;
  int unsigned ram_rx_rows = 0;
  longint unsigned delivered_flits = 0;

  // Packets sent by their hop count and kind, and claimed units checked
  int unsigned sent_forwarded = 0;
  int unsigned sent_generated = 0;
  int unsigned sent_skips = 0;
  int unsigned claim_matched = 0;
  int unsigned claim_differ = 0;
  longint unsigned claim_last[ebc_pkg::NumFlows];
  bit claim_any[ebc_pkg::NumFlows];

  function new(int unsigned node, int unsigned dir, virtual ebc_tb_link_if vif, ebc_ref_ring ring,
               ebc_tb_env envs[$]);
    this.node = node;
    this.dir = dir;
    this.vif = vif;
    this.ring = ring;
    this.envs = envs;
    this.receiver = ring.downstream(node, dir);
    trace = $test$plusargs("RING_TRACE");
    this.name = $sformatf("link %0d%s", node, dir == 0 ? "E" : "W");
    open = null;
  endfunction

  // Sender-side flits with their fate, one cycle late
  local function void take_sent();
    ebc_pkg::ring_hdr_t header;
    if (vif.trace_valid !== 1'b1) return;
    flits_seen++;
    if (window_on) window_flits++;
    if (vif.trace_sop === 1'b1) begin
      if (open != null) begin
        ebc_tb_log::error($sformatf("%s: packet of %0d flits cut short by the sender", name,
                                    open.flits.size()));
        close(open);
      end
      open = new();
      header = vif.trace_data;
      open.position = flits_seen - 1;
      open.held = vif.trace_held === 1'b1;
      open.rewritten = vif.trace_rewritten === 1'b1;
      open.header_out = vif.trace_header;
      if (open.rewritten) rewrites++;
      open.length = header.kind == 8'd1 ? 1 : ebc_pkg::RingPacketFlits;
      flights.push_back(open);
      if (header.hops != 0) sent_forwarded++;
      else if (header.kind == 8'd1) sent_skips++;
      else sent_generated++;
    end
    if (open == null) begin
      ebc_tb_log::error($sformatf("%s: flit outside a packet", name));
      return;
    end
    open.flits.push_back(vif.trace_data);
    case (vif.trace_fate)
      2'd0: open.delivered++;
      2'd3: begin
        open.delivered++;
        open.flipped = 1'b1;
      end
      default: ;
    endcase
    if (open.flits.size() == open.length) begin
      close(open);
      open = null;
    end
  endfunction

  local function void close(ebc_tb_flight flight);
    flight.closed = 1'b1;
    flight.closed_cycle = cycle;
    if (flight.held) held_flights.push_back(flight);
    else if (flight.delivered == 0) lost++;
    else if (flight.delivered < flight.length) cut++;
    else if (flight.flipped) corrupted++;
    if (flight.delivered == flight.emerged && flight.delivered > 0) arrive(flight);
  endfunction

  local function void arrive(ebc_tb_flight flight);
    ebc_pkg::ring_hdr_t header;
    flight.arrived = 1'b1;
    flight.last_time = $time;
    header = flight.flits[0];
    if (arrival_window != null && arrival_window.covers($time) && header.stream < 4)
      arrival_window.units[int'(header.beam) * 4 + int'(header.stream)][header.timestamp] = 1'b1;
    if (exact != null && exact.valid) begin
      flight.arrival_count = exact.count_at($time + arrival_offset);
      if (keep_arrivals) exact_arrivals.push_back(flight);
    end else begin
      // Hand the packet over as one that arrived while the time base was
      // unlocked, and check it once the receiver's time base has been read
      if (ring.nodes[receiver].locked)
        ebc_tb_log::error($sformatf("%s: a packet arrived at node %0d, whose time base has not been read",
                                    name, receiver));
      flight.arrival_count = 0;
      flight.unlocked = 1'b1;
      if (!ring.nodes[receiver].in_reset) unclocked.push_back(flight);
    end
    arrivals++;
  endfunction

  // Receiver-side flits, assigned to packets in order
  local function void take_delivered();
    if (vif.out_valid !== 1'b1) return;
    delivered_flits++;
    foreach (flights[i]) begin
      if (flights[i].emerged < flights[i].delivered) begin
        flights[i].emerged++;
        if (flights[i].closed && flights[i].emerged == flights[i].delivered) arrive(flights[i]);
        return;
      end
    end
    ebc_tb_log::error($sformatf("%s: a flit reached node %0d that no packet accounts for", name,
                                receiver));
  endfunction

  // Compare what the sender sent with the model, per flow in order
  local function void check_sent(ebc_tb_flight flight);
    ebc_pkg::ring_hdr_t header;
    ebc_ref_ring_packet want;
    int unsigned flow;
    string why;
    header = flight.flits[0];
    flow = int'(header.beam) * 4 + int'(header.stream);
    if (header.beam >= ebc_pkg::NumBeams || header.stream >= 4 || header.kind > 1) begin
      ebc_tb_log::error($sformatf("%s: header names beam %0d stream %0d kind %0d", name,
                                  header.beam, header.stream, header.kind));
      flight.checked = 1'b1;
      return;
    end
    if (ring.nodes[node].claimed_unit(header.timestamp)) begin
      check_claim(flight);
      return;
    end
    while (ring.nodes[node].sent[dir][flow].size() > 0) begin
      want = ring.nodes[node].sent[dir][flow][0];
      if (want.timestamp >= header.timestamp) break;
      mismatched++;
      ebc_tb_log::error($sformatf("%s: node %0d never sent %s", name, node, want.sprint()));
      void'(ring.nodes[node].sent[dir][flow].pop_front());
    end
    if (ring.nodes[node].sent[dir][flow].size() == 0 ||
        ring.nodes[node].sent[dir][flow][0].timestamp != header.timestamp) begin
      if (cycle - flight.closed_cycle < wait_limit) return;
      mismatched++;
      ebc_tb_log::error($sformatf(
          "%s: node %0d sent beam %0d stream %0d unit %0d (kind %0d, contributors %0d), which the model does not predict",
          name, node, header.beam, header.stream, header.timestamp, header.kind,
          header.contributors));
      flight.checked = 1'b1;
      return;
    end
    want = ring.nodes[node].sent[dir][flow].pop_front();
    flight.model = want;
    if (trace)
      ebc_tb_log::info($sformatf("%s: cycle %0d sent beam %0d stream %0d unit %0d kind %0d, %0d contributors, %s",
                                 name, flight.closed_cycle, header.beam, header.stream,
                                 header.timestamp, header.kind, header.contributors, want.action));
    flight.checked = 1'b1;
    if (tx_errors && !want.compare(flight.flits, why) && tx_error_packet(flight, want)) begin
      check_parts(header, want);
      return;
    end
    if (ram_errors && !want.compare(flight.flits, why) && ram_error_packet(flight, want)) begin
      check_parts(header, want);
      return;
    end
    if (!want.compare(flight.flits, why)) begin
      mismatched++;
      ebc_tb_log::error($sformatf("%s: beam %0d stream %0d unit %0d differs: %s", name, header.beam,
                                  header.stream, header.timestamp, why));
      ebc_tb_log::info($sformatf("%s:   expected %s", name, want.sprint()));
    end else begin
      matched++;
      if (!actions.exists(want.action)) actions[want.action] = 0;
      actions[want.action]++;
      matched_units[flow][header.timestamp] = 1'b1;
    end
    check_parts(header, want);
  endfunction

  // A packet with flits read with a double-bit error keeps its header fields, and
  // its CRC must be bad. The flits that differ from the model are counted.
  local function bit tx_error_packet(ebc_tb_flight flight, ebc_ref_ring_packet want);
    bit [31:0] state;
    int unsigned differ;
    if (flight.flits.size() != want.flits.size() || flight.flits[0][159:0] != want.flits[0][159:0])
      return 1'b0;
    state = ebc_ref_ring_math::crc_bits(32'hFFFF_FFFF, flight.flits[0], 480);
    for (int f = 1; f < flight.flits.size(); f++)
      state = ebc_ref_ring_math::crc_bits(state, flight.flits[f], 512);
    differ = 0;
    for (int f = 0; f < flight.flits.size(); f++) begin
      bit same;
      same = f == 0 ? flight.flits[f][479:0] == want.flits[f][479:0] : flight.flits[f] == want.flits[f];
      if (same) continue;
      differ++;
      tx_error_last = flight.position + f;
    end
    tx_error_packets++;
    tx_error_flits += differ;
    flight.tx_error = 1'b1;
    ebc_tb_log::info($sformatf("%s: beam %0d stream %0d unit %0d sent with %0d flits that differ from the model, CRC 0x%08h against 0x%08h over the flits",
                               name, want.beam, want.stream, want.timestamp, differ,
                               flight.flits[0][511:480], ~state));
    if (~state == flight.flits[0][511:480])
      ebc_tb_log::error($sformatf("%s: beam %0d stream %0d unit %0d left with a good CRC after a transmit-queue error",
                                  name, want.beam, want.stream, want.timestamp));
    return 1'b1;
  endfunction

  // A packet that left with words read with a double-bit error from RAM group 9.
  // A failing CRC marks a transmit-queue error, and the next node drops it. With a
  // good CRC the header is the model's apart from the RAM error flag (and the
  // saturated flag after a receive-queue error), and every row that differs is
  // zero, or belongs to a unit whose upstream packet was written in the window.
  local function bit ram_error_packet(ebc_tb_flight flight, ebc_ref_ring_packet want);
    ebc_pkg::ring_hdr_t seen;
    ebc_pkg::ring_hdr_t expected;
    ebc_ref_ring_packet delivered;
    bit [31:0] state;
    bit [7:0] free_flags;
    bit rx_hit;
    int unsigned flow;
    int unsigned zero_rows;
    int unsigned rx_rows;
    if (flight.flits.size() != want.flits.size()) return 1'b0;
    seen = flight.flits[0];
    expected = want.flits[0];
    flow = want.beam * 4 + want.stream;
    rx_hit = rx_window != null && rx_window.units.exists(flow) &&
        rx_window.units[flow].exists(want.timestamp);

    // Check the CRC over the flits as sent
    state = ebc_ref_ring_math::crc_bits(32'hFFFF_FFFF, flight.flits[0], 480);
    for (int f = 1; f < flight.flits.size(); f++)
      state = ebc_ref_ring_math::crc_bits(state, flight.flits[f], 512);
    if (~state != seen.crc) begin
      int unsigned differ;
      if (seen.kind != expected.kind || seen.beam != expected.beam ||
          seen.stream != expected.stream || seen.timestamp != expected.timestamp)
        return 1'b0;
      // Count a header that differs in more than the flags that a row error sets
      differ = 0;
      for (int f = 0; f < flight.flits.size(); f++) begin
        bit same;
        if (f == 0) begin
          ebc_pkg::ring_hdr_t masked;
          masked = flight.flits[0];
          masked.flags = (masked.flags & 8'hAF) | (expected.flags & 8'h50);
          same = masked[479:0] == want.flits[0][479:0];
        end else begin
          same = flight.flits[f] == want.flits[f];
        end
        if (same) continue;
        differ++;
        tx_error_last = flight.position + f;
      end
      tx_error_packets++;
      tx_error_flits += differ;
      flight.tx_error = 1'b1;
      ebc_tb_log::info($sformatf("%s: beam %0d stream %0d unit %0d sent with a failing CRC and %0d words that differ from the model",
                                 name, want.beam, want.stream, want.timestamp, differ));
      return 1'b1;
    end

    // Compare the header without the flags that the errors may set
    free_flags = 8'h10 | (rx_hit ? 8'h40 : 8'h00);
    if (seen.flags[ebc_pkg::RingFlagRamError] !== 1'b1) return 1'b0;
    if ((seen.flags & ~free_flags) != (expected.flags & ~free_flags)) return 1'b0;
    seen.flags = expected.flags;
    seen.crc = expected.crc;
    if (seen != expected) return 1'b0;

    // Every row that differs is a lost staging row or a row of a hit unit
    zero_rows = 0;
    rx_rows = 0;
    for (int f = 1; f < flight.flits.size(); f++) begin
      if (flight.flits[f] == want.flits[f]) continue;
      if (flight.flits[f] == '0) zero_rows++;
      else if (rx_hit) rx_rows++;
      else return 1'b0;
    end
    ram_packets++;
    ram_zero_rows += zero_rows;
    ram_rx_rows += rx_rows;

    // The next node takes the packet as it left
    delivered = packet_of(flight.flits);
    delivered.parts = want.parts;
    delivered.source_node = want.source_node;
    delivered.action = {want.action, ", RAM error"};
    flight.model = delivered;
    ebc_tb_log::info($sformatf("%s: beam %0d stream %0d unit %0d sent with the RAM error flag, %0d zero rows and %0d other rows that differ from the model%s",
                               name, want.beam, want.stream, want.timestamp, zero_rows, rx_rows,
                               rx_hit ? ", its upstream packet written in the window" : ""));
    return 1'b1;
  endfunction

  // A claimed unit follows the one before it and sums exactly the members it claims
  local function void check_claim(ebc_tb_flight flight);
    ebc_pkg::ring_hdr_t header;
    ebc_ref_ring_packet want;
    int unsigned flow;
    longint unsigned last;
    string why;
    header = flight.flits[0];
    flow = int'(header.beam) * 4 + int'(header.stream);
    flight.checked = 1'b1;
    last = claim_any[flow] ? claim_last[flow] : ring.nodes[node].claim_from - 512;
    if (header.timestamp != last + 512) begin
      claim_differ++;
      ebc_tb_log::error($sformatf("%s: beam %0d stream %0d sent unit %0d after unit %0d", name,
                                  header.beam, header.stream, header.timestamp, last));
    end
    claim_any[flow] = 1'b1;
    claim_last[flow] = header.timestamp;
    want = ring.claimed(header.beam, header.stream, header.timestamp, node, dir, header.kind,
                        header.hops);
    if (want == null) begin
      claim_differ++;
      ebc_tb_log::error($sformatf(
          "%s: beam %0d stream %0d unit %0d (kind %0d, %0d contributors, %0d hops) starts at no member",
          name, header.beam, header.stream, header.timestamp, header.kind, header.contributors,
          header.hops));
      return;
    end
    want.seal();
    if (trace)
      ebc_tb_log::info($sformatf("%s: cycle %0d sent beam %0d stream %0d unit %0d kind %0d, %0d contributors, %0d hops, claimed",
                                 name, flight.closed_cycle, header.beam, header.stream,
                                 header.timestamp, header.kind, header.contributors, header.hops));
    if (!want.compare(flight.flits, why)) begin
      claim_differ++;
      ebc_tb_log::error($sformatf("%s: beam %0d stream %0d unit %0d differs from its claim: %s",
                                  name, header.beam, header.stream, header.timestamp, why));
      ebc_tb_log::info($sformatf("%s:   expected %s", name, want.sprint()));
    end else begin
      claim_matched++;
    end
  endfunction

  // A partial sum combines contributions of one timestamp and one epoch
  local function void check_parts(ebc_pkg::ring_hdr_t header, ebc_ref_ring_packet want);
    if (int'(header.contributors) != want.parts.size())
      ebc_tb_log::error($sformatf("%s: unit %0d of beam %0d stream %0d claims %0d contributors, %0d went into it",
                                  name, header.timestamp, header.beam, header.stream,
                                  header.contributors, want.parts.size()));
    foreach (want.parts[i]) begin
      if (want.parts[i].timestamp != header.timestamp ||
          want.parts[i].beam_epoch != int'(header.beam_epoch) ||
          want.parts[i].stream_epoch != int'(header.stream_epoch))
        ebc_tb_log::error($sformatf(
            "%s: unit %0d (epochs 0x%04h/0x%04h) of beam %0d stream %0d holds the contribution of node %0d for unit %0d (epochs 0x%04h/0x%04h)",
            name, header.timestamp, header.beam_epoch, header.stream_epoch, header.beam,
            header.stream, want.parts[i].node, want.parts[i].timestamp, want.parts[i].beam_epoch,
            want.parts[i].stream_epoch));
    end
  endfunction

  // Hand arrived packets to the receiver's model once the sender side is matched
  local function void hand_over();
    foreach (flights[i]) begin
      ebc_tb_flight flight;
      flight = flights[i];
      if (flight.closed && !flight.checked) begin
        if (flight.source == null) begin
          check_sent(flight);
        end else if (flight.source.checked) begin
          flight.checked = 1'b1;
          flight.model = flight.source.model;
        end
      end
      if (!flight.arrived || !flight.checked || flight.handled) continue;
      flight.handled = 1'b1;
      if (flight.model == null) continue;
      ring.nodes[receiver].receive(dir, flight.rewritten ? as_delivered(flight) : flight.model,
                                   flight.delivered == flight.length && !flight.flipped &&
                                   !flight.tx_error, flight.arrival_count, flight.unlocked);
    end
    while (flights.size() > 0 && flights[0].closed && flights[0].checked &&
           (flights[0].handled || flights[0].delivered == 0))
      void'(flights.pop_front());
  endfunction

  // Model packet with the header fields that the link rewrote
  local function ebc_ref_ring_packet as_delivered(ebc_tb_flight flight);
    ebc_ref_ring_packet packet;
    ebc_pkg::ring_hdr_t header;
    header = flight.header_out;
    packet = flight.model.copy();
    packet.kind = header.kind;
    packet.beam = header.beam;
    packet.stream = header.stream;
    packet.timestamp = header.timestamp;
    packet.log2n = header.log2n;
    packet.chunk = header.chunk;
    packet.beam_epoch = header.beam_epoch;
    packet.stream_epoch = header.stream_epoch;
    packet.contributors = header.contributors;
    packet.flags = header.flags;
    packet.hops = header.hops;
    packet.source_node = flight.model.source_node;
    packet.action = {flight.model.action, ", rewritten"};
    return packet;
  endfunction

  // Packets that the link put on the line between the sender's packets, in line order
  local function void take_extra();
    ebc_tb_flight flight;
    bit [511:0] flits[$];
    if (vif.trace_released === 1'b1) begin
      while (held_flights.size() > 0) begin
        ebc_tb_flight held;
        held = held_flights.pop_front();
        flight = new();
        flight.flits = held.flits;
        flight.length = held.length;
        flight.delivered = held.length;
        flight.closed = 1'b1;
        flight.closed_cycle = cycle;
        flight.extra = 1'b1;
        flight.source = held;
        flights.push_back(flight);
        released++;
      end
    end
    // Split a run of headers into packets of one flit
    if (vif.trace_injected === 1'b1) begin
      for (int f = 0; f < vif.inject_length; f++) begin
        flits.push_back(vif.inject_flits[f]);
        if (vif.inject_headers !== 1'b1 && f + 1 < vif.inject_length) continue;
        take_injected(flits);
        flits.delete();
      end
    end
  endfunction

  // Injected packet, handed to the receiver's model as it is on the line
  local function void take_injected(bit [511:0] flits[$]);
    ebc_tb_flight flight;
    flight = new();
    flight.flits = flits;
    flight.length = flits.size();
    flight.delivered = flits.size();
    flight.closed = 1'b1;
    flight.closed_cycle = cycle;
    flight.checked = 1'b1;
    flight.extra = 1'b1;
    flight.model = packet_of(flight.flits);
    flight.model.action = "injected on the link";
    flights.push_back(flight);
    injected++;
  endfunction

  // Ring packet of the flits of a packet
  static function ebc_ref_ring_packet packet_of(bit [511:0] flits[$]);
    ebc_ref_ring_packet packet;
    ebc_pkg::ring_hdr_t header;
    header = flits[0];
    packet = new();
    packet.kind = header.kind;
    packet.beam = header.beam;
    packet.stream = header.stream;
    packet.timestamp = header.timestamp;
    packet.log2n = header.log2n;
    packet.chunk = header.chunk;
    packet.beam_epoch = header.beam_epoch;
    packet.stream_epoch = header.stream_epoch;
    packet.contributors = header.contributors;
    packet.flags = header.flags;
    packet.hops = header.hops;
    for (int c = 0; c < ebc_pkg::ChunkChannels; c++) begin
      packet.re[c] = 0;
      packet.im[c] = 0;
    end
    for (int f = 1; f < flits.size(); f++) begin
      for (int i = 0; i < ebc_pkg::BeamLanes; i++) begin
        packet.re[14*(f-1)+i] = int'($signed(flits[f][36*i+:18]));
        packet.im[14*(f-1)+i] = int'($signed(flits[f][36*i+18+:18]));
      end
    end
    packet.flits = flits;
    return packet;
  endfunction

  function void step();
    cycle++;
    if (window_on) window_cycles++;
    take_extra();
    take_sent();
    take_delivered();
    hand_over();
  endfunction

  function void start_window();
    window_on = 1'b1;
    window_flits = 0;
    window_cycles = 0;
  endfunction

  function real load();
    return window_cycles == 0 ? 0.0 : real'(window_flits) / real'(window_cycles);
  endfunction
endclass

// Ring model, link agents and beam settings of a four-node test
class ebc_tb_ring;
  ebc_tb_env envs[$];
  ebc_ref_ring ring;
  ebc_tb_link_agent agents[$];
  int unsigned num_nodes;
  int unsigned num_streams;
  int unsigned max_log2n;
  bit running = 1'b0;
  longint unsigned last_arm = 0;
  longint unsigned end_unit = '1;

  // Compare the ring counters with the model at the end. A stream's beam
  // saturations may exceed the model's by its slack, for rows whose sums are unknown.
  bit check_counts = 1'b1;

  // A node that waits for a lock with its links up, after a relock or a core
  // reset, waits for the count it locks to and keeps the packets that arrived
  // before that lock by input direction
  bit relocking[4];
  longint unsigned relock_value[4];
  ebc_tb_flight unlocked_arrivals[4][2][$];

  // Beam packets dropped at the output of each node, by link
  longint unsigned beam_out_drops[4][2];
  longint unsigned sat_slack[4][4];
  ebc_tb_ring_coverage coverage;

  // Settings of every beam on every node once its last arm is released
  ebc_pkg::beam_cfg_t beam_cfg[4][ebc_pkg::NumBeams];

  function new(ebc_tb_env envs[$], int unsigned num_streams, int unsigned max_log2n);
    this.envs = envs;
    this.num_nodes = envs.size();
    this.num_streams = num_streams;
    this.max_log2n = max_log2n;
    ring = new(num_nodes, num_streams, max_log2n);
    coverage = new();
    foreach (sat_slack[n, s]) sat_slack[n][s] = 0;
    foreach (relocking[n]) relocking[n] = 1'b0;
    foreach (beam_out_drops[n, l]) beam_out_drops[n][l] = 0;
    foreach (envs[n]) begin
      envs[n].model.ring = ring.nodes[n];
      for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
        beam_cfg[n][b] = '0;
        beam_cfg[n][b].deadline = 16'(ebc_ref_deadline_reset(max_log2n));
      end
      for (int d = 0; d < 2; d++) begin
        ebc_tb_link_agent agent;
        agent = new(n, d, ebc_tb_ring_vifs::links[2*n+d], ring, envs);
        agents.push_back(agent);
      end
    end
  endfunction

  function ebc_tb_link_agent agent(int unsigned node, int unsigned dir);
    return agents[2*node+dir];
  endfunction

  function virtual ebc_tb_link_if link(int unsigned node, int unsigned dir);
    return ebc_tb_ring_vifs::links[2*node+dir];
  endfunction

  // Keep the model in step with every node's time base and every link
  task run();
    longint unsigned cycle;
    running = 1'b1;
    cycle = 0;
    forever begin
      @(posedge envs[0].nif.clk_core);
      cycle++;
      if (cycle % 50000 == 0) progress(cycle);
      foreach (envs[n]) begin
        if (ring.nodes[n].in_reset || !clocked(n)) continue;
        if (!ring.nodes[n].locked) ring.nodes[n].lock(now(n));
        ring.nodes[n].advance(now(n));
      end
      foreach (agents[i]) agents[i].step();
    end
  endtask

  function void start();
    fork
      run();
    join_none
  endfunction

  // Follow a core reset of one node: its ring state, beam banks and time base
  // start over
  function void reset_node(int unsigned node);
    exact[node] = null;
    for (int d = 0; d < 2; d++) agent(ring.upstream(node, d), d).exact = null;
    ring.nodes[node].reset();
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      beam_cfg[node][b] = '0;
      beam_cfg[node][b].deadline = 16'(ebc_ref_deadline_reset(max_log2n));
    end
  endfunction

  function bit [15:0] beam_bank(int unsigned beam, bit bank);
    return RegBeamBase + BeamStride * 16'(beam) + BeamBankStride * 16'(bank);
  endfunction

  static function bit [31:0] beam_ctrl(ebc_pkg::beam_cfg_t cfg);
    return {28'h0, cfg.out_fmt == ebc_pkg::FmtC4, cfg.dir, cfg.role};
  endfunction

  // Write one beam's shadow bank
  task write_beam(int unsigned node, int unsigned beam, ebc_pkg::beam_cfg_t cfg);
    bit [15:0] bank;
    ebc_tb_cp cp;
    cp = envs[node].cp;
    bank = beam_bank(beam, !cp.commit.beam_active[beam]);
    cp.write(bank + BeamCtrl, beam_ctrl(cfg));
    cp.write(bank + BeamEpoch, 32'(cfg.epoch));
    cp.write(bank + BeamLaunch, 32'(cfg.launch_delay));
    cp.write(bank + BeamDeadline, 32'(cfg.deadline));

    // Phase words of streams outside the build are refused
    for (int s = 0; s < num_streams; s++) begin
      cp.write(bank + BeamPhaseStep + 16'(8 * s), cfg.phase_step[s]);
      cp.write(bank + BeamPhase + 16'(8 * s), cfg.phase[s]);
    end
  endtask

  // Write the delay limit of the build and one above it to the shadow bank of
  // beam 0 on every node, expecting PSLVERR above it, then restore the bank
  task check_delay_limit();
    int unsigned limit;
    limit = ebc_ref_delay_limit(max_log2n);
    ebc_tb_log::info($sformatf("ring: launch delay and deadline limit %0d at Nmax %0d", limit,
                               1 << max_log2n));
    foreach (envs[n]) begin
      bit [15:0] shadow;
      bit [31:0] data;
      ebc_tb_cp cp;
      cp = envs[n].cp;
      shadow = beam_bank(0, !cp.commit.beam_active[0]);
      cp.write_checked(shadow + BeamDeadline, 32'(limit + 1), 1'b1, "DEADLINE above the limit");
      cp.write_checked(shadow + BeamLaunch, 32'(limit + 1), 1'b1, "LAUNCH_DELAY above the limit");
      cp.write_checked(shadow + BeamDeadline, 32'(limit), 1'b0, "DEADLINE at the limit");
      cp.write_checked(shadow + BeamLaunch, 32'(limit), 1'b0, "LAUNCH_DELAY at the limit");
      cp.read(shadow + BeamDeadline, data);
      if (data != 32'(limit))
        ebc_tb_log::error($sformatf("node%0d: DEADLINE reads %0d after a write of the limit %0d", n,
                                    data, limit));
      cp.read(shadow + BeamLaunch, data);
      if (data != 32'(limit))
        ebc_tb_log::error($sformatf("node%0d: LAUNCH_DELAY reads %0d after a write of the limit %0d",
                                    n, data, limit));
      cp.write(shadow + BeamDeadline, 32'(beam_cfg[n][0].deadline));
      cp.write(shadow + BeamLaunch, 32'(beam_cfg[n][0].launch_delay));
    end
  endtask

  // Wait for the release of earlier beam arms, and check the copy in the shadow banks
  task release_beams(int unsigned node, bit [9:0] beams);
    ebc_tb_cp cp;
    bit [9:0] held;
    cp = envs[node].cp;
    held = '0;
    foreach (cp.commit.arms[i]) held |= cp.commit.arms[i].beams & beams;
    if (held == '0) return;
    cp.wait_beams_released(held);
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      bit [15:0] shadow;
      bit [31:0] data;
      if (!held[b] || cp.commit.beam_locked(b)) continue;
      shadow = beam_bank(b, !cp.commit.beam_active[b]);
      cp.read(shadow + BeamCtrl, data);
      if (data != beam_ctrl(beam_cfg[node][b]))
        ebc_tb_log::error($sformatf("node%0d: beam %0d shadow CTRL reads 0x%08h after the release, expected 0x%08h",
                                    node, b, data, beam_ctrl(beam_cfg[node][b])));
      cp.read(shadow + BeamEpoch, data);
      if (data != 32'(beam_cfg[node][b].epoch))
        ebc_tb_log::error($sformatf("node%0d: beam %0d shadow EPOCH reads 0x%08h after the release, expected 0x%04h",
                                    node, b, data, beam_cfg[node][b].epoch));
      cp.read(shadow + BeamDeadline, data);
      if (data != 32'(beam_cfg[node][b].deadline))
        ebc_tb_log::error($sformatf("node%0d: beam %0d shadow DEADLINE reads 0x%08h after the release, expected 0x%04h",
                                    node, b, data, beam_cfg[node][b].deadline));
    end
  endtask

  // Arm written beam banks to land at a count, and mirror them into the model
  task arm_beams(int unsigned node, ebc_pkg::beam_cfg_t cfg[ebc_pkg::NumBeams], bit [9:0] beams,
                 bit [3:0] streams, longint unsigned at, output bit accepted);
    int unsigned reason;
    envs[node].cp.arm(streams, beams, at, reason);
    accepted = reason == int'(EBC_ARM_REASON_OK);
    if (!accepted) begin
      ebc_tb_log::error($sformatf("node%0d: arm of beams 0x%03h and streams %b at %0d refused, reason %0d",
                                  node, beams, streams, at, reason));
      return;
    end
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      if (!beams[b]) continue;
      ring.nodes[node].set_beam(b, at, cfg[b]);
      beam_cfg[node][b] = cfg[b];
    end
    ebc_tb_log::info($sformatf("node%0d: beams 0x%03h and streams %b land at %0d", node, beams,
                               streams, at));
  endtask

  // Arm the same beam settings on every node at one count after a given one
  task land_beams(ebc_pkg::beam_cfg_t cfg[4][ebc_pkg::NumBeams], bit [9:0] beams,
                  longint unsigned after, output longint unsigned at);
    ebc_pkg::stream_cfg_t none[4][4];
    foreach (none[n, s]) none[n][s] = '0;
    land_beams_streams(cfg, beams, none, 4'h0, after, at);
  endtask

  // Arm beam settings and stream settings together, one arm per node at one count
  task land_beams_streams(ebc_pkg::beam_cfg_t cfg[4][ebc_pkg::NumBeams], bit [9:0] beams,
                          ebc_pkg::stream_cfg_t stream_cfg[4][4], bit [3:0] streams,
                          longint unsigned after, output longint unsigned at);
    longint unsigned now;

    // Release earlier arms and write the shadow banks of all nodes side by side
    fork
      begin
        foreach (envs[n]) begin
          automatic int node = n;
          fork
            begin
              release_beams(node, beams);
              for (int b = 0; b < ebc_pkg::NumBeams; b++)
                if (beams[b]) write_beam(node, b, cfg[node][b]);
              for (int s = 0; s < num_streams; s++) begin
                if (!streams[s]) continue;
                envs[node].cp.wait_released(s);
                envs[node].cp.write_stream(s, stream_cfg[node][s]);
              end
            end
          join_none
        end
        wait fork;
      end
    join

    // Choose one count that every node can still arm
    at = next_multiple(after + 1, StartGrid);
    foreach (envs[n]) begin
      envs[n].cp.read_time(now);
      if (at < now + StartLead + 2 * ArmMargin)
        at = next_multiple(now + StartLead + 2 * ArmMargin, StartGrid);
    end
    foreach (envs[n]) begin
      bit accepted;
      ebc_pkg::beam_cfg_t node_cfg[ebc_pkg::NumBeams];
      for (int b = 0; b < ebc_pkg::NumBeams; b++) node_cfg[b] = cfg[n][b];
      arm_beams(n, node_cfg, beams, streams, at, accepted);
    end
    last_arm = at;
  endtask

  // Inject double-bit errors into every skew-buffer write between two counts
  task inject_skew(int unsigned node, longint unsigned on_count, longint unsigned off_count);
    longint unsigned on_time, off_time;
    ebc_tb_cp cp;
    bit [31:0] inject;
    cp = envs[node].cp;

    // Enable, group, double, bit_a and bit_b from bit 0 up
    inject = {6'h0, 10'd17, 10'd3, 1'b1, 4'(ebc_pkg::RamSkew), 1'b1};
    envs[node].wait_count(on_count);
    cp.read_time(on_time);
    ring.nodes[node].add_injection(on_time);
    cp.write(16'(EBC_ECC_INJECT), inject);
    ebc_tb_log::info($sformatf("node%0d: skew-buffer errors injected from %0d", node, on_time));
    envs[node].wait_count(off_count);
    cp.write(16'(EBC_ECC_INJECT), 32'h0);
    cp.read_time(off_time);
    ring.nodes[node].end_injection(off_time);
    ebc_tb_log::info($sformatf("node%0d: skew-buffer injection off by %0d", node, off_time));
  endtask

  // Time base of every node by core cycle, from a reading after the lock
  ebc_tb_exact_time exact[4];

  function bit clocked(int unsigned node);
    return exact[node] != null && exact[node].valid;
  endfunction

  function longint unsigned now(int unsigned node);
    if (!clocked(node)) begin
      ebc_tb_log::error($sformatf("node%0d: its time base has not been read since its last reset",
                                  node));
      return 0;
    end
    return exact[node].count_at($time);
  endfunction

  // Take the reading of a node's time base. The model locks the node at the
  // first count it knows. The RTL locked earlier, but the reset left every beam
  // of the node off, and a unit of a beam that a node is not in passes without
  // action (ring specification, Flow state), so no output differs.
  function void set_clock(int unsigned node, ebc_tb_exact_time clock);
    exact[node] = clock;
    for (int d = 0; d < 2; d++) begin
      ebc_tb_link_agent link_agent;
      link_agent = agent(ring.upstream(node, d), d);
      link_agent.exact = clock;
      foreach (link_agent.unclocked[i]) begin
        if (relocking[node]) check_relocked(node, d, link_agent, link_agent.unclocked[i]);
        else check_unclocked(node, link_agent, link_agent.unclocked[i]);
      end
      link_agent.unclocked.delete();
    end
    relocking[node] = 1'b0;
  endfunction

  // A packet that arrived while the node waited for that lock went to the
  // model as unlocked. The reading places the lock within a count or two, so
  // the packet must have arrived a few counts before it.
  local function void check_relocked(int unsigned node, int unsigned dir,
                                     ebc_tb_link_agent link_agent, ebc_tb_flight flight);
    ebc_pkg::ring_hdr_t header;
    longint unsigned arrival;
    header = flight.flits[0];
    arrival = exact[node].count_at(flight.last_time + link_agent.arrival_offset);
    if (arrival + 4 > relock_value[node])
      ebc_tb_log::error($sformatf("%s: beam %0d stream %0d unit %0d arrived at count %0d, too close to the lock of node %0d at %0d to call",
                                  link_agent.name, header.beam, header.stream, header.timestamp,
                                  arrival, node, relock_value[node]));
    unlocked_arrivals[node][dir].push_back(flight);
  endfunction

  // A packet that arrived before the reading went to the model as unlocked.
  // The testbench does not place the lock to the core cycle, so the packet is
  // accepted only when the lock changes none of its checks (ring
  // specification, Receive): every beam of the node is still off, so it is
  // forwarded, and it arrived before the first late check could drop it.
  local function void check_unclocked(int unsigned node, ebc_tb_link_agent link_agent,
                                      ebc_tb_flight flight);
    ebc_pkg::ring_hdr_t header;
    longint unsigned arrival;
    longint unsigned limit;
    header = flight.flits[0];
    if (flight.delivered < flight.length || flight.flipped || flight.tx_error) return;
    if (header.kind > 1 || header.beam >= ebc_pkg::NumBeams || header.stream >= num_streams ||
        header.timestamp % 512 != 0 || header.hops >= ring.nodes[node].hop_limit)
      return;
    arrival = exact[node].count_at(flight.last_time + link_agent.arrival_offset);
    limit = ring.nodes[node].ready(header.timestamp) + ebc_ref_delay_limit(max_log2n);
    if (ring.nodes[node].beam_at(header.beam, header.timestamp).role != ebc_pkg::RoleOff ||
        arrival >= limit)
      ebc_tb_log::error($sformatf("%s: beam %0d stream %0d unit %0d arrived at count %0d before the time base of node %0d was read, and its outcome depends on the lock (late from %0d)",
                                  link_agent.name, header.beam, header.stream, header.timestamp,
                                  arrival, node, limit));
  endfunction

  // Switch every beam off at one count, wait until every unit before it is decided and check
  task finish();
    ebc_pkg::beam_cfg_t off[4][ebc_pkg::NumBeams];
    longint unsigned at;
    longint unsigned limit;
    longint unsigned quiet;
    foreach (envs[n]) envs[n].wait_count(last_arm + 8 * ring.nodes[0].nmax + 64);
    foreach (off[n, b]) begin
      off[n][b] = '0;
      off[n][b].deadline = 16'(ebc_ref_deadline_reset(max_log2n));
    end
    land_beams(off, 10'h3FF, 0, at);
    end_unit = at;

    // Wait until the last unit's deadline has passed on every node
    limit = 0;
    foreach (ring.nodes[n]) begin
      quiet = ring.nodes[n].ready(at) + ring.nodes[n].longest_wait() + 2048;
      if (quiet > limit) limit = quiet;
    end
    ebc_tb_log::info($sformatf("ring: every beam is off from unit %0d, waiting for count %0d", at,
                               limit));
    foreach (envs[n]) envs[n].wait_count(limit);
    repeat (2000) @(posedge envs[0].nif.clk_core);
    check_leftovers();
    if (check_counts) check_counters();
    sample_coverage(at);
    report();
    if (ring.error_count() > 0)
      ebc_tb_log::error($sformatf("ring: reference model reported %0d errors (%0d row writes too close to call)",
                                  ring.error_count(), total_ambiguous()));
  endtask

  // Sample the drops the model counted and the beam settings that ran before a count
  function void sample_coverage(longint unsigned last_count);
    foreach (ring.nodes[n]) begin
      ebc_ref_ring_node node;
      node = ring.nodes[n];
      for (int d = 0; d < 2; d++)
        for (int c = 0; c < ebc_pkg::NumDropCauses; c++)
          if (node.drops[d][c] != 0) begin
            coverage.sample_drop(2 * ring.upstream(n, d) + d, c);
            ebc_tb_log::info($sformatf("cover: link %0d%s drop cause %0d, %0d drops at node %0d",
                                       ring.upstream(n, d), d == 0 ? "E" : "W", c,
                                       node.drops[d][c], n));
          end

      // A beam setting and a stream setting that held at one count before the end
      for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
        foreach (node.beam_settings[b][i]) begin
          ebc_pkg::beam_cfg_t cfg;
          longint unsigned beam_from, beam_to;
          cfg = node.beam_settings[b][i].cfg;
          if (cfg.role == ebc_pkg::RoleOff) continue;
          beam_from = node.beam_settings[b][i].at;
          beam_to = i + 1 < node.beam_settings[b].size() ? node.beam_settings[b][i+1].at : last_count;
          if (beam_to > last_count) beam_to = last_count;
          for (int s = 0; s < num_streams; s++) begin
            foreach (node.stream_settings[s][j]) begin
              longint unsigned stream_from, stream_to;
              if (!node.stream_settings[s][j].enable) continue;
              stream_from = node.stream_settings[s][j].at;
              stream_to = j + 1 < node.stream_settings[s].size() ? node.stream_settings[s][j+1].at : last_count;
              if (stream_from < beam_to && beam_from < stream_to)
                coverage.sample_layout(int'(cfg.role), int'(cfg.dir), node.stream_settings[s][j].log2n);
            end
          end
        end
      end
    end
  endfunction

  function int unsigned total_ambiguous();
    int unsigned total;
    total = 0;
    foreach (ring.nodes[n]) total += ring.nodes[n].ambiguous;
    return total;
  endfunction

  // Every predicted packet must have been seen
  function void check_leftovers();
    foreach (ring.nodes[n]) begin
      for (int d = 0; d < 2; d++) begin
        for (int f = 0; f < ebc_pkg::NumFlows; f++) begin
          if (ring.nodes[n].sent[d][f].size() > 0)
            ebc_tb_log::error($sformatf("node%0d: %0d predicted packets never sent on link %s, first %s",
                                        n, ring.nodes[n].sent[d][f].size(), d == 0 ? "E" : "W",
                                        ring.nodes[n].sent[d][f][0].sprint()));
        end
      end
    end
    foreach (agents[i]) begin
      ebc_tb_link_agent agent;
      agent = agents[i];
      for (int j = 0; j < agent.flights.size(); j++) begin
        if (agent.flights[j].closed && !agent.flights[j].checked)
          ebc_tb_log::error($sformatf("%s: a packet sent was never compared", agent.name));
      end
    end
  endfunction

  // Ring counters of every node against the model
  task check_counters();
    longint unsigned value;
    foreach (envs[n]) begin
      ebc_tb_cp cp;
      cp = envs[n].cp;
      for (int link = 0; link < 2; link++) begin
        int unsigned in_dir;
        in_dir = 1 - link;
        for (int c = 0; c < ebc_pkg::NumDropCauses; c++) begin
          cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(link) + LinkDropOffset[c], value);
          envs[n].compare_counter($sformatf("link %0d drop cause %0d", link, c), value,
                                  ring.nodes[n].drops[in_dir][c]);
        end
        cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(link) + LinkSkipSent, value);
        envs[n].compare_counter($sformatf("link %0d skips sent", link), value,
                                ring.nodes[n].skips_sent[link]);
        cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(link) + LinkGenerated, value);
        envs[n].compare_counter($sformatf("link %0d packets generated", link), value,
                                ring.nodes[n].generated[link]);
        cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(link) + LinkBeamOutDrop, value);
        envs[n].compare_counter($sformatf("link %0d beam output drops", link), value,
                                beam_out_drops[n][link]);
      end
      for (int s = 0; s < num_streams; s++) begin
        cp.read_counter(RegStreamRingCntBase + StreamCntStride * 16'(s), value);
        envs[n].compare_counter($sformatf("stream %0d blanked rows", s), value,
                                ring.nodes[n].blanks[s]);
        cp.read_counter(RegStreamRingCntBase + StreamCntStride * 16'(s) + 16'h4, value);
        envs[n].compare_counter($sformatf("stream %0d tag misses", s), value,
                                ring.nodes[n].tag_misses[s]);
        cp.read_counter(RegStreamRingCntBase + StreamCntStride * 16'(s) + 16'h8, value);
        if (sat_slack[n][s] == 0)
          envs[n].compare_counter($sformatf("stream %0d beam saturations", s), value,
                                  ring.nodes[n].beam_sats[s]);
        else if (value < ring.nodes[n].beam_sats[s] ||
                 value > ring.nodes[n].beam_sats[s] + sat_slack[n][s])
          ebc_tb_log::error($sformatf("node%0d: stream %0d counted %0d beam saturations, the model %0d with %0d unknown rows",
                                      n, s, value, ring.nodes[n].beam_sats[s], sat_slack[n][s]));
      end
    end
  endtask

  // Link load from the counters of one link, cleared at the start of the window
  task clear_load(int unsigned node, int unsigned link);
    envs[node].cp.write(RegLinkCntBase + LinkCntStride * 16'(link) + LinkTxFlits, 32'h0);
  endtask

  task read_load(int unsigned node, int unsigned link, output longint unsigned flits,
                 output longint unsigned cycles);
    envs[node].cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(link) + LinkTxFlits, flits);
    envs[node].cp.read_counter(RegLinkCntBase + LinkCntStride * 16'(link) + LinkCycles, cycles);
  endtask

  function void progress(longint unsigned cycle);
    int unsigned packets;
    int unsigned beams;
    packets = 0;
    beams = 0;
    foreach (agents[i]) packets += agents[i].matched;
    foreach (envs[n]) beams += envs[n].scoreboard.beam_matched;
    ebc_tb_log::info($sformatf("ring: cycle %0d, node0 count %0d, %0d ring packets and %0d beam packets matched",
                               cycle, clocked(0) ? now(0) : 0, packets, beams));
  endfunction

  function void report();
    foreach (agents[i])
      ebc_tb_log::info($sformatf(
          "%s: %0d packets matched, %0d differ, %0d lost, %0d cut, %0d corrupted, %0d flits", agents[i].name,
          agents[i].matched, agents[i].mismatched, agents[i].lost, agents[i].cut,
          agents[i].corrupted, agents[i].flits_seen));
    foreach (ring.nodes[n])
      ebc_tb_log::info($sformatf(
          "node%0d: drops E-in crc %0d late %0d early %0d mismatch %0d, W-in crc %0d late %0d early %0d mismatch %0d, skips %0d/%0d, generated %0d/%0d, blanks %0d",
          n, ring.nodes[n].drops[1][0], ring.nodes[n].drops[1][1], ring.nodes[n].drops[1][2],
          ring.nodes[n].drops[1][3], ring.nodes[n].drops[0][0], ring.nodes[n].drops[0][1],
          ring.nodes[n].drops[0][2], ring.nodes[n].drops[0][3], ring.nodes[n].skips_sent[0],
          ring.nodes[n].skips_sent[1], ring.nodes[n].generated[0], ring.nodes[n].generated[1],
          ring.nodes[n].blanks[0] + ring.nodes[n].blanks[1] + ring.nodes[n].blanks[2] +
          ring.nodes[n].blanks[3]));
  endfunction
endclass
