// Resampler reference model

// Expected outputs, written from the numeric specification
class resampler_model;
  resampler_case tc;
  bit     have_prev;
  longint prev_dint;
  longint jump_at;
  bit     jumped;
  int     checked;
  int     errors;
  int     jumps;
  int     clamps;
  int     clamp_high;
  int     clamp_low;
  int     slips_up;
  int     slips_down;
  int     zeroed;
  int     fill_flagged;
  int     fill_clear;
  int     first_dint;
  int     checked_before_restart;
  int     saturated_high;
  int     saturated_low;
  int     coef_lost;
  int     phases_seen[int];

  function new(resampler_case test_case);
    tc = test_case;
    checked = 0;
    restart();
    errors = 0;
    jumps = 0;
    clamps = 0;
    clamp_high = 0;
    clamp_low = 0;
    slips_up = 0;
    slips_down = 0;
    zeroed = 0;
    fill_flagged = 0;
    fill_clear = 0;
    first_dint = 0;
    saturated_high = 0;
    saturated_low = 0;
    coef_lost = 0;
  endfunction

  function void restart();
    checked_before_restart = checked;
    have_prev = 0;
    jumped = 0;
    jump_at = 0;
  endfunction

  function bit input_fill(longint t);
    return tc.filled[t-tc.first_count] || tc.corrupt[t-tc.first_count];
  endfunction

  // Interpolate one part, y = sat16(rnd(sum h[phase][i] x[m - 12 + i], 6))
  function int interpolate(int phase, longint m, bit imaginary);
    longint sum;
    longint x;
    longint t;
    sum = 0;
    for (int i = 0; i < 24; i++) begin
      t = m - 12 + longint'(i);
      if (tc.corrupt[t-tc.first_count]) x = 0;
      else if (imaginary) x = longint'(tc.sample_im[t-tc.first_count]);
      else x = longint'(tc.sample_re[t-tc.first_count]);
      sum += longint'(tc.coef[phase*24+i]) * x;
    end
    sum = (sum + 32) >>> 6;
    if (sum > 32767) begin
      saturated_high++;
      return 32767;
    end
    if (sum < -32767) begin
      saturated_low++;
      return -32767;
    end
    return int'(sum);
  endfunction

  function void report(string what, longint n);
    errors++;
    if (errors <= 10) begin
      $display("  %s: mismatch at output %0d: %s", tc.name, n, what);
    end
  endfunction

  function void check(longint n, ebc_pkg::smp16_t got, bit clamp_got, bit jump_got);
    longint step;
    longint delay;
    longint inc;
    longint d;
    longint dint;
    longint m;
    bit     clamped;
    bit     jump;
    bit     zero;
    bit     fill;
    bit     lost;
    int     phase;
    shortint want_re;
    shortint want_im;
    shortint got_re;
    shortint got_im;

    if (got.index != ebc_pkg::index_t'(n)) report($sformatf("index %0d", got.index), n);

    // Outputs of a stopped stream carry no events and no checked data
    if (n < tc.start) begin
      if (clamp_got || jump_got) report("event while stopped", n);
      return;
    end

    step = n & ~longint'(63);
    tc.record(step, delay, inc);
    d = tc.wrap56(delay + (n - step) * inc);
    dint = d >>> 40;
    clamped = 0;
    if (dint > 127) begin
      dint = 127;
      clamped = 1;
      clamp_high++;
    end else if (dint < -128) begin
      dint = -128;
      clamped = 1;
      clamp_low++;
    end
    if (clamped) clamps++;

    jump = 0;
    if (have_prev) begin
      if (dint - prev_dint > 1 || prev_dint - dint > 1) begin
        jump = 1;
        jumped = 1;
        jump_at = n;
        jumps++;
      end else if (dint == prev_dint + 1) begin
        slips_up++;
      end else if (dint == prev_dint - 1) begin
        slips_down++;
      end
    end else begin
      first_dint = int'(dint);
    end
    have_prev = 1;
    prev_dint = dint;

    zero = jumped && (n - jump_at) < 24;
    m = n - dint;
    phase = int'((d >>> 30) & 1023);
    if (!zero && tc.coef_unknown[phase]) begin
      report($sformatf("case reads phase %0d, whose taps are undefined after a repair", phase), n);
    end
    lost = tc.coef_ded[phase];
    fill = lost;
    for (longint i = -12; i <= 11; i++) fill |= input_fill(m + i);
    if (zero) begin
      fill = 0;
      want_re = 0;
      want_im = 0;
      zeroed++;
    end else if (lost) begin
      want_re = 0;
      want_im = 0;
      coef_lost++;
    end else begin
      want_re = shortint'(interpolate(phase, m, 0));
      want_im = shortint'(interpolate(phase, m, 1));
      phases_seen[phase] = 1;
    end
    if (!zero) begin
      if (fill) fill_flagged++;
      else fill_clear++;
    end

    checked++;
    got_re = got.data.re;
    got_im = got.data.im;
    if (got_re != want_re || got_im != want_im) begin
      report($sformatf("data (%0d, %0d), expected (%0d, %0d) at dint %0d, phase %0d", got_re,
                       got_im, want_re, want_im, dint, phase), n);
    end
    if (got.flags.delay != (zero || clamped)) report($sformatf("delay flag %0b", got.flags.delay), n);
    if (got.flags.fill != fill) report($sformatf("fill flag %0b", got.flags.fill), n);
    if (clamp_got != clamped) report($sformatf("clamp event %0b", clamp_got), n);
    if (jump_got != jump) report($sformatf("jump event %0b", jump_got), n);
  endfunction
endclass
