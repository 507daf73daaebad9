// Gateway model

class ebc_tb_beat;
  longint unsigned count;
  bit [63:0] data;
  longint unsigned accept_time;
  longint signed lateness;
  int unsigned packet_id;
  bit first;
  bit tainted;
  int unsigned ingest_generation;
endclass

class ebc_tb_gateway;
  virtual ebc_tb_axis_in_if vif;
  ebc_tb_signal signal;
  ebc_tb_prng prng;
  string name;
  int unsigned num_streams;
  int unsigned packet_beats = 64;
  int unsigned late_allow = 2;

  // Count due in ingest cycle zero, and the extra path latency in cycles
  longint unsigned base;
  longint signed latency = 0;
  longint unsigned cycle = 0;

  // Counts in [skip_from, skip_until) are not sent
  longint unsigned skip_from = '1;
  longint unsigned skip_until = '1;

  // Beat on the bus
  bit presenting;
  longint unsigned current_count;
  bit current_first;

  // The node starts a packet at the first beat after a reset or a TLAST, whatever the gateway sent
  bit node_first = 1'b1;
  bit current_last;
  bit packet_tainted;

  // Packet state
  bit in_packet;
  bit closing;
  longint unsigned next_count;
  int unsigned packet_id = 0;
  int unsigned ingest_generation = 0;

  // Accepted beats for the input tracker, and acceptance times of chunk starts
  ebc_tb_beat accepted[$];
  longint unsigned stamp_time[longint unsigned];
  longint signed stamp_lateness[longint unsigned];
  int unsigned accepted_total = 0;
  int unsigned held_cycles = 0;
  int unsigned longest_hold = 0;
  longint unsigned held_total = 0;

  function new(string name, virtual ebc_tb_axis_in_if vif, ebc_tb_signal signal,
               longint unsigned seed, int unsigned num_streams, longint unsigned base);
    this.name = name;
    this.vif = vif;
    this.signal = signal;
    this.prng = new(seed);
    this.num_streams = num_streams;
    this.base = base;
    next_count = base + 1;
  endfunction

  function longint unsigned due();
    return base + cycle - longint'(latency);
  endfunction

  // Lowest count the gateway can still send
  function longint unsigned lowest_future();
    if (presenting) return current_count;
    return next_count;
  endfunction

  // Leave counts out from the next packet boundary on
  function void pause_at(longint unsigned count);
    skip_from  = count;
    skip_until = '1;
  endfunction

  function void resume_at(longint unsigned count);
    skip_until = count;
  endfunction

  function void skip(longint unsigned from, longint unsigned up_to);
    skip_from  = from;
    skip_until = up_to;
  endfunction

  local function void record();
    ebc_tb_beat beat;
    beat = new();
    beat.count = current_count;
    beat.data = vif.tdata;
    beat.accept_time = $time;
    beat.lateness = longint'(base + cycle - 1 - current_count);
    beat.packet_id = packet_id;
    beat.first = current_first || node_first;
    beat.tainted = packet_tainted;
    beat.ingest_generation = ingest_generation;
    accepted.push_back(beat);
    accepted_total++;
    if (current_count % ChunkSamples == 0) begin
      stamp_time[current_count] = $time;
      stamp_lateness[current_count] = beat.lateness;
    end
  endfunction

  local function void idle();
    presenting = 1'b0;
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
  endfunction

  local function void choose_next();
    longint unsigned now_due;
    bit first;
    bit last;
    now_due = due();

    if (!in_packet) begin
      if (next_count + late_allow < now_due) next_count = now_due;
      if (next_count >= skip_from && next_count < skip_until) begin
        if (now_due < skip_until) begin
          idle();
          return;
        end
        next_count = skip_until;
        if (next_count + late_allow < now_due) next_count = now_due;
      end
      if (next_count > now_due) begin
        idle();
        return;
      end
      in_packet = 1'b1;
      packet_id++;
      packet_tainted = 1'b0;
      first = 1'b1;
    end else begin
      if (next_count > now_due) begin
        idle();
        return;
      end
      first   = 1'b0;
      closing = next_count + late_allow < now_due;
    end

    last = closing || ((next_count + 1) % packet_beats == 0) || (next_count + 1 == skip_from);
    presenting = 1'b1;
    current_count = next_count;
    current_first = first;
    current_last = last;
    vif.tvalid <= 1'b1;
    vif.tdata  <= signal.beat(next_count, num_streams);
    vif.tuser  <= first || node_first ? next_count : prng.next64();
    vif.tlast  <= last;
    next_count++;
    if (last) begin
      in_packet = 1'b0;
      closing   = 1'b0;
    end
  endfunction

  task run();
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.tdata  <= '0;
    vif.tuser  <= '0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (presenting && vif.tready === 1'b1) begin
        record();
        node_first = current_last;
        presenting = 1'b0;
        if (held_cycles > longest_hold) longest_hold = held_cycles;
        held_cycles = 0;
      end
      if (presenting) begin
        if (current_first || node_first) packet_tainted = 1'b1;
        held_cycles++;
        held_total++;
        continue;
      end
      choose_next();
    end
  endtask
endclass
