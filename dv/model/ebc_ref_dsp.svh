// Reference arithmetic and tables

class ebc_ref_dsp;
  static int quarter_wave[1024];
  static int twiddle_cos[8192];
  static int twiddle_sin[8192];
  static bit tables_ready = 1'b0;

  // Round half up and drop k bits
  static function longint rnd(longint value, int unsigned k);
    if (k == 0) return value;
    return (value + (64'sd1 <<< (k - 1))) >>> k;
  endfunction

  // Limit symmetrically to w bits
  static function longint sat(longint value, int unsigned w, output bit hit);
    longint limit;
    limit = (64'sd1 <<< (w - 1)) - 64'sd1;
    hit   = 1'b0;
    if (value > limit) begin
      hit = 1'b1;
      return limit;
    end
    if (value < -limit) begin
      hit = 1'b1;
      return -limit;
    end
    return value;
  endfunction

  // Round to nearest, half away from zero
  static function longint round_away(real value);
    if (value >= 0.0) return longint'($rtoi($floor(value + 0.5)));
    return -longint'($rtoi($floor(-value + 0.5)));
  endfunction

  static function int unsigned bitrev(int unsigned value, int unsigned bits);
    int unsigned result;
    result = 0;
    for (int unsigned i = 0; i < bits; i++) begin
      result = (result << 1) | ((value >> i) & 1);
    end
    return result;
  endfunction

  // Build the sine and twiddle tables once
  static function void build_tables();
    real two_pi;
    bit  hit;
    if (tables_ready) return;
    two_pi = 2.0 * 3.14159265358979323846;
    for (int i = 0; i < 1024; i++) begin
      quarter_wave[i] = int'(round_away(131071.0 * $sin(two_pi * (real'(i) + 0.5) / 4096.0)));
    end
    for (int e = 0; e < 8192; e++) begin
      twiddle_cos[e] = int'(sat(round_away(131072.0 * $cos(two_pi * real'(e) / 8192.0)), 18, hit));
      twiddle_sin[e] = int'(sat(round_away(131072.0 * $sin(two_pi * real'(e) / 8192.0)), 18, hit));
    end
    tables_ready = 1'b1;
  endfunction

  // Sine and cosine of a 12-bit rotator address
  static function void sincos(bit [11:0] address, output int sine, output int cosine);
    int unsigned i;
    i = int'(address[9:0]);
    build_tables();
    case (address[11:10])
      2'd0: begin
        sine   = quarter_wave[i];
        cosine = quarter_wave[1023-i];
      end
      2'd1: begin
        sine   = quarter_wave[1023-i];
        cosine = -quarter_wave[i];
      end
      2'd2: begin
        sine   = -quarter_wave[i];
        cosine = -quarter_wave[1023-i];
      end
      default: begin
        sine   = -quarter_wave[1023-i];
        cosine = quarter_wave[i];
      end
    endcase
  endfunction

  // Rotate a 16+16 sample by theta plus dither
  static function void rotate(int x_re, int x_im, bit [31:0] theta, bit [19:0] dither,
                              output int y_re, output int y_im);
    bit [31:0] angle;
    int sine;
    int cosine;
    bit hit;
    angle = theta + {12'd0, dither};
    sincos(angle[31:20], sine, cosine);
    y_re = int'(sat(rnd(longint'(x_re) * cosine - longint'(x_im) * sine, 17), 16, hit));
    y_im = int'(sat(rnd(longint'(x_re) * sine + longint'(x_im) * cosine, 17), 16, hit));
  endfunction

  static function bit [31:0] lfsr_next(bit [31:0] state);
    return {state[30:0], state[31] ^ state[21] ^ state[1] ^ state[0]};
  endfunction
endclass

// In-place radix-2^2 FFT with per-stage scaling and saturation
class ebc_ref_fft;
  int re[];
  int im[];
  bit overflow;

  function new();
    ebc_ref_dsp::build_tables();
  endfunction

  local function int clip(longint value);
    bit hit;
    longint result;
    result = ebc_ref_dsp::sat(value, 18, hit);
    if (hit) overflow = 1'b1;
    return int'(result);
  endfunction

  // Scale and saturate a butterfly output
  local function void bf(longint x_re, longint x_im, int unsigned shift, output int y_re,
                         output int y_im);
    y_re = clip(ebc_ref_dsp::rnd(x_re, shift));
    y_im = clip(ebc_ref_dsp::rnd(x_im, shift));
  endfunction

  // Multiply by exp(-j 2 pi e_in / size)
  local function void twiddle(int unsigned e_in, int unsigned size, inout int x_re, inout int x_im);
    int unsigned e;
    longint c;
    longint s;
    longint p_re;
    longint p_im;
    if (e_in == 0) return;
    e = e_in * (8192 / size);
    c = longint'(ebc_ref_dsp::twiddle_cos[e]);
    s = longint'(ebc_ref_dsp::twiddle_sin[e]);
    p_re = longint'(x_re) * c + longint'(x_im) * s;
    p_im = longint'(x_im) * c - longint'(x_re) * s;
    x_re = clip(ebc_ref_dsp::rnd(p_re, 17));
    x_im = clip(ebc_ref_dsp::rnd(p_im, 17));
  endfunction

  // Transform re/im of 2^m points, results left in bit-reversed order
  function void run(int unsigned m, bit [12:0] scale);
    int unsigned n;
    int unsigned span;
    int unsigned quarter;
    int unsigned shift1;
    int unsigned shift2;
    int t0_re, t0_im, t1_re, t1_im, t2_re, t2_im, t3_re, t3_im, r_re, r_im;
    int y_re, y_im;
    n = 1 << m;
    overflow = 1'b0;

    // Radix-2 first stage of an odd length
    if (m % 2 == 1) begin
      span   = n / 2;
      shift1 = int'(scale[13-m]);
      for (int unsigned j = 0; j < span; j++) begin
        bf(longint'(re[j]) + re[j+span], longint'(im[j]) + im[j+span], shift1, y_re, y_im);
        bf(longint'(re[j]) - re[j+span], longint'(im[j]) - im[j+span], shift1, r_re, r_im);
        re[j] = y_re;
        im[j] = y_im;
        twiddle(j, n, r_re, r_im);
        re[j+span] = r_re;
        im[j+span] = r_im;
      end
    end

    // Radix-2^2 stage pairs
    for (int lg = 2 * (int'(m) / 2); lg >= 2; lg -= 2) begin
      int unsigned size;
      size = 1 << lg;
      quarter = size / 4;
      shift1 = int'(scale[13-lg]);
      shift2 = int'(scale[14-lg]);
      for (int unsigned base = 0; base < n; base += size) begin
        for (int unsigned k = 0; k < quarter; k++) begin
          int unsigned i0, i1, i2, i3;
          i0 = base + k;
          i1 = i0 + quarter;
          i2 = i1 + quarter;
          i3 = i2 + quarter;
          bf(longint'(re[i0]) + re[i2], longint'(im[i0]) + im[i2], shift1, t0_re, t0_im);
          bf(longint'(re[i0]) - re[i2], longint'(im[i0]) - im[i2], shift1, t2_re, t2_im);
          bf(longint'(re[i1]) + re[i3], longint'(im[i1]) + im[i3], shift1, t1_re, t1_im);
          bf(longint'(re[i1]) - re[i3], longint'(im[i1]) - im[i3], shift1, t3_re, t3_im);

          // Multiply t3 by -j
          r_re = t3_im;
          r_im = -t3_re;

          bf(longint'(t0_re) + t1_re, longint'(t0_im) + t1_im, shift2, y_re, y_im);
          re[i0] = y_re;
          im[i0] = y_im;
          bf(longint'(t0_re) - t1_re, longint'(t0_im) - t1_im, shift2, y_re, y_im);
          twiddle(2 * k, size, y_re, y_im);
          re[i1] = y_re;
          im[i1] = y_im;
          bf(longint'(t2_re) + r_re, longint'(t2_im) + r_im, shift2, y_re, y_im);
          twiddle(k, size, y_re, y_im);
          re[i2] = y_re;
          im[i2] = y_im;
          bf(longint'(t2_re) - r_re, longint'(t2_im) - r_im, shift2, y_re, y_im);
          twiddle(3 * k, size, y_re, y_im);
          re[i3] = y_re;
          im[i3] = y_im;
        end
      end
    end
  endfunction
endclass

// Cubic delay and phase model by exact forward differencing
class ebc_ref_model_eval;
  logic signed [143:0] a0, a1, a2, a3;
  logic [112:0] b0;
  logic signed [119:0] b1, b2, b3;

  // Step record of the current step
  longint delay;
  longint delay_inc;
  bit [31:0] phase;
  bit [31:0] phase_inc;

  function void load(ebc_pkg::diff_t delay_diff[4], ebc_pkg::diff_t phase_diff[4]);
    a0 = {{96{delay_diff[0][47]}}, delay_diff[0]} <<< 78;
    a1 = {{96{delay_diff[1][47]}}, delay_diff[1]} <<< 62;
    a2 = {{96{delay_diff[2][47]}}, delay_diff[2]} <<< 30;
    a3 = {{96{delay_diff[3][47]}}, delay_diff[3]};
    b0 = {65'd0, phase_diff[0]} << 65;
    b1 = {{72{phase_diff[1][47]}}, phase_diff[1]} <<< 62;
    b2 = {{72{phase_diff[2][47]}}, phase_diff[2]} <<< 34;
    b3 = {{72{phase_diff[3][47]}}, phase_diff[3]};
    make_record();
  endfunction

  // Advance every sum from its old value
  function void step();
    a0 = a0 + a1;
    a1 = a1 + a2;
    a2 = a2 + a3;
    b0 = b0 + b1[112:0];
    b1 = b1 + b2;
    b2 = b2 + b3;
    make_record();
  endfunction

  local function void make_record();
    logic signed [143:0] shifted;
    logic signed [143:0] limit;
    limit   = (144'sd1 <<< 55) - 144'sd1;
    shifted = a0 >>> 77;
    if (shifted > limit) shifted = limit;
    if (shifted < -limit) shifted = -limit;
    delay = longint'(shifted[63:0]);
    shifted = a1 >>> 83;
    delay_inc = longint'({{16{shifted[47]}}, shifted[47:0]});
    phase = b0[112:81];
    phase_inc = b1[118:87];
  endfunction
endclass
