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

  function ebc_pkg::cplx8_t sample(int unsigned stream, longint unsigned count);
    ebc_pkg::cplx8_t value;
    bit [31:0] turn;
    real angle;
    longint unsigned hash;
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
    for (int s = 0; s < num_streams; s++) data[16*s+:16] = sample(s, count);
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
