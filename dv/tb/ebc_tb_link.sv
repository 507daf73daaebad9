// SerDes link model

// Knobs of one link, and what it did to each flit
interface ebc_tb_link_if (
  input logic clk
);
  int unsigned  latency;
  int unsigned  flip_percent;
  int unsigned  drop_percent;
  int unsigned  junk_percent;
  logic         outage;

  // One-shot faults on the next data packet of a beam (any beam when negative):
  // a header rewrite with the CRC made good again, or a cut after a flit.
  // A rewrite that moves the timestamp back only takes a packet whose flow
  // already crossed the link intact at the new timestamp. The receiver has
  // then decided that unit, so the forged header is late. Otherwise it could
  // stand in for a unit lost to an earlier fault and be summed as that unit.
  logic         rewrite_pending;
  int           rewrite_beam;
  longint unsigned rewrite_from;
  logic [479:0] rewrite_xor;
  longint       rewrite_add;
  logic         cut_pending;
  int unsigned  cut_flit;

  // Packets of named units, each held back until a release or dropped: beam,
  // stream and timestamp of the header. A release puts every held packet on the
  // line at the first packet boundary of the sender.
  logic         hold_armed[16];
  logic         hold_drop[16];
  int unsigned  hold_beam[16];
  int unsigned  hold_stream[16];
  longint unsigned hold_unit[16];
  logic         hold_release;
  int unsigned  held_packets;

  // Packets of the link's own, a copy of inject_flits every inject_gap cycles
  // at packet boundaries of the sender. With inject_headers set, every flit of
  // the copy is a header of its own, so a run of skip packets goes out back to back.
  int unsigned  inject_left;
  int unsigned  inject_gap;
  int unsigned  inject_length;
  logic         inject_headers;
  logic [511:0] inject_flits[33];

  // Flit taken at the last edge and its fate
  logic         trace_valid;
  logic         trace_sop;
  logic [511:0] trace_data;
  logic [1:0]   trace_fate;
  int unsigned  trace_bit;
  logic         trace_rewritten;
  logic [511:0] trace_header;
  logic         trace_held;
  logic         trace_released;
  logic         trace_injected;

  // Flit leaving toward the receiver
  logic         out_valid;
  logic         out_sop;
  logic [511:0] out_data;
endinterface

module ebc_tb_link #(
  parameter int unsigned Latency = 24,
  parameter int unsigned Seed = 1
) (
  input  logic         clk_i,
  ebc_tb_link_if       ctl,
  input  logic         valid_i,
  input  logic         sop_i,
  input  logic [511:0] data_i,
  output logic         valid_o,
  output logic         sop_o,
  output logic [511:0] data_o
);
  localparam logic [1:0] FatePass = 2'd0;
  localparam logic [1:0] FateDrop = 2'd1;
  localparam logic [1:0] FateOutage = 2'd2;
  localparam logic [1:0] FateFlip = 2'd3;

  typedef struct {
    longint unsigned due;
    logic sop;
    logic [511:0] data;
  } flit_t;

  flit_t           line[$];
  longint unsigned cycle;
  longint unsigned last_due;
  logic            dropping;
  logic            resync;
  logic            flip_pending;
  int unsigned     flip_flit;
  int unsigned     flit_index;
  int unsigned     state;
  logic            cutting;
  int unsigned     cut_at;

  // Held packets, the sender's flits still to come in its packet, and the wait
  // before the next injected packet
  flit_t           held[$];
  logic            holding;
  logic            hold_keep;
  int unsigned     hold_left;
  int unsigned     sender_left;
  int unsigned     inject_wait;

  // Packet on the line, and the last unit of each flow that crossed whole and unchanged
  int unsigned     packet_flow;
  longint unsigned packet_unit;
  int unsigned     packet_flits;
  logic            packet_intact;
  longint unsigned intact_unit[int unsigned];

  // Step a private generator so that links stay independent of the test's own
  function automatic int unsigned step(ref int unsigned value);
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    return value;
  endfunction

  // Header with the rewrite applied and its CRC corrected. The CRC is linear, so the
  // change of the check word is the CRC of the change with a zero start and no final
  // inversion, run over the payload as zeros.
  function automatic logic [511:0] rewritten(logic [511:0] header);
    ebc_pkg::ring_hdr_t fields;
    logic [511:0] changed;
    logic [31:0] delta;
    fields = header;
    fields.timestamp = fields.timestamp + ebc_pkg::count_t'(ctl.rewrite_add);
    changed = fields;
    changed[479:0] = changed[479:0] ^ ctl.rewrite_xor;
    delta = ebc_ref_pkg::ebc_ref_ring_math::crc_bits(32'h0, changed ^ header, 480);
    for (int f = 1; f < ebc_pkg::RingPacketFlits; f++)
      delta = ebc_ref_pkg::ebc_ref_ring_math::crc_bits(delta, '0, 512);
    changed[511:480] = header[511:480] ^ delta;
    return changed;
  endfunction

  initial begin
    state = Seed * 32'h9E37_79B9 + 32'h1234_5677;
    cycle = 0;
    last_due = 0;
    dropping = 1'b0;
    resync = 1'b0;
    flip_pending = 1'b0;
    flip_flit = 0;
    flit_index = 0;
    ctl.latency = Latency;
    ctl.flip_percent = 0;
    ctl.drop_percent = 0;
    ctl.junk_percent = 0;
    ctl.outage = 1'b0;
    ctl.rewrite_pending = 1'b0;
    ctl.rewrite_beam = -1;
    ctl.rewrite_from = 0;
    ctl.rewrite_xor = '0;
    ctl.rewrite_add = 0;
    ctl.cut_pending = 1'b0;
    ctl.cut_flit = 1;
    for (int i = 0; i < 16; i++) begin
      ctl.hold_armed[i] = 1'b0;
      ctl.hold_drop[i] = 1'b0;
      ctl.hold_beam[i] = 0;
      ctl.hold_stream[i] = 0;
      ctl.hold_unit[i] = 0;
    end
    ctl.hold_release = 1'b0;
    ctl.held_packets = 0;
    ctl.inject_left = 0;
    ctl.inject_gap = 1;
    ctl.inject_length = 1;
    ctl.inject_headers = 1'b0;
    foreach (ctl.inject_flits[i]) ctl.inject_flits[i] = '0;
    ctl.trace_held = 1'b0;
    ctl.trace_released = 1'b0;
    ctl.trace_injected = 1'b0;
    holding = 1'b0;
    hold_keep = 1'b0;
    hold_left = 0;
    sender_left = 0;
    inject_wait = 0;
    ctl.trace_rewritten = 1'b0;
    ctl.trace_header = '0;
    cutting = 1'b0;
    cut_at = 0;
    packet_flow = 0;
    packet_unit = 0;
    packet_flits = 0;
    packet_intact = 1'b0;
    ctl.trace_valid = 1'b0;
    ctl.trace_sop = 1'b0;
    ctl.trace_data = '0;
    ctl.trace_fate = FatePass;
    ctl.trace_bit = 0;
    valid_o = 1'b0;
    sop_o = 1'b0;
    data_o = '0;
  end

  always @(posedge clk_i) begin
    logic            valid;
    logic            sop;
    logic [511:0]    data;
    logic [1:0]      fate;
    int unsigned     flipped;
    logic            rewrote;
    logic            released;
    logic            injected;
    logic            kept;
    flit_t           entry;

    valid = valid_i === 1'b1;
    sop = sop_i === 1'b1;
    data = data_i;
    fate = FatePass;
    flipped = 0;
    rewrote = 1'b0;
    released = 1'b0;
    injected = 1'b0;
    kept = 1'b0;
    cycle++;

    // Put held or injected packets on the line between two packets of the sender
    if (sender_left == 0) begin
      if (ctl.hold_release && held.size() > 0) begin
        while (held.size() > 0) begin
          entry = held.pop_front();
          entry.due = cycle + ctl.latency > last_due ? cycle + ctl.latency : last_due + 1;
          last_due = entry.due;
          line.push_back(entry);
        end
        ctl.hold_release = 1'b0;
        released = 1'b1;
      end else if (ctl.inject_left > 0 && inject_wait == 0) begin
        for (int f = 0; f < ctl.inject_length; f++) begin
          entry.sop = f == 0 || ctl.inject_headers;
          entry.data = ctl.inject_flits[f];
          entry.due = cycle + ctl.latency > last_due ? cycle + ctl.latency : last_due + 1;
          last_due = entry.due;
          line.push_back(entry);
        end
        ctl.inject_left--;
        inject_wait = ctl.inject_gap;
        injected = 1'b1;
      end
    end
    if (inject_wait > 0) inject_wait--;
    if (valid && sop) sender_left = data[7:0] == 8'd1 ? 0 : ebc_pkg::RingPacketFlits - 1;
    else if (valid && sender_left > 0) sender_left--;

    // Take a named packet off the line at its header
    if (valid && sop) begin
      for (int i = 0; i < 16; i++) begin
        if (!holding && ctl.hold_armed[i] && int'(data[15:8]) == int'(ctl.hold_beam[i]) &&
            int'(data[23:16]) == int'(ctl.hold_stream[i]) && data[87:24] == ctl.hold_unit[i]) begin
          holding = 1'b1;
          hold_keep = !ctl.hold_drop[i];
          hold_left = data[7:0] == 8'd1 ? 1 : ebc_pkg::RingPacketFlits;
          ctl.hold_armed[i] = 1'b0;
        end
      end
    end

    // Choose the fate of a packet at its header
    if (valid && sop) begin
      dropping = (step(state) % 100) < ctl.drop_percent;
      flip_pending = !dropping && (step(state) % 100) < ctl.flip_percent;
      flip_flit = step(state) % ebc_pkg::RingPacketFlits;
      flit_index = 0;
      cutting = 1'b0;
      if (resync && !ctl.outage) resync = 1'b0;
      packet_flow = {data[15:8], data[23:16]};
      packet_unit = data[87:24];
      packet_flits = data[7:0] == 8'd1 ? 1 : ebc_pkg::RingPacketFlits;
      packet_intact = 1'b1;

      // Apply a pending one-shot fault to a data packet that reaches the line
      if (!dropping && !resync && !ctl.outage && data[7:0] == 8'd0) begin
        if (ctl.cut_pending) begin
          cutting = 1'b1;
          cut_at = ctl.cut_flit;
          ctl.cut_pending = 1'b0;
        end else if (ctl.rewrite_pending &&
                     (ctl.rewrite_beam < 0 || int'(data[15:8]) == ctl.rewrite_beam) &&
                     data[87:24] >= ctl.rewrite_from &&
                     (ctl.rewrite_add >= 0 || (intact_unit.exists(packet_flow) &&
                      intact_unit[packet_flow] >= packet_unit + longint'(ctl.rewrite_add)))) begin
          data = rewritten(data);
          rewrote = 1'b1;
          ctl.rewrite_pending = 1'b0;
        end
      end
    end

    // An outage loses every flit until the first header after it ends
    if (ctl.outage) resync = 1'b1;
    if (valid && holding) begin
      fate = FateDrop;
      kept = hold_keep;
      if (hold_keep) begin
        entry.sop = sop;
        entry.data = data;
        entry.due = 0;
        held.push_back(entry);
      end
      hold_left--;
      if (hold_left == 0) holding = 1'b0;
    end else if (valid && resync) begin
      fate = FateOutage;
    end else if (valid && (dropping || (cutting && flit_index > cut_at))) begin
      fate = FateDrop;
    end else if (valid && flip_pending && flit_index == flip_flit) begin
      flipped = step(state) % 512;
      data[flipped] = ~data[flipped];
      fate = FateFlip;
      flip_pending = 1'b0;
    end
    if (valid) flit_index++;

    // Remember the unit of a packet that crossed whole and unchanged
    if (valid && (fate != FatePass || rewrote)) packet_intact = 1'b0;
    if (valid && packet_intact && flit_index == packet_flits) intact_unit[packet_flow] = packet_unit;

    ctl.trace_valid <= valid;
    ctl.trace_sop <= sop;
    ctl.trace_data <= data_i;
    ctl.trace_fate <= fate;
    ctl.trace_bit <= flipped;
    ctl.trace_rewritten <= rewrote;
    if (rewrote) ctl.trace_header <= data;
    ctl.trace_held <= kept;
    ctl.trace_released <= released;
    ctl.trace_injected <= injected;
    ctl.held_packets = 0;
    foreach (held[i]) if (held[i].sop) ctl.held_packets++;

    // Fill idle cycles with junk flits, which are not traced
    if (!valid && (step(state) % 100) < ctl.junk_percent) begin
      entry.sop = (step(state) & 1) != 0;
      for (int w = 0; w < 16; w++) entry.data[32*w+:32] = step(state);
      entry.due = cycle + ctl.latency > last_due ? cycle + ctl.latency : last_due + 1;
      last_due = entry.due;
      line.push_back(entry);
    end

    // A shorter latency cannot overtake flits already on the line
    if (valid && (fate == FatePass || fate == FateFlip)) begin
      entry.sop = sop;
      entry.data = data;
      entry.due = cycle + ctl.latency > last_due ? cycle + ctl.latency : last_due + 1;
      last_due = entry.due;
      line.push_back(entry);
    end

    if (line.size() > 0 && line[0].due <= cycle) begin
      entry = line.pop_front();
      valid_o <= 1'b1;
      sop_o <= entry.sop;
      data_o <= entry.data;
    end else begin
      valid_o <= 1'b0;
      sop_o <= 1'b0;
      data_o <= '0;
    end
  end

  assign ctl.out_valid = valid_o;
  assign ctl.out_sop = sop_o;
  assign ctl.out_data = data_o;
endmodule
