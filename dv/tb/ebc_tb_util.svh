// Generators and logging

function automatic longint unsigned mix64(longint unsigned value);
  longint unsigned z;
  z = value + 64'h9E37_79B9_7F4A_7C15;
  z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
  return z ^ (z >> 31);
endfunction

function automatic longint unsigned next_multiple(longint unsigned value, longint unsigned grid);
  return ((value + grid - 1) / grid) * grid;
endfunction

class ebc_tb_prng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed;
  endfunction

  function longint unsigned next64();
    state += 64'h9E37_79B9_7F4A_7C15;
    return mix64(state);
  endfunction

  function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return int'(next64() % longint'(limit));
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction
endclass

// Tone plus Gaussian noise per stream, a pure function of the count
class ebc_tb_signal;
  longint unsigned seed;

  // A run shifted by offset sees at count c + offset what an unshifted run sees at c
  longint unsigned offset = 0;
  int unsigned tone_step[4];
  real amplitude[4];
  real sigma[4];

  function new(longint unsigned seed);
    ebc_tb_prng prng;
    this.seed = seed;
    prng = new(seed ^ 64'h5151);
    for (int s = 0; s < 4; s++) begin
      tone_step[s] = 32'(prng.next64());
      amplitude[s] = 12.0 + 4.0 * s;
      sigma[s] = 10.0;
    end
  endfunction

  local function real gauss(longint unsigned bits);
    real total;
    total = 0.0;
    for (int i = 0; i < 4; i++) total += real'((bits >> (16 * i)) & 64'hFFFF) / 65536.0;
    return (total - 2.0) * 1.7320508;
  endfunction

  local function logic signed [7:0] clip8(real value);
    int rounded;
    rounded = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (rounded > 127) rounded = 127;
    if (rounded < -128) rounded = -128;
    return 8'(rounded);
  endfunction

  function ebc_pkg::cplx8_t sample (int unsigned stream, longint unsigned shifted);
    ebc_pkg::cplx8_t value;
    bit [31:0] turn;
    real angle;
    longint unsigned hash;
    longint unsigned count;
    count = shifted - offset;
    turn = 32'(longint'(tone_step[stream]) * count);
    angle = 6.283185307179586 * real'(turn) / 4294967296.0;
    hash = mix64(seed ^ (count << 2) ^ longint'(stream));
    value.re = clip8(amplitude[stream] * $cos(angle) + sigma[stream] * gauss(hash));
    value.im = clip8(amplitude[stream] * $sin(angle) + sigma[stream] * gauss(mix64(hash)));
    return value;
  endfunction

  function bit [63:0] beat(longint unsigned count, int unsigned num_streams);
    bit [63:0] data;
    data = '0;
    for (int s = 0; s < num_streams; s++) data[16*s+:16] = sample (s, count);
    return data;
  endfunction
endclass

// Failure log shared by the classes of one test
class ebc_tb_log;
  static int unsigned errors = 0;
  static int unsigned max_printed = 20;

  static function void error(string text);
    errors++;
    if (errors <= max_printed) $display("[%0t] ERROR %s", $time, text);
    else if (errors == max_printed + 1) $display("[%0t] ERROR further errors not printed", $time);
  endfunction

  static function void info(string text);
    $display("[%0t] %s", $time, text);
  endfunction
endclass

// A settings change that counts once its arm has landed
class ebc_tb_landing;
  ebc_pkg::stream_cfg_t old_cfg;
  ebc_pkg::stream_cfg_t new_cfg;
  ebc_ref_arm arm;
endclass

// Cover points of the test plan, read back from the coverage data file
class ebc_tb_coverage;
  int unsigned reason;
  bit cancel;
  int unsigned old_log2n;
  int unsigned new_log2n;
  bit length_changed;
  bit [1:0] enables;
  int unsigned packet_log2n;
  bit packet_c4;
  bit [4:0] packet_flags;
  bit core_domain;
  int unsigned impairment;
  int unsigned refused_table;
  bit crossing_up;
  int unsigned corner;
  int unsigned model_change;
  int unsigned playout;
  int unsigned lost_lock;

  // Arms accepted by the node, so that a change is counted only when its arm lands. A cancel,
  // a relock or a core reset before the landing takes the arm out of this mirror.
  ebc_ref_commit commit;
  ebc_tb_landing landings[$];

  covergroup arm_cg;
    result: coverpoint reason {bins code[] = {[0 : 10]};}
    kind: coverpoint cancel;
  endgroup

  // A pair of lengths counts only for a stream that runs on both sides of the landing with a
  // new length, so a start or a stop adds no pair
  covergroup change_cg;
    from_256: coverpoint new_log2n iff (length_changed && old_log2n == 8) {
      bins to_512 = {9};
      bins to_1k = {10};
      bins to_2k = {11};
      bins to_4k = {12};
      bins to_8k = {13};
    }
    from_512: coverpoint new_log2n iff (length_changed && old_log2n == 9) {
      bins to_256 = {8};
      bins to_1k = {10};
      bins to_2k = {11};
      bins to_4k = {12};
      bins to_8k = {13};
    }
    from_1k: coverpoint new_log2n iff (length_changed && old_log2n == 10) {
      bins to_256 = {8};
      bins to_512 = {9};
      bins to_2k = {11};
      bins to_4k = {12};
      bins to_8k = {13};
    }
    from_2k: coverpoint new_log2n iff (length_changed && old_log2n == 11) {
      bins to_256 = {8};
      bins to_512 = {9};
      bins to_1k = {10};
      bins to_4k = {12};
      bins to_8k = {13};
    }
    from_4k: coverpoint new_log2n iff (length_changed && old_log2n == 12) {
      bins to_256 = {8};
      bins to_512 = {9};
      bins to_1k = {10};
      bins to_2k = {11};
      bins to_8k = {13};
    }
    from_8k: coverpoint new_log2n iff (length_changed && old_log2n == 13) {
      bins to_256 = {8};
      bins to_512 = {9};
      bins to_1k = {10};
      bins to_2k = {11};
      bins to_4k = {12};
    }
    enable: coverpoint enables {bins start = {2'b01}; bins stop = {2'b10}; bins change = {2'b11};}
    segment: coverpoint model_change {bins continued = {1}; bins loaded = {2};}
  endgroup

  // Playout delay of every lock. Delays of 2 to 7 have no bin, because the tracker needs
  // 8 samples between a beat and the playout to decide it.
  covergroup ingest_cg;
    playout_delay: coverpoint playout {
      bins smallest = {8};
      bins low = {[9 : 15]};
      bins middle = {[16 : 31]};
      bins default_value = {32};
      bins high = {[33 : 47]};
      bins largest = {48};
    }
  endgroup

  // Loss of lock from runs of filled slots past the limit, as the counter compare predicts it
  covergroup lock_cg;
    loss_of_lock: coverpoint lost_lock {bins counted = {[1 : 1000000]};}
  endgroup

  covergroup packet_cg;
    length: coverpoint packet_log2n {bins length[] = {[8 : 13]};}
    format: coverpoint packet_c4;
    format_length: cross length, format;
    refill: coverpoint packet_flags[0];
    fill: coverpoint packet_flags[1];
    delay: coverpoint packet_flags[2];
    overflow: coverpoint packet_flags[3];
  endgroup

  covergroup reset_cg;
    domain: coverpoint core_domain;
  endgroup

  // Gap, latency step, held beat, random backpressure, long stall
  covergroup impairment_cg;
    kind: coverpoint impairment {bins kind[] = {[0 : 4]};}
  endgroup

  // Gain, resampler coefficients, prototype
  covergroup table_cg;
    refused: coverpoint refused_table {bins table_id[] = {0, 1, 2};}
  endgroup

  covergroup crossing_cg;
    direction: coverpoint crossing_up;
  endgroup

  // Crossing up, crossing down, gap inside a frame, arm in the past, drops under backpressure
  covergroup corner_cg;
    kind: coverpoint corner {bins kind[] = {[0 : 4]};}
  endgroup

  function new();
    arm_cg = new();
    change_cg = new();
    packet_cg = new();
    reset_cg = new();
    impairment_cg = new();
    table_cg = new();
    crossing_cg = new();
    corner_cg = new();
    ingest_cg = new();
    lock_cg = new();
  endfunction

  function void sample_arm(int unsigned code, bit is_cancel);
    reason = code;
    cancel = is_cancel;
    arm_cg.sample();
  endfunction

  // Hold an accepted change until its arm lands
  function void sample_change(ebc_pkg::stream_cfg_t old_cfg, ebc_pkg::stream_cfg_t new_cfg);
    ebc_tb_landing landing;
    if (commit == null || commit.arms.size() == 0) begin
      ebc_tb_log::error("change coverage: the accepted arm is not in the commit mirror");
      return;
    end
    landing = new();
    landing.old_cfg = old_cfg;
    landing.new_cfg = new_cfg;
    landing.arm = commit.arms[$];
    landings.push_back(landing);
  endfunction

  // Count the changes whose count the time base has passed, and drop those whose arm is gone
  function void step_landings(longint unsigned time_base);
    ebc_tb_landing waiting[$];
    foreach (landings[i]) begin
      bit held;
      held = 1'b0;
      foreach (commit.arms[j]) if (commit.arms[j] == landings[i].arm) held = 1'b1;
      if (!held) continue;
      if (time_base < landings[i].arm.count) begin
        waiting.push_back(landings[i]);
        continue;
      end
      old_log2n = landings[i].old_cfg.log2n;
      new_log2n = landings[i].new_cfg.log2n;
      enables = {landings[i].old_cfg.enable, landings[i].new_cfg.enable};
      length_changed = enables == 2'b11 && old_log2n != new_log2n;
      model_change = 0;
      if (landings[i].old_cfg.enable && landings[i].new_cfg.enable)
        model_change = landings[i].new_cfg.model_load ? 2 : 1;
      change_cg.sample();
    end
    landings = waiting;
  endfunction

  function void sample_playout(int unsigned value);
    playout = value;
    ingest_cg.sample();
  endfunction

  function void sample_loss_of_lock(longint unsigned runs);
    lost_lock = runs > 1000000 ? 1000000 : int'(runs);
    lock_cg.sample();
  endfunction

  function void sample_packet(ebc_ref_packet packet);
    packet_log2n = packet.log2n;
    packet_c4 = packet.fmt == 1;
    packet_flags = 5'(packet.flags);
    packet_cg.sample();
  endfunction

  function void sample_reset(bit core);
    core_domain = core;
    reset_cg.sample();
  endfunction

  function void sample_impairment(int unsigned kind);
    impairment = kind;
    impairment_cg.sample();
  endfunction

  function void sample_refused(int unsigned table_id);
    refused_table = table_id;
    table_cg.sample();
  endfunction

  function void sample_crossing(bit up);
    crossing_up = up;
    crossing_cg.sample();
    sample_corner(up ? 0 : 1);
  endfunction

  function void sample_corner(int unsigned kind);
    corner = kind;
    corner_cg.sample();
  endfunction
endclass

// Settings of one stream within the specification's ranges
class ebc_tb_rand_stream;
  int unsigned max_log2n = 10;

  // Fractional delays stay inside the loaded resampler phases, with a slow rate
  int unsigned first_phase = 0;
  int unsigned phase_span = 1024;
  int rate_limit = 65000;

  // Set by a subclass for a draw near an integer, which it constrains itself
  bit near_integer = 1'b0;
  rand bit [3:0] log2n;
  rand bit c4;
  rand bit dither;
  rand bit gain_bank;
  rand bit scale_all;
  rand int delay_whole;
  rand bit [9:0] delay_frac;
  rand int delay_rate;
  rand bit [47:0] phase_start;
  rand int phase_rate;
  rand bit [15:0] epoch;

  constraint c_length {log2n inside {[8 : max_log2n]};}
  constraint c_delay {
    delay_whole inside {[-120 : 119]};
    !near_integer -> delay_frac >= first_phase;
    !near_integer -> delay_frac < first_phase + phase_span;
  }

  // Units of 2^-24 samples per 64-sample step, inside the +-2^-8 of the first difference
  constraint c_rate {
    delay_rate >= -rate_limit;
    delay_rate <= rate_limit;
  }
  constraint c_phase {phase_rate inside {[-2000000 : 2000000]};}

  function ebc_pkg::stream_cfg_t cfg();
    ebc_pkg::stream_cfg_t value;
    value = '0;
    value.log2n = ebc_pkg::log2n_t'(log2n);
    value.out_fmt = c4 ? ebc_pkg::FmtC4 : ebc_pkg::FmtC8;
    value.dither = dither;
    value.model_load = 1'b1;
    value.gain_bank = gain_bank;
    value.epoch = epoch;
    if (scale_all) value.fft_scale = 13'h1FFF;
    else for (int unsigned k = 0; k + 4 < log2n; k++) value.fft_scale[13-log2n+k] = 1'b1;
    value.delay_diff[0] = ebc_pkg::diff_t'((longint'(delay_whole) <<< 39) +
                                           (longint'(delay_frac) <<< 29));
    value.delay_diff[1] = ebc_pkg::diff_t'(longint'(delay_rate) <<< 31);
    value.phase_diff[0] = phase_start;
    value.phase_diff[1] = ebc_pkg::diff_t'(longint'(phase_rate) <<< 20);
    return value;
  endfunction
endclass

// Gateway impairment: a gap, a latency step or a beat held through a core reset
class ebc_tb_rand_impairment;
  int unsigned max_latency = 12;
  rand int unsigned kind;
  rand int unsigned gap_offset;
  rand int unsigned gap_length;
  rand int unsigned latency;

  constraint c_kind {kind inside {[0 : 2]};}
  constraint c_gap {
    gap_offset inside {[0 : 1023]};
    gap_length inside {[1 : 300]};
  }
  constraint c_latency {latency inside {[1 : max_latency]};}
endclass

// Output backpressure, random low cycles and long stalls
class ebc_tb_rand_backpressure;
  rand int unsigned low_percent;
  rand int unsigned stall;
  rand int unsigned duration;

  constraint c_low {low_percent inside {[0 : 70]};}
  constraint c_stall {
    stall dist {
      0 := 1,
      [1 : 4000] := 1,
      [4001 : 30000] := 1
    };
  }
  constraint c_duration {duration inside {[2000 : 12000]};}
endclass

// One step of a random test
class ebc_tb_rand_action;
  typedef enum int {
    ActChange,
    ActPast,
    ActMisaligned,
    ActDuplicate,
    ActCancel,
    ActImpair,
    ActBackpressure,
    ActTable,
    ActIngestReset,
    ActCoreReset
  } action_e;

  rand action_e action;
  rand int unsigned stream;
  rand int unsigned other;
  rand int unsigned lead_frames;
  rand int unsigned wait_frames;
  rand int unsigned reset_cycles;
  int unsigned num_streams = 4;

  constraint c_action {
    action dist {
      ActChange := 6,
      ActPast := 1,
      ActMisaligned := 1,
      ActDuplicate := 1,
      ActCancel := 1,
      ActImpair := 2,
      ActBackpressure := 1,
      ActTable := 1,
      ActIngestReset := 1,
      ActCoreReset := 1
    };
  }
  constraint c_streams {
    stream < num_streams;
    other < num_streams;
    other != stream;
  }
  constraint c_frames {
    lead_frames inside {[1 : 6]};
    wait_frames inside {[1 : 4]};
    reset_cycles inside {[20 : 200]};
  }
endclass
