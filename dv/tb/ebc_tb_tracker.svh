// Input tracker feeding the reference model

class ebc_tb_tracker;
  ebc_tb_gateway gateway;
  ebc_ref_node model;
  string name;
  int unsigned num_streams;
  int unsigned playout = ebc_pkg::PlayoutDefault;

  // A beat later than playout - guard is taken, later than playout + guard is stale
  int unsigned guard = 8;

  // A head more than this many samples above T is dropped as out of window
  int unsigned lock_window = 64;

  // Lock as the node should see it
  bit locked;
  longint unsigned lock_count;
  longint unsigned lock_time;
  longint signed lock_lateness;
  int unsigned lock_packet;
  longint unsigned core_release_time;
  longint unsigned next_push;

  // Pushes wait at hold_from while an ingest reset is resolved
  bit hold;
  longint unsigned hold_from;
  int unsigned flush_generation = 0;
  longint unsigned flush_from = '1;

  longint unsigned ingest_period = 28;

  // Results
  longint unsigned pushed = 0;
  longint unsigned filled = 0;
  longint unsigned stale = 0;
  longint unsigned out_of_window = 0;
  longint unsigned fill_counts[$];
  int unsigned ambiguous = 0;

  function new(string name, ebc_tb_gateway gateway, int unsigned num_streams);
    this.name = name;
    this.gateway = gateway;
    this.num_streams = num_streams;
  endfunction

  // Start over after a core reset released at release_time
  function void restart(ebc_ref_node model, longint unsigned release_time);
    this.model = model;
    locked = 1'b0;
    core_release_time = release_time;
    hold = 1'b0;
    flush_from = '1;
    filled = 0;
    stale = 0;
    out_of_window = 0;
    pushed = 0;
    fill_counts.delete();
  endfunction

  local function void push(longint unsigned count, bit present, bit [63:0] data);
    ebc_pkg::cplx8_t samples[4];
    for (int s = 0; s < 4; s++) samples[s] = present && s < num_streams ? data[16*s+:16] : '0;
    model.push(count, present, samples);
    pushed++;
    if (!present) begin
      filled++;
      fill_counts.push_back(count);
    end
    next_push = count + 1;
  endfunction

  // Samples a beat arrived behind the schedule the node locked to
  function longint signed late(ebc_tb_beat beat);
    return beat.lateness - lock_lateness;
  endfunction

  local function bit flushed(ebc_tb_beat beat);
    return beat.ingest_generation < flush_generation && beat.count >= flush_from;
  endfunction

  function void step();
    ebc_tb_beat beat;
    longint signed early;

    // Find the lock packet
    while (!locked && gateway.accepted.size() > 0) begin
      beat = gateway.accepted.pop_front();
      if (beat.accept_time > core_release_time && beat.first && !beat.tainted) begin
        locked = 1'b1;
        lock_packet = beat.packet_id;
        lock_count = beat.count - playout;
        lock_time = beat.accept_time;
        lock_lateness = beat.lateness;
        next_push = lock_count;
        gateway.accepted.push_front(beat);
        ebc_tb_log::info($sformatf(
                         "%s: expecting lock to count %0d (packet at %0d, playout %0d)",
                         name,
                         lock_count,
                         beat.count,
                         playout
                         ));
      end
    end
    if (!locked || model == null) return;

    // Push every count that the time base has certainly passed
    forever begin
      if (hold && next_push >= hold_from) return;
      if (next_push + guard >= time_base_estimate()) return;
      if (gateway.accepted.size() == 0) begin
        if (gateway.lowest_future() > next_push) begin
          push(next_push, 1'b0, '0);
          continue;
        end
        return;
      end
      beat = gateway.accepted[0];
      if (beat.packet_id < lock_packet) begin
        void'(gateway.accepted.pop_front());
        continue;
      end
      if (beat.count < next_push) begin
        stale++;
        void'(gateway.accepted.pop_front());
        continue;
      end
      if (beat.count > next_push) begin
        push(next_push, 1'b0, '0);
        continue;
      end
      void'(gateway.accepted.pop_front());
      // Held packets are dropped whole, and an early beat reaches the head E to E + P above T
      early = -late(beat);
      if (flushed(beat) || beat.tainted) begin
        push(next_push, 1'b0, '0);
      end else if (early > longint'(lock_window + guard)) begin
        out_of_window++;
        push(next_push, 1'b0, '0);
      end else if (early + longint'(playout) >= longint'(lock_window - guard)) begin
        ambiguous++;
        ebc_tb_log::error($sformatf(
                          "%s: beat %0d arrived %0d samples early, too close to the window",
                          name,
                          beat.count,
                          early
                          ));
        push(next_push, 1'b0, '0);
      end else if (late(beat) <= longint'(playout) - longint'(guard)) begin
        push(next_push, 1'b1, beat.data);
      end else if (late(beat) >= longint'(playout + guard)) begin
        stale++;
        push(next_push, 1'b0, '0);
      end else begin
        ambiguous++;
        ebc_tb_log::error($sformatf(
                          "%s: beat %0d arrived %0d samples late, too close to the playout",
                          name,
                          beat.count,
                          beat.lateness
                          ));
        push(next_push, 1'b0, '0);
      end
    end
  endfunction

  // Time base from the lock, a few samples early because of the crossing
  function longint unsigned time_base_estimate();
    if (!locked) return 0;
    return lock_count + ($time - lock_time) / ingest_period;
  endfunction

  // Runs of consecutive filled counts longer than a limit, which each raise loss of lock
  function int unsigned long_fill_runs(int unsigned limit);
    int unsigned runs;
    int unsigned length;
    runs   = 0;
    length = 0;
    foreach (fill_counts[i]) begin
      if (i > 0 && fill_counts[i] == fill_counts[i-1] + 1) length++;
      else length = 1;
      if (length == limit + 1) runs++;
    end
    return runs;
  endfunction

  // Fills predicted for counts below a limit
  function longint unsigned fills_below(longint unsigned limit);
    longint unsigned total;
    total = 0;
    foreach (fill_counts[i]) if (fill_counts[i] < limit) total++;
    return total;
  endfunction
endclass
