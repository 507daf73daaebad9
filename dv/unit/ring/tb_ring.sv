// Ring transport unit test

module tb_ring;

  import ebc_pkg::*;

  localparam int unsigned Streams = 4;
  localparam int unsigned MaxLog2 = 10;
  localparam int unsigned Rows = 1024;
  localparam int Flows = NumBeams * Streams;
  localparam longint Nmax = longint'(1) << MaxLog2;
  localparam longint ReadyOffset = 2 * Nmax + RingReadyMargin;

  // Rows reach the ring 2 Nmax + 200 samples after their count, close to
  // the channel stage of a full node, so the last row of a chunk lands
  // about 300 samples before the chunk is ready.
  localparam longint ChanLatency = 2 * Nmax + 200;

  localparam longint LockCount = 65636;
  localparam longint FirstUnit = 63488;
  // Offset of a case whose units cross 2^32 in its middle
  localparam longint HighOffset = (longint'(1) << 32) - 65536;
  // Largest DEADLINE of the default build as the package gives it, where the
  // skew rows set it. The engine takes its settings as driven, so the cases
  // can use it at this Nmax, where the limit of a build is lower.
  localparam int DeadlineLimit = int'(ring_delay_limit(13, Rows));
  // Largest DEADLINE at this Nmax, 6 Nmax - 2,228, and the time after ready
  // from which a received packet is late whatever its settings
  localparam int BuildLimit = 3916;
  // Wait of a due unit for its job, 3,000 cycles, in samples
  localparam longint WaitBound = 1715;
  localparam int Amplitude = 20000;
  localparam int MaxReports = 30;
  localparam longint Drain = 700;

  // Upstream packets of one unit are sent 35 samples (61 cycles) apart
  // unless a case wants them back to back. The engine takes more than 33
  // cycles per data job, so a long run at the full link rate fills the
  // receive queue, which only the burst cases are meant to do.
  localparam longint Spacing = 35;
  // Data packets back to back at the link rate, 33 cycles
  localparam longint LinkSpacing = 19;

  `include "ring_model.svh"
  `include "tb_case.svh"

  logic                        clk;
  logic                        rst_n;
  timebase_t                   time_base;
  stream_sw_t   [ Streams-1:0] stream_sw;
  beam_sw_t     [NumBeams-1:0] beam_sw;
  ring_cfg_t                   ring_cfg;
  logic                        relock;
  logic         [ Streams-1:0] chan_valid;
  chan_t        [ Streams-1:0] chan;
  ecc_inject_t                 inject;
  logic                        init_done;
  ecc_event_t                  ecc_skew;
  ecc_event_t                  ecc_queue;
  ring_flit_t   [NumLinks-1:0] link_in;
  ring_flit_t   [NumLinks-1:0] link_out;
  tail_flit_t   [NumLinks-1:0] tail_out;
  link_events_t [NumLinks-1:0] link_events;
  beam_events_t [ Streams-1:0] beam_events;

  ebc_ring #(
      .NumStreams(Streams),
      .MaxLog2N  (MaxLog2),
      .SkewRows  (Rows)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .time_i       (time_base),
      .stream_sw_i  (stream_sw),
      .beam_sw_i    (beam_sw),
      .cfg_i        (ring_cfg),
      .relock_i     (relock),
      .chan_valid_i (chan_valid),
      .chan_i       (chan),
      .inject_i     (inject),
      .init_done_o  (init_done),
      .node_ready_i (init_done),
      .ecc_skew_o   (ecc_skew),
      .ecc_queue_o  (ecc_queue),
      .link_i       (link_in),
      .link_o       (link_out),
      .tail_o       (tail_out),
      .link_events_o(link_events),
      .beam_events_o(beam_events)
  );

  initial clk = 1'b0;
  always #8 clk = ~clk;

  // One packet sent upstream of the node
  class injection;
    int         link;
    longint     start;
    ring_packet packet;
    bit         crc_bad;
    int         bad_flit;
    bit         may_overflow;
    bit         overflow_generates;
    longint     landing;
    bit         probe;
    longint     probe_deadline;
  endclass

  // A packet counts as arrived when its CRC check passes, two cycles after
  // its last flit is at the link input
  localparam int ArrivalCycles = 2;

  ring_model                  model;
  injection                   plan            [      2] [            $];
  injection                   sending         [      2];
  injection                   landing         [            $];
  logic       [FlitWidth-1:0] send_flits      [      2] [            $];
  int                         send_index      [      2];

  // Time base and stimulus state
  longint                     base;
  longint                     cycle_index;
  longint                     count;
  bit                         locked;
  longint                     relock_at;
  longint                     relock_until;
  longint                     inject_on       [      $];
  longint                     inject_off      [      $];
  ram_group_e                 inject_group;
  int                         inject_bit_a;
  int                         inject_bit_b;
  bit                         inject_double;
  int                         skew_sec_by_slot[int];
  int                         frame_flags     [Streams] [longint];

  // Output capture
  ring_packet                 rx_packet       [      2];
  int                         rx_row          [      2];
  logic       [FlitWidth-1:0] rx_header       [      2];
  logic       [         31:0] rx_crc          [      2];
  ring_packet                 tail_packet     [      2];
  int                         tail_row        [      2];

  // Observed counters
  int                         seen_drops      [      2] [NumDropCauses];
  int                         seen_skips      [      2];
  int                         seen_generated  [      2];
  int                         seen_flits      [      2];
  int                         raw_flits       [      2];
  int                         seen_tx_events  [      2];
  int                         seen_blanks     [Streams];
  int                         seen_tag_misses [Streams];
  int                         seen_saturations[Streams];
  int                         seen_ded;
  int                         seen_queue_ded;

  // Queue RAM double-bit errors by RAM, as {source, address}
  int                         queue_seen      [      3] [            $];
  int                         queue_want      [      3] [            $];
  int                         data_packets    [      2];

  // East transmit queue flits failed with a double-bit error as they are
  // written: the packet, the flit in it and the two inverted code bits
  typedef struct {
    longint key;
    int     flit;
    int     bit_a;
    int     bit_b;
  } transmit_fault_t;
  transmit_fault_t            transmit_faults [$];
  int                         transmit_written;
  int                         transmit_flit;
  longint                     transmit_key;
  logic       [FlitWidth-1:0] transmit_failed [int];
  bit                         rx_ded          [      2];
  bit                         rx_broken       [      2];
  bit                         broken_packets  [longint];
  longint                     tail_start      [      2];
  bit                         bank_unsure     [      2];
  int                         most_slots;
  int                         most_entries;
  longint                     generate_lag;
  longint                     probe_offsets   [      $];
  longint                     hold_from;
  longint                     hold_to;
  int                         hold_gaps;
  int                         due_catch_ups;
  int                         crowd_unit;
  int                         errors;
  int                         failed_tests;

  function automatic void report(string text);
    errors++;
    if (errors <= MaxReports) $display("  error at count %0d: %s", count, text);
  endfunction

  // Settings common to every test

  function automatic void default_settings();
    stream_cfg_t scfg;
    beam_cfg_t   bcfg;
    int          lengths[Streams] = '{8, 9, 10, 10};
    for (int s = 0; s < Streams; s++) begin
      scfg = '0;
      scfg.enable = 1'b1;
      scfg.log2n = log2n_t'(lengths[s]);
      scfg.out_fmt = out_fmt_e'(s % 2);
      scfg.epoch = 16'h0050 + 16'(s);
      model.streams[s] = '0;
      model.streams[s].cur = scfg;
      model.streams[s].next = scfg;
    end
    for (int b = 0; b < NumBeams; b++) begin
      bcfg = '0;
      bcfg.role = RoleOff;
      bcfg.dir = DirEast;
      bcfg.out_fmt = out_fmt_e'(b % 2);
      bcfg.epoch = 16'h0100 + 16'(b);
      bcfg.launch_delay = 16'd200;
      bcfg.deadline = 16'd1600;
      for (int s = 0; s < MaxStreams; s++) begin
        bcfg.phase_step[s] = $urandom();
        bcfg.phase[s] = $urandom();
      end
      model.beams[b] = '0;
      model.beams[b].cur = bcfg;
      model.beams[b].next = bcfg;
    end
    model.hop_limit = HopLimitDefault;
  endfunction

  function automatic void set_beam(int beam, beam_role_e role, ring_dir_e dir, int deadline);
    model.beams[beam].cur.role = role;
    model.beams[beam].cur.dir = dir;
    model.beams[beam].cur.deadline = 16'(deadline);
    model.beams[beam].next = model.beams[beam].cur;
  endfunction

  // Move every count of the case by offset, a multiple of 8,192
  function automatic void move_time(longint offset);
    base  = offset;
    count = LockCount + base - 200;
  endfunction

  function automatic longint unit_at(int index);
    return FirstUnit + base + longint'(index) * ChunkSamples;
  endfunction

  function automatic longint ready_at(int index);
    return unit_at(index) + ReadyOffset;
  endfunction

  function automatic int input_link(int beam);
    return model.beams[beam].cur.dir == DirEast ? 1 : 0;
  endfunction

  // An upstream partial sum that passes the local checks
  function automatic ring_packet upstream(int beam, int stream, longint t,
                                          int amplitude = Amplitude);
    ring_packet packet = model.local_header(beam, stream, t);
    packet.contributors = 1 + int'($urandom_range(0, 3));
    packet.hops = 1 + int'($urandom_range(0, 2));
    packet.fill(amplitude);
    return packet;
  endfunction

  function automatic ring_packet upstream_skip(int beam, int stream, longint t);
    ring_packet packet = model.make_skip(beam, stream, t);
    packet.hops = 1;
    return packet;
  endfunction

  function automatic void send(int link, longint start, ring_packet packet, bit crc_bad = 0,
                               int bad_flit = 1, bit may_overflow = 0, bit overflow_generates = 0,
                               longint probe_deadline = -1);
    injection item = new();
    int       position;
    item.link = link;
    item.start = start;
    item.packet = packet;
    item.crc_bad = crc_bad;
    item.bad_flit = bad_flit;
    item.may_overflow = may_overflow;
    item.overflow_generates = overflow_generates;
    item.probe = probe_deadline >= 0;
    item.probe_deadline = probe_deadline;
    position = plan[link].size();
    while (position > 0 && plan[link][position-1].start > start) position--;
    plan[link].insert(position, item);
  endfunction

  function automatic longint packet_key(int beam, int stream, longint t);
    return (t * NumBeams + beam) * 8 + stream;
  endfunction

  // Fail one flit of a packet as the east transmit queue writes it
  function automatic void fail_transmit(int beam, int stream, longint t, int flit, int bit_a,
                                        int bit_b);
    transmit_fault_t fault;
    fault.key = packet_key(beam, stream, t);
    fault.flit = flit;
    fault.bit_a = bit_a;
    fault.bit_b = bit_b;
    transmit_faults.push_back(fault);
  endfunction

  // Inject double-bit errors into every write of inject_group from count on
  // to count off
  function automatic void inject_window(longint on, longint off);
    inject_on.push_back(on);
    inject_off.push_back(off);
  endfunction

  // Give a planned packet a bad CRC by flipping a bit of one flit
  function automatic void corrupt(int beam, int stream, longint t, int flit);
    int link = input_link(beam);
    foreach (plan[link][i]) begin
      if (plan[link][i].packet.beam == beam && plan[link][i].packet.stream == stream &&
          plan[link][i].packet.ts == t && !plan[link][i].crc_bad) begin
        plan[link][i].crc_bad  = 1;
        plan[link][i].bad_flit = flit;
        return;
      end
    end
    $fatal(1, "no planned packet of beam %0d stream %0d at %0d", beam, stream, t);
  endfunction

  // Send every stream of a beam for a unit, in stream order, spaced apart
  // where a catch-up would otherwise fill the receive queue
  function automatic void send_unit(int beam, int index, longint offset, longint spacing = Spacing);
    for (int s = 0; s < Streams; s++) begin
      send(input_link(beam), ready_at(index) + offset + spacing * s, upstream(
           beam, s, unit_at(index)));
    end
  endfunction

  // Drive the channel stage output for the count q of this slot
  function automatic void drive_channels();
    stream_cfg_t scfg;
    longint      q;
    longint      length;
    longint      frame;
    longint      offset;
    int          index;
    int          flags;
    int          re;
    int          im;
    chan_t       item;

    chan_valid = '0;
    chan = '0;
    if (!locked || !time_base.slot) return;
    q = count - ChanLatency;
    if (q < 0) return;
    for (int s = 0; s < Streams; s++) begin
      scfg = model.stream_at(s, q);
      if (!scfg.enable) continue;
      length = longint'(1) << scfg.log2n;
      frame  = q - q % length;
      offset = q % length;
      if (offset % 8 == 7) continue;
      index = int'(7 * (offset / 8) + offset % 8);
      flags = frame_flags[s].exists(frame) ? frame_flags[s][frame] : 0;
      re = int'($urandom_range(0, 254)) - 127;
      im = int'($urandom_range(0, 254)) - 127;

      item = '0;
      item.log2n = scfg.log2n;
      item.fmt = scfg.out_fmt;
      item.epoch = scfg.epoch;
      item.channel = 13'(index);
      item.flags = frame_flags_t'(flags);
      item.c8.re = 8'(re);
      item.c8.im = 8'(im);
      if (scfg.log2n <= 8) begin
        item.chunk_index = index_t'(frame - frame % ChunkSamples);
        item.chunk_first = index == 0 && frame % ChunkSamples == 0;
        item.chunk_last  = index == 223 && frame % ChunkSamples != 0;
      end else begin
        item.chunk_index = index_t'(frame + ChunkSamples * (index / ChunkChannels));
        item.chunk_first = index % ChunkChannels == 0;
        item.chunk_last  = index % ChunkChannels == ChunkChannels - 1;
      end
      chan_valid[s] = 1'b1;
      chan[s] = item;
      model.channel(s, frame, int'(scfg.log2n), index, re, im, flags);
    end
  endfunction

  // Drive one flit per link from the plan
  function automatic void drive_links();
    ring_packet packet;
    for (int link = 0; link < 2; link++) begin
      link_in[link] = '0;
      if (sending[link] == null && plan[link].size() > 0 && plan[link][0].start <= count) begin
        sending[link] = plan[link].pop_front();
        packet = sending[link].packet;
        send_flits[link].delete();
        send_flits[link].push_back(packet.header(1));
        if (packet.kind != 1) begin
          for (int r = 0; r < ChunkRows; r++) send_flits[link].push_back(packet.payload(r));
        end
        if (sending[link].crc_bad) begin
          int                   flit = sending[link].bad_flit % send_flits[link].size();
          logic [FlitWidth-1:0] word = send_flits[link][flit];
          word[flit==0?40 : 77]  = ~word[flit==0?40 : 77];
          send_flits[link][flit] = word;
        end
        send_index[link] = 0;
      end
      if (sending[link] != null) begin
        link_in[link].valid = 1'b1;
        link_in[link].sop   = send_index[link] == 0;
        link_in[link].data  = send_flits[link][send_index[link]];
        send_index[link]++;
        if (send_index[link] == send_flits[link].size()) begin
          sending[link].landing = cycle_index + ArrivalCycles;
          landing.push_back(sending[link]);
          sending[link] = null;
        end
      end
    end

    // Hand the model the packets whose check is in this cycle
    while (landing.size() > 0 && landing[0].landing <= cycle_index) begin
      injection item = landing.pop_front();
      if (item.probe) probe_offsets.push_back(count - item.probe_deadline);
      model.receive(item.link, item.packet, item.crc_bad, count, item.may_overflow,
                    item.overflow_generates);
    end
  endfunction

  // Compare one finished packet with the head of its flow's queue
  function automatic void check_packet(bit tail, int engine, ring_packet seen);
    expectation item;
    string      diff;
    int         flow;
    if (seen.beam >= NumBeams || seen.stream >= Streams) begin
      report($sformatf(
             "%s %0d: packet of unknown flow %s", tail ? "tail" : "link", engine, seen.name()));
      return;
    end
    flow = seen.beam * Streams + seen.stream;
    if (tail) begin
      if (model.tail_expect[engine][flow].size() == 0) begin
        report($sformatf("tail %0d: unexpected %s", engine, seen.name()));
        return;
      end
      item = model.tail_expect[engine][flow].pop_front();
    end else begin
      if (model.link_expect[engine][flow].size() == 0) begin
        report($sformatf("link %0d: unexpected %s", engine, seen.name()));
        return;
      end
      item = model.link_expect[engine][flow].pop_front();
    end
    diff = item.main.differs(seen);
    if (diff != "" && item.alt != null && item.alt.differs(seen) == "") begin
      model.flits[engine] -= item.main.flit_count() - item.alt.flit_count();
      model.overflow_taken[engine]++;
      model.drops[1-engine][DropOverflow]++;
      if (item.alt_action == ActSkip) model.skips[engine]++;
      else model.generated[engine]++;
      return;
    end
    if (diff != "") begin
      report($sformatf(
             "%s %0d: %s: %s (seen %s)",
             tail ? "tail" : "link",
             engine,
             item.main.name(),
             diff,
             seen.name()
             ));
      return;
    end
    if (item.action == ActGenerate && count - item.earliest > generate_lag)
      generate_lag = count - item.earliest;
    if (count < item.earliest) begin
      report($sformatf(
             "%s %0d: %s sent at %0d, before %0d",
             tail ? "tail" : "link",
             engine,
             seen.name(),
             count,
             item.earliest
             ));
    end
  endfunction

  // Give the expected RAM group 9 address of a word of one queue RAM: the
  // RAM in bits 19:16 (0 receive queue, 1 staging buffer, 2 transmit queue)
  // and the word below, with the output link of the engine as the instance
  function automatic int queue_word(int engine, int ram, int word);
    return (engine << 20) | (ram << 16) | word;
  endfunction

  // Expect the queue errors of a packet as it starts on a link or the tail
  // output. A received packet that finds the receive queue empty takes data
  // slot 0, the staging banks are taken in turn from bank 0 after reset, and
  // a transmit queue word is the flit's position on the link since reset.
  // The data packets of an engine are counted in the order they start. A
  // link packet leaves once it is whole, so a tail packet decided after it
  // can start first, and the count is then not the order of the banks.
  function automatic void expect_queue_errors(int engine, bit on_link, ring_packet seen,
                                              int position);
    longint key = (seen.ts * NumBeams + seen.beam) * 8 + seen.stream;
    int     bank;
    if (on_link && model.transmit_lost.exists(key)) begin
      queue_want[2].push_back(queue_word(engine, 2, position % TxQueueFlits));
    end
    if (seen.kind == 1) return;
    bank = data_packets[engine] % 3;
    data_packets[engine]++;
    if (!on_link) tail_start[engine] = cycle_index;
    else if (cycle_index - tail_start[engine] < 2 * RingPacketFlits) bank_unsure[engine] = 1;
    if (model.stage_lost.exists(key) && bank_unsure[engine])
      report($sformatf(
             "engine %0d: staging errors of %s after a tail packet overtook a link packet",
             engine,
             seen.name()
             ));
    for (int row = 0; row < ChunkRows; row++) begin
      if (model.receive_lost.exists(key)) queue_want[0].push_back(queue_word(engine, 0, row));
      if (model.stage_lost.exists(key))
        queue_want[1].push_back(queue_word(engine, 1, ChunkRows * bank + row));
    end
  endfunction

  function automatic void record_queue_error();
    int ram = int'(ecc_queue.addr[19:16]);
    if (ram > 2) begin
      report($sformatf("queue double-bit error at address 0x%05x names no RAM", ecc_queue.addr));
      return;
    end
    queue_seen[ram].push_back((int'(ecc_queue.source) << 20) | int'(ecc_queue.addr));
  endfunction

  // Compare the queue errors of each RAM in the order they came
  function automatic void check_queue_errors();
    for (int ram = 0; ram < 3; ram++) begin
      if (queue_seen[ram].size() != queue_want[ram].size())
        report($sformatf(
               "queue RAM %0d: %0d double-bit events, expected %0d",
               ram,
               queue_seen[ram].size(),
               queue_want[ram].size()
               ));
      for (int k = 0; k < queue_seen[ram].size() && k < queue_want[ram].size(); k++) begin
        if (queue_seen[ram][k] != queue_want[ram][k]) begin
          report($sformatf(
                 "queue RAM %0d event %0d: instance %0d address 0x%05x, expected %0d 0x%05x",
                 ram,
                 k,
                 queue_seen[ram][k] >> 20,
                 queue_seen[ram][k] & 32'hFFFFF,
                 queue_want[ram][k] >> 20,
                 queue_want[ram][k] & 32'hFFFFF
                 ));
          break;
        end
      end
    end
  endfunction

  // Collect the ring outputs and the tail output, checking the link format
  function automatic void monitor();
    ring_flit_t flit;
    tail_flit_t tflit;
    beam_cfg_t  cfg;
    int         slots;
    for (int link = 0; link < 2; link++) begin
      flit = link_out[link];
      if (flit.valid) raw_flits[link]++;
      if (link_events[link].tx_flit) seen_tx_events[link]++;
      if (rx_packet[link] != null && !flit.valid) begin
        report($sformatf("link %0d: gap inside %s", link, rx_packet[link].name()));
        rx_packet[link] = null;
      end
      if (flit.valid && flit.sop) begin
        if (rx_packet[link] != null)
          report($sformatf("link %0d: %s cut short", link, rx_packet[link].name()));
        rx_packet[link] = new();
        rx_ded[link] = link == 0 && transmit_failed.exists(raw_flits[link] - 1);
        rx_packet[link].parse_header(rx_ded[link] ? transmit_failed[raw_flits[link]-1] : flit.data);
        rx_ded[link] |= model.transmit_lost.exists(
            packet_key(rx_packet[link].beam, rx_packet[link].stream, rx_packet[link].ts));
        rx_broken[link] = rx_ded[link] && rx_packet[link].kind == 1 && flit.data[479];
        rx_header[link] = flit.data;
        rx_crc[link] = crc_bits(32'hFFFF_FFFF, flit.data, 480);
        rx_row[link] = 0;
        expect_queue_errors(link, 1, rx_packet[link], raw_flits[link] - 1);
        if ({flit.data[479] && !rx_broken[link], flit.data[478:160]} != '0)
          report($sformatf("link %0d: reserved header bits set", link));
      end else if (flit.valid) begin
        if (rx_packet[link] == null) begin
          report($sformatf("link %0d: payload flit outside a packet", link));
        end else begin
          logic [FlitWidth-1:0] data;
          bit                   last;
          data = flit.data;
          last = rx_row[link] == ChunkRows - 1;
          if (link == 0 && transmit_failed.exists(raw_flits[link] - 1)) begin
            data = transmit_failed[raw_flits[link]-1];
            rx_ded[link] = 1;
          end
          if (rx_ded[link] && last && flit.data[511]) begin
            rx_broken[link] = 1;
            data[511] = 1'b0;
          end
          rx_packet[link].parse_payload(rx_row[link], data);
          rx_crc[link] = crc_bits(rx_crc[link], flit.data, FlitWidth);
          if ({flit.data[511] && !(rx_broken[link] && last), flit.data[510:504]} != '0)
            report($sformatf("link %0d: reserved payload bits set", link));
          rx_row[link]++;
        end
      end
      if (rx_packet[link] != null && rx_row[link] == rx_packet[link].flit_count() - 1) begin
        // A packet read from the transmit queue with a double-bit error must fail
        if ((~rx_crc[link] != rx_header[link][511:480]) != rx_ded[link]) begin
          report($sformatf("link %0d: %s has a %s CRC", link, rx_packet[link].name(),
                           rx_ded[link] ? "good" : "bad"));
        end
        if (rx_ded[link])
          broken_packets[packet_key(
              rx_packet[link].beam, rx_packet[link].stream, rx_packet[link].ts
          )] = rx_broken[link];
        seen_flits[link] += rx_packet[link].flit_count();
        check_packet(0, link, rx_packet[link]);
        rx_packet[link] = null;
      end

      tflit = tail_out[link];
      if (tail_packet[link] != null && !tflit.valid) begin
        report($sformatf("tail %0d: gap inside %s", link, tail_packet[link].name()));
        tail_packet[link] = null;
      end
      if (tflit.valid && tflit.sop) begin
        if (tail_packet[link] != null)
          report($sformatf("tail %0d: %s cut short", link, tail_packet[link].name()));
        tail_packet[link] = new();
        tail_packet[link].parse_header(tflit.data);
        tail_row[link] = 0;
        expect_queue_errors(link, 0, tail_packet[link], 0);
        if (tflit.data[TailRowLostBit])
          report($sformatf(
                 "tail %0d: %s header has the lost-row bit set", link, tail_packet[link].name()));
        if (tail_packet[link].beam < NumBeams) begin
          cfg = model.beam_at(tail_packet[link].beam, tail_packet[link].ts);
          if (tflit.fmt != cfg.out_fmt)
            report($sformatf("tail %0d: %s has the wrong format", link, tail_packet[link].name()));
        end
      end else if (tflit.valid) begin
        if (tail_packet[link] == null) begin
          report($sformatf("tail %0d: payload flit outside a packet", link));
        end else begin
          tail_packet[link].parse_payload(tail_row[link], tflit.data);
          tail_row[link]++;
        end
      end
      if (tail_packet[link] != null && tail_row[link] == tail_packet[link].flit_count() - 1) begin
        check_packet(1, link, tail_packet[link]);
        tail_packet[link] = null;
      end

      for (int cause = 0; cause < NumDropCauses; cause++) begin
        if (link_events[link].drop[cause]) seen_drops[link][cause]++;
      end
      if (link_events[link].skip_sent) seen_skips[link]++;
      if (link_events[link].generated) seen_generated[link]++;
    end
    for (int s = 0; s < Streams; s++) begin
      if (beam_events[s].blank) seen_blanks[s]++;
      if (beam_events[s].tag_miss) seen_tag_misses[s]++;
      if (beam_events[s].beam_sat) seen_saturations[s]++;
    end
    if (ecc_skew.ded) seen_ded++;
    if (ecc_skew.sec) begin
      int slot = int'(ecc_skew.addr % Rows) / ChunkRows;
      skew_sec_by_slot[slot] = skew_sec_by_slot.exists(slot) ? skew_sec_by_slot[slot] + 1 : 1;
    end
    if (ecc_queue.ded) begin
      seen_queue_ded++;
      record_queue_error();
    end
    slots = $countones(dut.g_engine[0].u_rx.u_front.used_q);
    if (dut.g_engine[0].u_engine.due_pass) due_catch_ups++;
    if (count >= hold_from && count < hold_to && dut.g_engine[0].u_engine.waiting_q[0][0] == '0)
      hold_gaps++;
    if (slots > most_slots) most_slots = slots;
    if (int'(dut.g_engine[0].u_rx.u_front.fill_q) > most_entries)
      most_entries = int'(dut.g_engine[0].u_rx.u_front.fill_q);
  endfunction

  // Advance one core cycle: sample at the falling edge, then drive
  task automatic cycle();
    @(negedge clk);
    if (rst_n) monitor();
    cycle_index++;
    time_base.slot = (cycle_index % SlotCycles) % 2 == 0;
    if (time_base.slot) count++;
    time_base.count = count_t'(count);
    if (!locked && count == LockCount + base && time_base.slot) begin
      locked = 1;
      model.lock(count);
    end

    // Relock for a stretch of counts, as software does with every stream stopped
    relock = 1'b0;
    if (locked && count == relock_at && time_base.slot) begin
      relock = 1'b1;
      locked = 0;
      model.relock();
    end
    if (!locked && count == relock_until && time_base.slot) begin
      locked = 1;
      model.lock(count);
    end
    time_base.locked = locked;
    inject = '0;
    foreach (inject_on[k]) begin
      if (count >= inject_on[k] && count < inject_off[k]) begin
        inject.enable = 1'b1;
        inject.group = inject_group;
        inject.double_bit = inject_double;
        inject.bit_a = 10'(inject_bit_a);
        inject.bit_b = 10'(inject_bit_b);
      end
    end
    fail_transmit_flit();
    if (locked && time_base.slot) model.step(count);
    drive_channels();
    drive_links();
    for (int b = 0; b < NumBeams; b++) beam_sw[b] = model.beams[b];
    for (int s = 0; s < Streams; s++) stream_sw[s] = model.streams[s];

    // Release the old banks at C + 8 Nmax as the control block does. The
    // model keeps them, because the settings of a unit are those of its count.
    for (int b = 0; b < NumBeams; b++) begin
      if (beam_sw[b].pending && count >= longint'(beam_sw[b].at) + 8 * Nmax) begin
        beam_sw[b].cur = beam_sw[b].next;
        beam_sw[b].pending = 1'b0;
      end
    end
    for (int s = 0; s < Streams; s++) begin
      if (stream_sw[s].pending && count >= longint'(stream_sw[s].at) + 8 * Nmax) begin
        stream_sw[s].cur = stream_sw[s].next;
        stream_sw[s].pending = 1'b0;
      end
    end
    ring_cfg.hop_limit = 8'(model.hop_limit);
  endtask

  // Invert the chosen code bits of a flit that the east transmit queue
  // writes at the next edge, and expect its error at the flit's position
  function automatic void fail_transmit_flit();
    ring_flit_t write;
    ring_packet header;
    if (transmit_faults.size() == 0 || !dut.g_engine[0].u_tx.write_en) return;
    write = dut.g_engine[0].u_tx.wr_i;
    if (write.sop) begin
      header = new();
      header.parse_header(write.data);
      transmit_key  = packet_key(header.beam, header.stream, header.ts);
      transmit_flit = 0;
    end else begin
      transmit_flit++;
    end
    foreach (transmit_faults[k]) begin
      if (transmit_faults[k].key == transmit_key && transmit_faults[k].flit == transmit_flit) begin
        inject.enable = 1'b1;
        inject.group = RamTxQueue;
        inject.double_bit = 1'b1;
        inject.bit_a = 10'(transmit_faults[k].bit_a);
        inject.bit_b = 10'(transmit_faults[k].bit_b);
        transmit_failed[transmit_written] = write.data;
        queue_want[2].push_back(queue_word(0, 2, transmit_written % TxQueueFlits));
      end
    end
    transmit_written++;
  endfunction

  // Start a test from reset with fresh settings
  task automatic begin_test();
    model = new();
    default_settings();
    foreach (plan[k]) plan[k].delete();
    foreach (sending[k]) sending[k] = null;
    landing.delete();
    foreach (frame_flags[s]) frame_flags[s].delete();
    foreach (rx_packet[k]) begin
      rx_packet[k]   = null;
      tail_packet[k] = null;
    end
    foreach (seen_drops[k, c]) seen_drops[k][c] = 0;
    foreach (seen_skips[k]) begin
      seen_skips[k] = 0;
      seen_generated[k] = 0;
      seen_flits[k] = 0;
      raw_flits[k] = 0;
      seen_tx_events[k] = 0;
    end
    foreach (seen_blanks[s]) begin
      seen_blanks[s] = 0;
      seen_tag_misses[s] = 0;
      seen_saturations[s] = 0;
    end
    seen_ded = 0;
    seen_queue_ded = 0;
    foreach (queue_seen[ram]) begin
      queue_seen[ram].delete();
      queue_want[ram].delete();
    end
    data_packets = '{0, 0};
    transmit_faults.delete();
    transmit_failed.delete();
    broken_packets.delete();
    transmit_written = 0;
    transmit_flit = 0;
    transmit_key = -1;
    rx_ded = '{0, 0};
    rx_broken = '{0, 0};
    tail_start = '{-1000, -1000};
    bank_unsure = '{0, 0};
    most_slots = 0;
    most_entries = 0;
    due_catch_ups = 0;
    generate_lag = 0;
    probe_offsets.delete();
    hold_from = 0;
    hold_to = 0;
    hold_gaps = 0;
    errors = 0;
    locked = 0;
    base = 0;
    count = LockCount - 200;
    inject_on.delete();
    inject_off.delete();
    inject_group = RamSkew;
    inject_bit_a = 3;
    inject_bit_b = 40;
    inject_double = 1'b1;
    skew_sec_by_slot.delete();
    time_base = '0;
    link_in = '0;
    chan_valid = '0;
    chan = '0;
    inject = '0;
    relock = 1'b0;
    relock_at = -1;
    relock_until = -1;
  endtask

  // Reset the node, wait for its RAM clear, then let time run
  task automatic run(string name, longint stop_count);
    int waited;
    $display("test %s: runs to count %0d", name, stop_count);

    // Hold reset low over several edges. The first test finds it already
    // low from time 1, and raising it here would let the first edges clock
    // random flop state with reset released.
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n  = 1'b1;
    waited = 0;
    while (!init_done && waited <= 200000) begin
      @(negedge clk);
      waited++;
    end
    if (init_done) begin
      cycle_index = 0;
      while (count < stop_count) cycle();
    end else begin
      report("init_done_o never rose");
    end
    finish_test(name);
  endtask

  // Packets due in the last Drain samples may still be on their way when the
  // test stops, so they are left out of the check and the counts
  task automatic finish_test(string name);
    expectation item;
    int         pending;
    int         open_generated[2];
    int         open_skips    [2];
    pending = 0;
    open_generated = '{0, 0};
    open_skips = '{0, 0};
    for (int e = 0; e < 2; e++) begin
      for (int f = 0; f < Flows; f++) begin
        while (model.link_expect[e][f].size() > 0) begin
          item = model.link_expect[e][f].pop_front();
          if (item.earliest >= count - Drain) begin
            pending++;
            model.flits[e] -= item.main.flit_count();
            if (item.action == ActGenerate) open_generated[e]++;
            if (item.action == ActSkip) open_skips[e]++;
          end else begin
            report($sformatf("link %0d: %s never came", e, item.main.name()));
          end
        end
        while (model.tail_expect[e][f].size() > 0) begin
          item = model.tail_expect[e][f].pop_front();
          if (item.earliest >= count - Drain) begin
            pending++;
            if (item.action == ActGenerate) open_generated[e]++;
            if (item.action == ActSkip) open_skips[e]++;
          end else begin
            report($sformatf("tail %0d: %s never came", e, item.main.name()));
          end
        end
      end
      for (int c = 0; c < NumDropCauses; c++) begin
        if (seen_drops[e][c] != model.drops[e][c]) begin
          report($sformatf(
                 "link %0d: %0d drops of cause %0d, expected %0d",
                 e,
                 seen_drops[e][c],
                 c,
                 model.drops[e][c]
                 ));
        end
      end
      if (seen_tx_events[e] != raw_flits[e]) begin
        report($sformatf(
               "link %0d: %0d flit events for %0d valid flits", e, seen_tx_events[e], raw_flits[e]
               ));
      end
      if (seen_flits[e] != model.flits[e]) begin
        report($sformatf("link %0d: %0d flits sent, expected %0d", e, seen_flits[e], model.flits[e]
               ));
      end
      // Units due at the end may be counted before their packet leaves
      if (seen_generated[e] < model.generated[e] - open_generated[e] ||
          seen_generated[e] > model.generated[e])
        report($sformatf(
               "link %0d: %0d generated, expected %0d to %0d",
               e,
               seen_generated[e],
               model.generated[e] - open_generated[e],
               model.generated[e]
               ));
      if (seen_skips[e] < model.skips[e] - open_skips[e] || seen_skips[e] > model.skips[e])
        report($sformatf(
               "link %0d: %0d skips sent, expected %0d to %0d",
               e,
               seen_skips[e],
               model.skips[e] - open_skips[e],
               model.skips[e]
               ));
    end
    for (int s = 0; s < Streams; s++) begin
      if (seen_blanks[s] != model.blanks[s])
        report($sformatf(
               "stream %0d: %0d blanked rows, expected %0d", s, seen_blanks[s], model.blanks[s]));
      if (seen_tag_misses[s] != model.tag_misses[s])
        report(
            $sformatf(
            "stream %0d: %0d tag misses, expected %0d", s, seen_tag_misses[s], model.tag_misses[s]
            ));
      if (seen_saturations[s] != model.saturations[s])
        report($sformatf(
               "stream %0d: %0d saturated rows, expected %0d",
               s,
               seen_saturations[s],
               model.saturations[s]
               ));
    end
    if ((seen_ded > 0) != (model.ded_reads > 0))
      report($sformatf(
             "%0d double-bit events seen, %0d blanked reads expected", seen_ded, model.ded_reads));
    if (queue_want[1].size() != model.stage_ded_rows)
      report($sformatf(
             "%0d staging double-bit events expected from the packets seen, %0d rows lost",
             queue_want[1].size(),
             model.stage_ded_rows
             ));
    check_queue_errors();
    $display(
        "  %0d flits east, %0d west, %0d tail units, %0d due at the end not waited for, %0d errors",
        seen_flits[0], seen_flits[1], model.tail_units[0] + model.tail_units[1], pending, errors);
    $display(
        "  generated packets left up to %0d samples after the model decided them, %0d queue double-bit events",
        generate_lag, seen_queue_ded);
    if (errors == 0) begin
      $display("TEST ring_%s PASS", name);
    end else begin
      $display("TEST ring_%s FAIL", name);
      failed_tests++;
    end
  endtask

  // Test cases

  // The set-up of every case is a method, so that Verilator compiles each
  // as a function of its own. Module functions called from the initial
  // block are all inlined into one coroutine, which the C++ compiler takes
  // many minutes over.
  class ring_cases;

    // Head, middle, tail and off in both directions, and a middle left alone
    function void setup_roles(int unit_count, int first_index = -1);
      set_beam(0, RoleHead, DirEast, 1600);
      set_beam(1, RoleMiddle, DirEast, 1600);
      set_beam(2, RoleTail, DirEast, 2600);
      set_beam(3, RoleOff, DirEast, 1600);
      set_beam(4, RoleHead, DirWest, 1600);
      set_beam(5, RoleMiddle, DirWest, 1600);
      set_beam(6, RoleTail, DirWest, 2600);
      set_beam(7, RoleOff, DirWest, 1600);
      set_beam(8, RoleMiddle, DirEast, 1600);
      for (int index = first_index; index < unit_count; index++) begin
        foreach (model.beams[b]) begin
          if (b == 1 || b == 5) send_unit(b, index, 300);
          if (b == 2 || b == 6) send_unit(b, index, 300 + 4 * Spacing);
          if (b == 3 || b == 7) send_unit(b, index, 300 + 8 * Spacing);
        end
      end
    endfunction

    function longint test_roles();
      setup_roles(8);
      return ready_at(8) + 4000;
    endfunction

    function longint test_crc();
      setup_roles(8);
      corrupt(1, 0, unit_at(2), 5);
      corrupt(1, 1, unit_at(3), 0);
      corrupt(2, 2, unit_at(4), 32);
      corrupt(3, 0, unit_at(2), 1);
      corrupt(5, 3, unit_at(5), 17);
      return ready_at(8) + 4000;
    endfunction

    function longint test_late_early();
      setup_roles(6);
      send(1, ready_at(2) + 2300, upstream(1, 0, unit_at(2)));
      send(1, ready_at(6) + 2300, upstream(1, 1, unit_at(6)));
      send(1, ready_at(2) - 800, upstream(1, 2, unit_at(2)));
      send(1, ready_at(4) - 400, upstream(2, 3, unit_at(4)));
      return ready_at(7) + 4000;
    endfunction

    function longint test_mismatch();
      ring_packet packet;
      setup_roles(6);
      packet = upstream(1, 0, unit_at(6));
      packet.beam_epoch++;
      send(1, ready_at(6) + 300, packet);
      packet = upstream(1, 1, unit_at(6));
      packet.stream_epoch++;
      send(1, ready_at(6) + 300, packet);
      packet = upstream(1, 2, unit_at(6));
      packet.log2n = 9;
      send(1, ready_at(6) + 300, packet);
      packet = upstream(1, 3, unit_at(6));
      packet.chunk ^= 1;
      send(1, ready_at(6) + 300, packet);
      packet = upstream(2, 0, unit_at(6));
      packet.beam_epoch += 2;
      send(1, ready_at(6) + 300, packet);
      send(1, ready_at(3) + 400, upstream(0, 1, unit_at(3)));
      send(1, ready_at(3) + 400, upstream(5, 2, unit_at(3)));
      send(0, ready_at(3) + 400, upstream(4, 3, unit_at(3)));
      packet = upstream(1, 1, unit_at(3));
      packet.beam = 12;
      send(1, ready_at(3) + 400, packet);
      packet = upstream(1, 2, unit_at(3));
      packet.ts += 16;
      send(1, ready_at(3) + 400, packet);
      send_unit(1, 7, 300, 2 * Spacing);
      send_unit(2, 7, 300 + 8 * Spacing);
      return ready_at(8) + 4000;
    endfunction

    function longint test_hop_limit();
      ring_packet packet;
      model.hop_limit = 4;
      setup_roles(6);
      packet = upstream(3, 0, unit_at(6));
      packet.hops = 3;
      send(1, ready_at(6) + 300, packet);
      packet = upstream(3, 1, unit_at(6));
      packet.hops = 4;
      send(1, ready_at(6) + 300, packet);
      packet = upstream(1, 0, unit_at(6));
      packet.hops = 4;
      send(1, ready_at(6) + 300, packet);
      packet = upstream(2, 1, unit_at(6));
      packet.hops = 5;
      send(1, ready_at(6) + 300, packet);
      send_unit(1, 7, 300, 2 * Spacing);
      send_unit(2, 7, 300 + 8 * Spacing);
      return ready_at(8) + 4000;
    endfunction

    // Units lost upstream, then a later packet, and skip packets from upstream
    function longint test_lost_units();
      set_beam(1, RoleMiddle, DirEast, 3000);
      set_beam(2, RoleTail, DirEast, 3500);
      for (int index = -1; index < 8; index++) begin
        for (int s = 0; s < Streams; s++) begin
          if (!(s == 0 && index >= 1 && index <= 3) && !(s == 2 && index == 2))
            send(1, ready_at(index) + 300 + Spacing * s, upstream(1, s, unit_at(index)));
          if (!(s == 1 && index >= 1 && index <= 2) && !(s == 3 && index == 2))
            send(1, ready_at(index) + 300 + Spacing * (s + 4), upstream(2, s, unit_at(index)));
        end
        if (index == 2) begin
          send(1, ready_at(index) + 300 + Spacing * 2, upstream_skip(1, 2, unit_at(index)));
          send(1, ready_at(index) + 300 + Spacing * 7, upstream_skip(2, 3, unit_at(index)));
        end
      end
      return ready_at(8) + 5000;
    endfunction

    function longint test_unit_outage();
      set_beam(0, RoleHead, DirEast, 1600);
      set_beam(1, RoleMiddle, DirEast, 3000);
      set_beam(2, RoleTail, DirEast, 3500);
      set_beam(3, RoleOff, DirEast, 1600);
      for (int index = -1; index < 9; index++) begin
        if (index >= 2 && index <= 4) continue;
        send_unit(1, index, 300, index == 5 ? 0 : 45);
        send_unit(2, index, 300 + 4 * 45, index == 5 ? 0 : 45);
        send_unit(3, index, 300 + 8 * 45, index == 5 ? 0 : 45);
      end
      return ready_at(9) + 5000;
    endfunction

    function longint test_stopped_stream();
      setup_roles(8);
      model.streams[1].pending = 1'b1;
      model.streams[1].at = count_t'(unit_at(4));
      model.streams[1].next.enable = 1'b0;
      frame_flags[3][unit_at(4)] = 1;
      return ready_at(8) + 4000;
    endfunction

    // Double-bit errors in rows 5 to 9 of one unit, with CRC errors around them
    function longint test_skew_ded();
      setup_roles(7);
      inject_window(unit_at(3) + 16 * 5 + 8 + ChanLatency, unit_at(3) + 16 * 10 + 8 + ChanLatency);
      for (int s = 0; s < Streams; s++) begin
        for (int row = 5; row < 10; row++) model.corrupt_row(s, unit_at(3), row);
      end
      corrupt(1, 0, unit_at(3), 9);
      corrupt(2, 1, unit_at(3), 0);
      corrupt(1, 2, unit_at(4), 20);
      return ready_at(7) + 4000;
    endfunction

    // Upstream sums near the limits in I (upward) and Q (downward) for
    // units 2 and 3 of a middle flow, unit 4 of a tail flow and unit 3 of a
    // west middle flow
    function longint test_saturation();
      ring_packet packet;
      setup_roles(6);
      for (int link = 0; link < 2; link++) begin
        foreach (plan[link][k]) begin
          packet = plan[link][k].packet;
          if ((packet.beam == 1 && packet.stream == 2 &&
               (packet.ts == unit_at(2) || packet.ts == unit_at(3))) ||
              (packet.beam == 2 && packet.stream == 0 && packet.ts == unit_at(4)) ||
              (packet.beam == 5 && packet.stream == 3 && packet.ts == unit_at(3)))
            packet.fill_near_limit(40);
        end
      end
      return ready_at(6) + 4000;
    endfunction

    // The time base locks at count 2,148, before unit 0 is ready, so every
    // flow starts at unit 0
    function longint test_low_count();
      move_time(-FirstUnit);
      setup_roles(8, 0);
      return ready_at(8) + 4000;
    endfunction

    // Packets that arrive before the time base locks. Those of members are
    // dropped as early, and one of a beam that is off is forwarded.
    function longint test_unlocked();
      setup_roles(4);
      send(1, LockCount - 150, upstream(1, 1, unit_at(-1)));
      send(1, LockCount - 150, upstream(3, 2, unit_at(-4)));
      send(0, LockCount - 150, upstream(6, 3, unit_at(-1)));
      return ready_at(4) + 4000;
    endfunction

    // Skip packets of a middle flow arrive one a sample from four counts
    // before the lock to three after it, while the engine captures T and
    // computes the first next of every flow. Their unit is not ready, so
    // each is dropped as early, and the unit's own packet arrives later and
    // is combined.
    function longint test_lock_instant();
      setup_roles(4);
      for (int k = 0; k < 8; k++)
        send(1, LockCount - 4 + k, upstream_skip(1, k % Streams, unit_at(-1)));
      return ready_at(4) + 4000;
    endfunction

    // The streams stop at unit 6, and once the stop is released the node
    // relocks between the packets of units 22 and 23. Skip packets of a
    // later unit arrive while the time base is unlocked and are dropped as
    // early. After the lock every flow starts at the first unit that is not
    // ready, so unit 23 is neither generated nor taken, and its packets are
    // late.
    function longint test_relock();
      setup_roles(26);
      for (int s = 0; s < Streams; s++) begin
        model.streams[s].pending = 1'b1;
        model.streams[s].at = count_t'(unit_at(6));
        model.streams[s].next.enable = 1'b0;
      end
      relock_at = ready_at(22) + 700;
      relock_until = ready_at(22) + 740;
      for (int s = 0; s < Streams; s++)
        send(1, relock_at + 5 + s, upstream_skip(1, s, unit_at(26)));
      return ready_at(26) + 4000;
    endfunction

    // As unlocked, for units that are ready by the count the time base
    // shows, as a count kept from before a relock can be. No unit is ready
    // before the lock, so these are dropped as early too.
    function longint test_unlocked_ready();
      setup_roles(4);
      send(1, LockCount - 150, upstream(1, 0, unit_at(-4)));
      send(0, LockCount - 150, upstream(6, 3, unit_at(-4)));
      return ready_at(4) + 4000;
    endfunction

    // As unlocked, for units whose late limit the count the time base shows
    // has passed. The first late check passes while unlocked, so the member
    // packet is dropped as early and that of a beam that is off is forwarded.
    // A packet at the hop limit is dropped for its hops.
    function longint test_unlocked_stale();
      ring_packet packet;
      setup_roles(4);
      send(1, LockCount - 150, upstream(1, 1, unit_at(-12)));
      send(1, LockCount - 150, upstream(3, 2, unit_at(-12)));
      packet = upstream(6, 3, unit_at(-12));
      packet.hops = HopLimitDefault;
      send(0, LockCount - 150, packet);
      return ready_at(4) + 4000;
    endfunction

    // Beams 0 to 3 stop sending after unit 1 and have a deadline of three
    // units, so sixteen units are generated each time a unit becomes ready
    // and fill the job queue. Beam 4 is off, so its unit falls due at the
    // same count, and skip packets of that unit arrive one to four counts
    // later. Each decision must pass the due unit before it forwards.
    function longint test_pass_due();
      for (int b = 0; b < 4; b++) set_beam(b, RoleMiddle, DirEast, 3 * ChunkSamples);
      for (int index = -1; index < 2; index++) begin
        for (int b = 0; b < 4; b++) send_unit(b, index, 300 + 4 * Spacing * b);
      end
      for (int index = 4; index < 9; index++) begin
        for (int s = 0; s < Streams; s++)
          send(1, ready_at(index) + 1 + s, upstream_skip(4, s, unit_at(index)));
      end
      return ready_at(9) + 3000;
    endfunction

    // Every flow of five beams loses units 2 to 21 upstream. The upstream
    // node then sends unit 22 of every flow back to back, and right behind
    // them the skip packets of units 23 to 25 of every flow at one per
    // cycle. Each unit 22 holds the head of the queue for a catch-up of 20
    // units, so the skip packets fill the header entries and some of unit 25
    // must be dropped. Unit 26 comes once the catch-ups are done, so a unit
    // 25 that was dropped is generated by the catch-up of unit 26.
    function longint test_rx_overflow();
      longint start;
      for (int b = 0; b < 5; b++) set_beam(b, RoleMiddle, DirEast, 12000);
      for (int index = -1; index < 2; index++) begin
        for (int b = 0; b < 5; b++) send_unit(b, index, 300 + 4 * Spacing * b);
      end
      start = ready_at(25) + 100;
      for (int b = 0; b < 5; b++) send_unit(b, 22, start - ready_at(22) + 4 * LinkSpacing * b,
                                            LinkSpacing);
      for (int index = 23; index <= 25; index++) begin
        for (int b = 0; b < 5; b++) begin
          for (int s = 0; s < Streams; s++) begin
            send(1, start + 20 * LinkSpacing + 1, upstream_skip(b, s, unit_at(index)), 0, 1,
                 index == 25, 1);
          end
        end
      end
      for (int index = 26; index < 31; index++) begin
        for (int b = 0; b < 5; b++) send_unit(b, index, 2600 + 4 * Spacing * b);
      end
      return ready_at(31) + 5000;
    endfunction

    // A packet completes close to the deadline of the unit before it, so the
    // scan and the receive path decide on one flow a few cycles apart. Skip
    // packets back to back give two decisions on one flow in two cycles.
    function longint test_deadline_race();
      longint start;
      set_beam(1, RoleMiddle, DirEast, 1600);
      set_beam(8, RoleMiddle, DirEast, 1600);
      set_beam(9, RoleMiddle, DirEast, 1600);
      for (int s = 0; s < Streams; s++) begin
        send(1, ready_at(-1) + 300, upstream(1, s, unit_at(-1)));
        send(1, ready_at(-1) + 300, upstream(8, s, unit_at(-1)));
      end
      for (int pair = 0; pair < 8; pair++) begin
        start = ready_at(2 * pair) + 1600 - 40 + 4 * pair;
        send(1, start, upstream(1, pair % Streams, unit_at(2 * pair + 1)));
        send(1, start, upstream(8, pair % Streams, unit_at(2 * pair + 1)));
        send(1, start, upstream(8, (pair + 1) % Streams, unit_at(2 * pair + 1)));
      end
      for (int index = -1; index < 16; index++) begin
        for (int s = 0; s < Streams; s++) begin
          if (s < 2 && index >= 1 && index <= 3) begin
            if (index == 3) begin
              for (int skipped = 1; skipped <= 3; skipped++)
              send(1, ready_at(3) + 300 + 200 * s, upstream_skip(9, s, unit_at(skipped)));
            end
          end else if (s < 2 && index == 5) begin
            send(1, ready_at(6) + 300 + 200 * s, upstream_skip(9, s, unit_at(5)));
            send(1, ready_at(6) + 300 + 200 * s, upstream(9, s, unit_at(6)));
          end else if (!(s < 2 && index == 6)) begin
            send(1, ready_at(index) + 300, upstream(9, s, unit_at(index)));
          end
        end
      end
      return ready_at(16) + 3000;
    endfunction

    // At the largest deadline every flow of five beams is generated at one
    // deadline, after four of them caught up 20 units, and no skew row may
    // be lost
    function longint test_deadline_burst();
      for (int b = 0; b < 5; b++) set_beam(b, RoleMiddle, DirEast, DeadlineLimit);
      send_unit(4, -1, 300);
      send_unit(4, 0, 300);
      for (int s = 0; s < Streams; s++) send(1, ready_at(21) + 60, upstream(4, s, unit_at(21)));
      return ready_at(24) + DeadlineLimit + 1000;
    endfunction

    // Five beams of four streams arrive back to back at the full link rate,
    // the load that the five-beam rule allows, and none may be dropped
    function longint test_link_rate_burst();
      for (int b = 0; b < 5; b++) set_beam(b, RoleMiddle, DirEast, 1600);
      for (int index = -1; index < 7; index++) begin
        for (int b = 0; b < 5; b++) send_unit(b, index, 300, 0);
      end
      return ready_at(7) + 4000;
    endfunction

    // Twelve flows fall due at the largest deadline while eight catch-ups, a
    // CRC failure and an early skip packet arrive just ahead of it. A packet
    // that arrives the limit of this build after its unit was ready is late,
    // so beams 2 and 3 send the first unit that is not yet late then. Each of
    // their flows generates unit 4 and sends skip packets for the units up to
    // it. The catch-ups take the job queue first, and no row of the late flows
    // may be overwritten before it is read.
    function longint test_deadline_crowd();
      longint start;
      for (int b = 0; b < 5; b++) set_beam(b, RoleMiddle, DirEast, DeadlineLimit);

      // Start every flow, then feed beams 2 and 3 up to unit 3
      send_unit(0, -1, 300 + 8 * Spacing);
      send_unit(1, -1, 300 + 12 * Spacing);
      send_unit(4, -1, 300 + 16 * Spacing);
      for (int index = -1; index < 4; index++) begin
        send_unit(2, index, 300);
        send_unit(3, index, 300 + 4 * Spacing);
      end

      // Send the catch-ups of beams 2 and 3 back to back, ending before unit 4 is due
      start = ready_at(4) + DeadlineLimit - 230;
      crowd_unit = 4 + int'((start - ready_at(4) - BuildLimit) / ChunkSamples) + 1;
      if (start < ready_at(crowd_unit) || start >= ready_at(crowd_unit) + BuildLimit)
        $fatal(1, "deadline_crowd: unit %0d is early or late at %0d", crowd_unit, start);
      for (int s = 0; s < Streams; s++) send(1, start, upstream(2, s, unit_at(crowd_unit)));
      send(1, start, upstream(0, 0, unit_at(4)), 1, 12);
      send(1, start, upstream_skip(1, 0, unit_at(34)));
      for (int s = 0; s < Streams; s++) send(1, start, upstream(3, s, unit_at(crowd_unit)));
      return ready_at(7) + DeadlineLimit + 1000;
    endfunction

    // Double-bit errors in every staging row of one tail unit. The tail
    // sends the rows as zeros with the lost-row bit set and leaves the header
    // flags alone, and nothing else writes a queue RAM while the injection is
    // on.
    function longint test_stage_ded();
      set_beam(2, RoleTail, DirEast, 1600);
      for (int s = 0; s < Streams; s++) model.lose_stage(2, s, unit_at(3));
      inject_group = RamTxQueue;
      inject_window(ready_at(3) + 1600 - 16, ready_at(3) + 1600 + 250);
      return ready_at(6) + 4000;
    endfunction

    // The roles case with units on both sides of 2^32, so that the upper
    // halves of the split subtracts and compares are not all zero. One early
    // packet arrives before 2^32 for the unit at 2^32.
    function longint test_high_count();
      move_time(HighOffset);
      setup_roles(8);
      send(1, ready_at(6) + 2300, upstream(1, 1, unit_at(6)));
      send(1, ready_at(5) - 800, upstream(1, 2, unit_at(5)));
      send(1, ready_at(4) - 3400, upstream(2, 3, unit_at(4)));
      return ready_at(8) + 4000;
    endfunction

    // Double-bit errors in the check bits of each queue RAM of the east
    // engine in turn, with nothing else writing RAM group 9 meanwhile: the
    // rows of one forwarded packet in the receive queue, the staging rows of
    // four tail units, and the header flits of six forwarded skip packets in
    // the transmit queue. The payloads stay intact, and the error capture
    // must name the RAM and the word.
    function longint test_queue_capture();
      set_beam(2, RoleTail, DirEast, 1600);
      inject_group = RamTxQueue;
      inject_bit_a = 0;
      inject_bit_b = 1;

      // Fill the receive queue while the tail is idle
      send(1, ready_at(1) + 300, upstream(3, 0, unit_at(1)));
      model.lose_receive(3, 0, unit_at(1));
      inject_window(ready_at(1) + 300, ready_at(1) + 324);

      // Send skip packets through the transmit queue
      for (int k = 0; k < 6; k++) begin
        send(1, ready_at(5) + 300 + 20 * k, upstream_skip(3, k % Streams, unit_at(k)));
        model.lose_transmit(3, k % Streams, unit_at(k));
      end
      inject_window(ready_at(5) + 290, ready_at(5) + 460);

      // Write the staging rows of the tail units
      for (int s = 0; s < Streams; s++) model.lose_stage(2, s, unit_at(3));
      inject_window(ready_at(3) + 1600 - 16, ready_at(3) + 1600 + 250);
      return ready_at(7) + 4000;
    endfunction

    // The heads of a node launch every stream of their beams at one count
    // while the upstream node sends the other beams of the direction back to
    // back at the link rate. Five beams in one direction is the load that
    // the specification allows, so no packet may be dropped. The arrivals
    // start 40 samples before the launch at the first unit and 8 samples
    // later at each further unit.
    function longint head_launch(int heads);
      for (int b = 0; b < 5; b++) begin
        if (b < heads) begin
          set_beam(b, RoleHead, DirEast, 1600);
          model.beams[b].cur.launch_delay = 16'd100;
          model.beams[b].next = model.beams[b].cur;
        end else begin
          set_beam(b, RoleMiddle, DirEast, 1600);
        end
      end
      for (int index = -1; index < 10; index++) begin
        for (int b = heads; b < 5; b++) begin
          for (int s = 0; s < Streams; s++) begin
            send(1, ready_at(index) + 60 + 8 * (index + 1), upstream(b, s, unit_at(index)));
          end
        end
      end
      return ready_at(10) + 4000;
    endfunction

    // Five beams in each direction leave the node at an arm's count C, and
    // stream 0 stops there. Every unit before C is generated at the largest
    // deadline of this Nmax, and the old banks are released at C + 8 Nmax,
    // so the last old unit must be decided before the release.
    function longint test_bank_release();
      longint at;
      at = unit_at(4);
      for (int b = 0; b < 5; b++) set_beam(b, RoleMiddle, DirEast, BuildLimit);
      for (int b = 5; b < 10; b++) set_beam(b, RoleMiddle, DirWest, BuildLimit);
      for (int b = 0; b < NumBeams; b++) begin
        model.beams[b].pending = 1'b1;
        model.beams[b].at = count_t'(at);
        if (b % 5 < 3) model.beams[b].next.role = RoleOff;
      end
      model.streams[0].pending = 1'b1;
      model.streams[0].at = count_t'(at);
      model.streams[0].next.enable = 1'b0;
      return at + 8 * Nmax + 3000;
    endfunction

    // Five beams in each direction at 1,024 points and the largest deadline
    // of this Nmax. The east input is down for 100 us, and its beams come
    // back one unit period apart, each with every stream back to back and
    // a catch-up of six or seven units, while the other east beams fall due.
    // No row may be blanked, and no generated unit may wait longer than the
    // bound of the pick order.
    function longint test_outage_due();
      int first;
      int resume;
      for (int s = 0; s < Streams; s++) begin
        model.streams[s].cur.log2n = log2n_t'(MaxLog2);
        model.streams[s].next = model.streams[s].cur;
      end
      for (int b = 0; b < 5; b++) set_beam(b, RoleMiddle, DirEast, BuildLimit);
      for (int b = 5; b < 10; b++) set_beam(b, RoleMiddle, DirWest, BuildLimit);

      // Keep the west input busy throughout
      for (int index = -1; index < 70; index++) begin
        for (int b = 5; b < 10; b++) send_unit(b, index, 300 + 4 * Spacing * (b - 5));
      end

      // Send the east beams up to unit 3, then nothing for 100 us (25,000 samples)
      first = 4 + 25000 / ChunkSamples;
      for (int index = -1; index < 4; index++) begin
        for (int b = 0; b < 5; b++) send_unit(b, index, 300 + 4 * Spacing * b);
      end
      for (int b = 0; b < 5; b++) begin
        resume = first + b;
        send_unit(b, resume, 420, 0);
        for (int index = resume + 1; index < 70; index++) send_unit(b, index, 300 + 4 * Spacing * b);
      end
      return ready_at(70) + 2000;
    endfunction

    // Beams 0 to 3 stop sending after unit 1, so sixteen units fall due at
    // each deadline and fill the job queue. Beam 4 falls due 10 samples
    // later and loses units 2 and 3, and skip packets of its unit 4 arrive
    // right after its deadline, while the full job queue holds the scan. The
    // scan leaves beam 4 to the waiting packets, so each packet's first pass
    // must generate unit 2, which was due at its arrival, and its next pass
    // unit 3 as the first of the catch-up.
    function longint test_late_catch_up();
      for (int b = 0; b < 5; b++) set_beam(b, RoleMiddle, DirEast, b == 4 ? 1610 : 1600);
      for (int index = -1; index < 8; index++) begin
        for (int b = 0; b < 5; b++) begin
          if (index < 2 || (b == 4 && index > 4)) send_unit(b, index, 300 + 4 * Spacing * b);
        end
      end
      for (int s = 0; s < Streams; s++) send(1, ready_at(2) + 1611, upstream_skip(4, s, unit_at(4)));
      return ready_at(8) + 3000;
    endfunction

    // As late_catch_up, with the local data of units 2 and 3 of streams 1
    // and 2 flagged, so that both generated units carry no contribution
    function longint test_late_catch_up_blank();
      for (int b = 0; b < 5; b++) set_beam(b, RoleMiddle, DirEast, b == 4 ? 1610 : 1600);
      for (int index = -1; index < 8; index++) begin
        for (int b = 0; b < 5; b++) begin
          if (index < 2 || (b == 4 && index > 4)) send_unit(b, index, 300 + 4 * Spacing * b);
        end
      end
      for (int s = 0; s < Streams; s++) send(1, ready_at(2) + 1611, upstream_skip(4, s, unit_at(4)));
      frame_flags[1][unit_at(2)] = 1;
      frame_flags[1][unit_at(3)] = 1;
      frame_flags[2][unit_at(2)] = 1;
      return ready_at(8) + 3000;
    endfunction

    // Beam 0 loses units 2 to 10 upstream. From 200 samples before the
    // deadline of unit 2 until well after that of unit 7, skip packets of
    // stream 0 arrive at the hop limit one in every two samples, faster than
    // the engine removes them, so the flow always has a packet waiting, and
    // every one is dropped before the flow check. Each unit must still be
    // generated within the wait bound.
    function longint test_hold_dropped();
      ring_packet packet;
      set_beam(0, RoleMiddle, DirEast, 1600);
      for (int index = -1; index < 14; index++) begin
        if (index < 2 || index >= 11) send_unit(0, index, 300);
      end
      for (longint at = ready_at(2) + 1400; at < ready_at(7) + 2000; at += 2) begin
        packet = upstream_skip(0, 0, unit_at(1));
        packet.hops = HopLimitDefault;
        send(1, at, packet);
      end
      hold_from = ready_at(2) + 1600;
      hold_to = ready_at(7) + 1600;
      return ready_at(14) + 3000;
    endfunction

    // Beam 1 leaves the direction at an arm's count C and beam 2 becomes a
    // head there. Late packets of the unit before C arrive after the release
    // of the old banks, and must be dropped as late, not forwarded or dropped
    // as a mismatch. Beam 3 is off, and its packets that arrive the build's
    // limit after ready are late too.
    function longint test_late_release();
      longint at;
      at = unit_at(4);
      set_beam(1, RoleMiddle, DirEast, 1600);
      set_beam(2, RoleMiddle, DirEast, 1600);
      set_beam(3, RoleOff, DirEast, 1600);
      model.beams[1].pending = 1'b1;
      model.beams[1].at = count_t'(at);
      model.beams[1].next.role = RoleOff;
      model.beams[2].pending = 1'b1;
      model.beams[2].at = count_t'(at);
      model.beams[2].next.role = RoleHead;
      for (int index = -1; index < 4; index++) begin
        send_unit(1, index, 300);
        send_unit(2, index, 300 + 4 * Spacing);
      end
      for (int s = 0; s < 2; s++) begin
        send(1, at + 8 * Nmax + 100 + Spacing * s, upstream(1, s, unit_at(3)));
        send(1, at + 8 * Nmax + 100 + Spacing * (s + 2), upstream(2, s, unit_at(3)));
      end
      send(1, ready_at(3) + BuildLimit + 100, upstream(1, 2, unit_at(3)));
      send(1, ready_at(0) + BuildLimit - 100, upstream(3, 0, unit_at(0)));
      send(1, ready_at(0) + BuildLimit + 100, upstream(3, 1, unit_at(0)));
      return at + 8 * Nmax + 3000;
    endfunction

    // Beams 0, 2, 3 and 4 stop sending after unit 1, so sixteen units fall
    // due at each deadline and fill the job queue. Stream 0 of beam 1 loses
    // units 3 to 5, and its unit 6 arrives just before the deadline of unit
    // 3, so its catch-up is in progress when skip packets of unit 5 of seven
    // other flows, which lost units 3 and 4, arrive one count apart from
    // three counts before that deadline to three counts after it. Each is
    // decided after the deadline, and the units it generates or skips must
    // follow from its arrival count.
    function longint test_deadline_instant();
      longint deadline;
      int     flow;
      bit     lost;
      int     others[4] = '{0, 2, 3, 4};
      set_beam(1, RoleMiddle, DirEast, 1600);
      set_beam(8, RoleMiddle, DirEast, 1600);
      foreach (others[k]) begin
        set_beam(others[k], RoleMiddle, DirEast, 1600);
        for (int index = -1; index < 2; index++) send_unit(others[k], index, 300 + 4 * Spacing * k);
      end
      deadline = ready_at(3) + 1600;
      for (int index = -1; index < 9; index++) begin
        for (int s = 0; s < Streams; s++) begin
          lost = s == 0 ? index >= 3 && index <= 6 : index >= 3 && index <= 5;
          if (!lost) send(1, ready_at(index) + 400 + Spacing * s, upstream(1, s, unit_at(index)));
          if (!(index >= 3 && index <= 5))
            send(1, ready_at(index) + 400 + Spacing * (s + 4), upstream(8, s, unit_at(index)));
        end
      end
      send(1, deadline - 60, upstream(1, 0, unit_at(6)));
      flow = 0;
      for (int b = 0; b < 2; b++) begin
        for (int s = 0; s < Streams; s++) begin
          if (b == 0 && s == 0) continue;
          send(1, deadline - 3 + flow, upstream_skip(b == 0 ? 1 : 8, s, unit_at(5)), 0, 1, 0, 0,
               deadline);
          flow++;
        end
      end
      return ready_at(9) + 3000;
    endfunction

    // Every flow of ten beams is a member of this direction at the largest
    // deadline of the default build. Beams 5 to 9 send skip packets of units
    // -1 and 0 and then nothing, so twenty units fall due at every deadline
    // from that of unit 1. Beams 0 to 4 send data at the link rate the
    // five-beam rule allows until about 1,500 samples after the deadline of
    // unit 1 and skip packets after that, so the row path falls behind at
    // the deadlines of units 1 to 3 and catches up after them. No skew row
    // may be overwritten before it is read.
    function longint test_deadline_wait();
      int last;
      last = 1 + (DeadlineLimit + 1203) / ChunkSamples;
      for (int b = 0; b < NumBeams; b++) set_beam(b, RoleMiddle, DirEast, DeadlineLimit);
      for (int index = -1; index < 1; index++) begin
        for (int b = 5; b < NumBeams; b++) begin
          for (int s = 0; s < Streams; s++)
            send(1, ready_at(index) + 100 + 4 * (4 * (b - 5) + s), upstream_skip(b, s, unit_at(index)));
        end
      end
      for (int index = -1; index < 42; index++) begin
        for (int b = 0; b < 5; b++) begin
          if (index <= last) begin
            send_unit(b, index, 300 + 100 * b, 25);
          end else begin
            for (int s = 0; s < Streams; s++)
              send(1, ready_at(index) + 100 + 4 * (4 * b + s), upstream_skip(b, s, unit_at(index)));
          end
        end
      end
      return ready_at(5) + DeadlineLimit + 2500;
    endfunction

    // As hold_dropped, but the skip packets name beam 12, which the build
    // does not have, so they belong to no flow and hold none. The engine
    // picks them one in every two samples, so one of them is always in the
    // pipeline, and the scan must still reach stream 0 of beam 0 and
    // generate each lost unit within the wait bound.
    function longint test_bad_flood();
      ring_packet packet;
      set_beam(0, RoleMiddle, DirEast, 1600);
      for (int index = -1; index < 14; index++) begin
        if (index < 2 || index >= 11) send_unit(0, index, 300);
      end
      for (longint at = ready_at(2) + 1400; at < ready_at(7) + 2000; at += 2) begin
        packet = upstream_skip(0, 0, unit_at(1));
        packet.beam = 12;
        send(1, at, packet);
      end
      return ready_at(14) + 3000;
    endfunction

    // Double-bit errors in the east transmit queue as it forwards the packets
    // of a beam the node is not in: data bits of a payload flit, check bits of
    // a last flit, and the kind bits of a data header and of a skip header.
    // Each such packet must leave whole with a CRC that fails, and the
    // packets whose CRC would still hold with the top reserved bit of their
    // last flit inverted.
    function longint test_transmit_ded();
      set_beam(3, RoleOff, DirEast, 1600);
      for (int index = -1; index < 8; index++)
        send(1, ready_at(index) + 300, upstream(3, 0, unit_at(index)));
      send(1, ready_at(5) + 600, upstream_skip(3, 1, unit_at(5)));
      fail_transmit(3, 0, unit_at(2), 7, 3, 5);
      fail_transmit(3, 0, unit_at(4), 32, 1, 2);
      fail_transmit(3, 0, unit_at(5), 0, 3, 5);
      fail_transmit(3, 1, unit_at(5), 0, 3, 5);
      return ready_at(8) + 4000;
    endfunction

    // Single-bit errors in the skew rows of a head's units before, during and
    // after a run of fill-flagged frames, as an ingest reset leaves them (the
    // fill flag of a frame spreads over the next seven). A flagged unit's
    // rows are never read, so only the units before and after it count
    // corrected errors.
    function longint test_skew_sec_fill();
      set_beam(0, RoleHead, DirEast, 1600);
      for (int s = 0; s < Streams; s++) begin
        longint length = longint'(1) << model.streams[s].cur.log2n;
        for (longint frame = unit_at(4); frame < unit_at(6); frame += length)
          frame_flags[s][frame] = 2;
      end
      inject_group  = RamSkew;
      inject_double = 1'b0;
      inject_bit_a  = 18;
      inject_window(unit_at(1) + ChanLatency + 32, unit_at(2) + ChanLatency - 32);
      inject_window(unit_at(4) + ChanLatency + 32, unit_at(6) + ChanLatency - 32);
      inject_window(unit_at(7) + ChanLatency + 32, unit_at(8) + ChanLatency - 32);
      return ready_at(9) + 3000;
    endfunction

    // Five beams each way at the largest deadline of this Nmax. The east
    // input is down for 100 us, and every east flow comes back within one
    // unit period at the link rate, each catching up every lost unit that
    // was not yet due. This is the longest catch-up of every flow at once
    // that the build allows, and no packet may be dropped.
    function longint test_outage_catch_up();
      int resume;
      for (int s = 0; s < Streams; s++) begin
        model.streams[s].cur.log2n = log2n_t'(MaxLog2);
        model.streams[s].next = model.streams[s].cur;
      end
      for (int b = 0; b < 5; b++) set_beam(b, RoleMiddle, DirEast, BuildLimit);
      for (int b = 5; b < 10; b++) set_beam(b, RoleMiddle, DirWest, BuildLimit);

      // Keep the west input busy throughout
      for (int index = -1; index < 90; index++) begin
        for (int b = 5; b < 10; b++) send_unit(b, index, 300 + 4 * Spacing * (b - 5));
      end

      // Send the east beams up to unit 3, then nothing for 100 us, then
      // every flow back to back
      resume = 4 + 25000 / ChunkSamples;
      for (int index = -1; index < 4; index++) begin
        for (int b = 0; b < 5; b++) send_unit(b, index, 300 + 4 * Spacing * b);
      end
      for (int index = resume; index < 90; index++) begin
        for (int b = 0; b < 5; b++) send_unit(b, index, 60 + 4 * LinkSpacing * b, LinkSpacing);
      end
      return ready_at(90) + 2000;
    endfunction

    function longint test_random_reset();
      set_beam(0, RoleHead, DirEast, 1600);
      return LockCount + 2000;
    endfunction

    // Set up one case and give the count it runs to
    function longint setup(int index);
      longint stop;
      case (index)
        0: stop = test_roles();
        1: stop = test_crc();
        2: stop = test_late_early();
        3: stop = test_mismatch();
        4: stop = test_hop_limit();
        5: stop = test_lost_units();
        6: stop = test_unit_outage();
        7: stop = test_stopped_stream();
        8: stop = test_skew_ded();
        9: stop = test_saturation();
        10: stop = test_rx_overflow();
        11: stop = test_deadline_race();
        12: stop = test_deadline_burst();
        13: stop = test_link_rate_burst();
        14: stop = test_deadline_crowd();
        15: stop = test_stage_ded();
        16: stop = test_high_count();
        17: stop = test_queue_capture();
        18: stop = head_launch(1);
        19: stop = head_launch(2);
        20: stop = head_launch(3);
        21: stop = head_launch(4);
        22: stop = test_bank_release();
        23: stop = test_outage_due();
        24: stop = test_late_catch_up();
        25: stop = test_hold_dropped();
        26: stop = test_transmit_ded();
        27: stop = test_skew_sec_fill();
        28: stop = test_late_release();
        29: stop = test_deadline_instant();
        30: stop = test_deadline_wait();
        31: stop = test_bad_flood();
        32: stop = test_outage_catch_up();
        33: stop = test_low_count();
        34: stop = test_unlocked();
        35: stop = test_pass_due();
        36: stop = test_late_catch_up_blank();
        37: stop = test_lock_instant();
        38: stop = test_unlocked_ready();
        39: stop = test_relock();
        40: stop = test_unlocked_stale();
        default: stop = test_random_reset();
      endcase
      return stop;
    endfunction
  endclass

  // Cases in the order they run, after the reset from random flop contents
  localparam int NumCases = 41;
  localparam string CaseNames[NumCases] = '{
      "roles",
      "crc",
      "late_early",
      "mismatch",
      "hop_limit",
      "lost_units",
      "unit_outage",
      "stopped_stream",
      "skew_ded",
      "saturation",
      "rx_overflow",
      "deadline_race",
      "deadline_burst",
      "link_rate_burst",
      "deadline_crowd",
      "stage_ded",
      "high_count",
      "queue_capture",
      "head_launch_one",
      "head_launch_two",
      "head_launch_three",
      "head_launch_four",
      "bank_release",
      "outage_due",
      "late_catch_up",
      "hold_dropped",
      "transmit_ded",
      "skew_sec_fill",
      "late_release",
      "deadline_instant",
      "deadline_wait",
      "bad_flood",
      "outage_catch_up",
      "low_count",
      "unlocked",
      "pass_due",
      "late_catch_up_blank",
      "lock_instant",
      "unlocked_ready",
      "relock",
      "unlocked_stale"
  };

  // Check that a case reached the condition it was written for
  function automatic void check_reached(int index);
    if (index >= 0 && CaseNames[index] == "rx_overflow") begin
      $display("  %0d packets dropped as receive queue full", model.overflow_taken[0]);
      if (model.overflow_taken[0] == 0) begin
        $display("  no receive queue overflow was reached");
        $display("TEST ring_rx_overflow_reached FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_rx_overflow_reached PASS");
      end
    end
    if (index >= 0 && CaseNames[index] == "queue_capture") begin
      if (queue_want[0].size() != ChunkRows || queue_want[1].size() != Streams * ChunkRows ||
          queue_want[2].size() != 6) begin
        $display("  %0d, %0d and %0d queue errors expected, not %0d, %0d and 6",
                 queue_want[0].size(), queue_want[1].size(), queue_want[2].size(), ChunkRows,
                 Streams * ChunkRows);
        $display("TEST ring_queue_capture_reached FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_queue_capture_reached PASS");
      end
    end
    if (index >= 0 && CaseNames[index].substr(0, 10) == "head_launch") begin
      $display("  at most %0d of %0d receive data slots in use", most_slots, dut.RxDepth);
    end
    if (index >= 0 && CaseNames[index] == "outage_due") begin
      // Allow 50 cycles from the job to the header and 33 for the packet to leave
      $display("  generated units left at most %0d samples after their deadline, bound %0d + 48",
               generate_lag, WaitBound);
      if (generate_lag > WaitBound + 48 || model.generated[0] == 0) begin
        $display("TEST ring_outage_due_bound FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_outage_due_bound PASS");
      end
    end
    if (index >= 0 && CaseNames[index] == "outage_catch_up") begin
      $display("  at most %0d of %0d receive data slots and %0d of %0d header entries in use",
               most_slots, dut.RxDepth, most_entries, dut.RxDepth);
      if (model.skips[0] == 0) begin
        $display("  no skip packet was sent, so no long catch-up was reached");
        $display("TEST ring_outage_catch_up_reached FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_outage_catch_up_reached PASS");
      end
    end
    if (index >= 0 && CaseNames[index] == "hold_dropped") begin
      $display("  generated units left at most %0d samples after their deadline, bound %0d + 48",
               generate_lag, WaitBound);
      $display("  the flow had no packet waiting in %0d cycles between the deadlines", hold_gaps);
      if (generate_lag > WaitBound + 48 || model.drops[1][DropHops] == 0 || hold_gaps != 0) begin
        $display("TEST ring_hold_dropped_bound FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_hold_dropped_bound PASS");
      end
    end
    if (index >= 0 && CaseNames[index] == "bad_flood") begin
      $display("  generated units left at most %0d samples after their deadline, bound %0d + 48",
               generate_lag, WaitBound);
      if (generate_lag > WaitBound + 48 || model.drops[1][DropMismatch] == 0) begin
        $display("TEST ring_bad_flood_bound FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_bad_flood_bound PASS");
      end
    end
    if (index >= 0 && CaseNames[index] == "deadline_instant") begin
      bit one_before;
      bit one_after;
      one_before = 0;
      one_after = 0;
      foreach (probe_offsets[k]) begin
        if (probe_offsets[k] == -1) one_before = 1;
        if (probe_offsets[k] == 1) one_after = 1;
      end
      $display("  skip packets arrived at %p counts from the deadline", probe_offsets);
      if (!one_before || !one_after) begin
        $display("TEST ring_deadline_instant_reached FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_deadline_instant_reached PASS");
      end
    end
    if (index >= 0 && CaseNames[index] == "deadline_wait") begin
      $display("  generated units left at most %0d samples after their deadline, bound %0d + 48",
               generate_lag, WaitBound);
      if (generate_lag < 1000) begin
        $display("TEST ring_deadline_wait_reached FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_deadline_wait_reached PASS");
      end
    end
    if (index >= 0 && CaseNames[index] == "deadline_crowd") begin
      int want_skips = 2 * Streams * (crowd_unit - 5);
      $display("  %0d catch-ups with %0d skip packets, %0d late, %0d early and %0d CRC drops",
               model.catch_ups[0], model.skips[0], model.drops[1][DropLate],
               model.drops[1][DropEarly], model.drops[1][DropCrc]);
      if (model.catch_ups[0] != 2 * Streams || model.skips[0] != want_skips ||
          model.drops[1][DropLate] != 0 || model.drops[1][DropEarly] != 1 ||
          model.drops[1][DropCrc] != 1) begin
        $display("  expected %0d catch-ups with %0d skip packets and one early and one CRC drop",
                 2 * Streams, want_skips);
        $display("TEST ring_deadline_crowd_reached FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_deadline_crowd_reached PASS");
      end
    end
    if (index >= 0 && (CaseNames[index].substr(0, 12) == "late_catch_up" ||
                       CaseNames[index] == "pass_due")) begin
      $display("  %0d passes of a received packet took a unit due at its arrival",
               due_catch_ups);
      if (due_catch_ups == 0) begin
        $display("TEST ring_%s_reached FAIL", CaseNames[index]);
        failed_tests++;
      end else begin
        $display("TEST ring_%s_reached PASS", CaseNames[index]);
      end
    end
    if (index >= 0 && CaseNames[index] == "skew_sec_fill") begin
      int counted[int];
      bit reached;
      reached = 1;
      foreach (counted[i]) counted.delete(i);
      for (int i = 0; i < 10; i++) begin
        int slot = int'((unit_at(i) / ChunkSamples) % (Rows / ChunkRows));
        counted[i] = skew_sec_by_slot.exists(slot) ? skew_sec_by_slot[slot] : 0;
        if (counted[i] != 0 || i inside {1, 4, 5, 7})
          $display("  unit %0d: %0d corrected skew errors", i, counted[i]);
        if ((i inside {1, 7}) != (counted[i] != 0)) reached = 0;
      end
      if (!reached) begin
        $display("TEST ring_skew_sec_fill_counts FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_skew_sec_fill_counts PASS");
      end
    end
    if (index >= 0 && CaseNames[index] == "transmit_ded") begin
      bit     want   [4] = '{0, 1, 1, 1};
      longint keys   [4];
      bit     reached;
      keys = '{
          packet_key(3, 0, unit_at(2)),
          packet_key(3, 0, unit_at(4)),
          packet_key(3, 0, unit_at(5)),
          packet_key(3, 1, unit_at(5))
      };
      reached = queue_want[2].size() == 4;
      foreach (keys[k]) begin
        if (!broken_packets.exists(keys[k])) begin
          $display("  failed packet %0d never left with a double-bit error", k);
          reached = 0;
        end else if (broken_packets[keys[k]] != want[k]) begin
          $display("  failed packet %0d: reserved bit %s, expected %s", k,
                   broken_packets[keys[k]] ? "inverted" : "kept", want[k] ? "inverted" : "kept");
          reached = 0;
        end
      end
      $display("  %0d transmit queue flits failed, %0d packets left with a failing CRC",
               queue_want[2].size(), broken_packets.size());
      if (!reached) begin
        $display("TEST ring_transmit_ded_reached FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_transmit_ded_reached PASS");
      end
    end
    if (index >= 0 && CaseNames[index] == "saturation") begin
      $display("  saturated rows by stream: %0d %0d %0d %0d", model.saturations[0],
               model.saturations[1], model.saturations[2], model.saturations[3]);
      if (model.saturations[0] == 0 || model.saturations[2] == 0 || model.saturations[3] == 0) begin
        $display("TEST ring_saturation_reached FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_saturation_reached PASS");
      end
    end
    if (index >= 0 && CaseNames[index] == "unlocked") begin
      if (model.drops[1][DropEarly] < 1 || model.drops[0][DropEarly] < 1) begin
        $display("  %0d and %0d early drops, not 1 and 1 of the packets before the lock",
                 model.drops[1][DropEarly], model.drops[0][DropEarly]);
        $display("TEST ring_unlocked_reached FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_unlocked_reached PASS");
      end
    end
    if (index >= 0 && CaseNames[index] == "unlocked_stale") begin
      if (LockCount - 150 < ready_at(-12) + BuildLimit || model.drops[1][DropEarly] < 1 ||
          model.drops[0][DropHops] < 1) begin
        $display("  %0d early drops east and %0d hop drops west, not 1 and 1 past the late limit",
                 model.drops[1][DropEarly], model.drops[0][DropHops]);
        $display("TEST ring_unlocked_stale_reached FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_unlocked_stale_reached PASS");
      end
    end
    if (index >= 0 && CaseNames[index] == "relock") begin
      if (model.drops[1][DropEarly] < Streams || model.drops[1][DropLate] == 0) begin
        $display("  %0d early and %0d late drops east, expected the %0d skip packets early and unit 23 late",
                 model.drops[1][DropEarly], model.drops[1][DropLate], Streams);
        $display("TEST ring_relock_reached FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_relock_reached PASS");
      end
    end
    if (index >= 0 && CaseNames[index] == "stage_ded") begin
      if (model.stage_ded_rows != Streams * ChunkRows) begin
        $display("  %0d staging rows expected lost, not %0d", model.stage_ded_rows,
                 Streams * ChunkRows);
        $display("TEST ring_stage_ded_reached FAIL");
        failed_tests++;
      end else begin
        $display("TEST ring_stage_ded_reached PASS");
      end
    end
  endfunction

  // Every case goes through one call of run, so that Verilator, which
  // inlines the cycle loop and its checks at every call, builds one copy
  initial begin
    int        first;
    int        last;
    longint    stop;
    string     name;
    ring_cases cases;

    // Pull the reset low before the first clock edge, so that no assertion
    // sees the random state of the flops
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    build_quarter();
    failed_tests = 0;
    count = 0;
    model = new();
    cases = new();
    begin_test();

    // Leave reset from random flop contents and run a little, alone, so
    // that an assertion stop there does not take the other cases with it
    first = 0;
    last  = NumCases - 1;
    if ($test$plusargs("reset_only")) begin
      first = -1;
      last  = -1;
    end

    for (int index = first; index <= last; index++) begin
      if (index >= 0 && !case_on(CaseNames[index])) continue;
      if (index >= 0) begin_test();
      stop = cases.setup(index);
      name = index < 0 ? "random_reset" : CaseNames[index];
      run(name, stop);
      check_reached(index);
    end

    if (first >= 0) begin
      case_check("ring");
      $display("ring unit test: %0d failed", failed_tests);
    end
    $finish;
  end

endmodule
