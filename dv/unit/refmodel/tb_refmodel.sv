// Reference model self-test

module tb_refmodel;
  import ebc_pkg::*;
  import ebc_ref_pkg::*;

  string dump_dir;
  int unsigned failures;
  int unsigned case_errors;

  localparam real TwoPi = 2.0 * 3.14159265358979323846;

  // Record one check and report its failure
  function automatic void check(bit condition, string message);
    if (!condition) begin
      case_errors++;
      if (case_errors <= 10) $display("  mismatch: %s", message);
    end
  endfunction

  function automatic void finish_case(string name);
    if (case_errors == 0) begin
      $display("TEST %s PASS", name);
    end else begin
      $display("TEST %s FAIL (%0d mismatches)", name, case_errors);
      failures++;
    end
    case_errors = 0;
  endfunction

  // Stream settings with a linear delay model and zero phase
  function automatic stream_cfg_t make_cfg(int unsigned log2n, bit c4, bit [15:0] epoch, real delay,
                                           real delay_per_sample);
    stream_cfg_t cfg;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.log2n = log2n_t'(log2n);
    cfg.out_fmt = c4 ? FmtC4 : FmtC8;
    cfg.model_load = 1'b1;
    cfg.fft_scale = '1;
    cfg.epoch = epoch;
    cfg.delay_diff[0] = diff_t'(longint'(delay * (2.0 ** 39)));
    cfg.delay_diff[1] = diff_t'(longint'(delay_per_sample * 64.0 * (2.0 ** 55)));
    return cfg;
  endfunction

  // Input sample that names its own count
  function automatic void count_samples(longint unsigned count, output cplx8_t samples[4]);
    for (int s = 0; s < 4; s++) begin
      samples[s].re = count[7:0];
      samples[s].im = count[15:8];
    end
  endfunction

  function automatic void unity_gains(ebc_ref_node node, int unsigned stream);
    for (int c = 0; c < 7168; c++) begin
      node.set_gain(stream, 0, c, 256, 0);
      node.set_gain(stream, 1, c, 256, 0);
    end
  endfunction

  // Centre tap only, so that every phase gives x[n - dint] * 2^8
  function automatic ebc_ref_node centre_tap_node(int unsigned streams, int unsigned max_log2n,
                                                  int unsigned node_id);
    ebc_ref_node node;
    node = new(streams, max_log2n, node_id);
    foreach (node.streams[s]) begin
      foreach (node.streams[s].resampler_coef[i]) node.streams[s].resampler_coef[i] = 0;
      for (int p = 0; p < ResamplerPhases; p++)
      node.streams[s].resampler_coef[p*ResamplerTaps+12] = 1 << 14;
    end
    return node;
  endfunction

  // Boxcar over the eight taps, unity gain
  function automatic void boxcar_prototype(ebc_ref_node node, int unsigned stream);
    for (int k = 0; k < 8; k++) begin
      for (int j = 0; j < 8192; j++) node.set_prototype(stream, k, j, 8192);
    end
  endfunction

  function automatic void push_counts(ebc_ref_node node, longint unsigned first,
                                      longint unsigned last, longint unsigned gap = 64'hFFFF_FFFF);
    cplx8_t samples[4];
    for (longint unsigned t = first; t <= last; t++) begin
      count_samples(t, samples);
      node.push(t, t != gap, samples);
    end
  endfunction

  // Compare FFT with numpy, results checked by the Python script
  task automatic dump_fft();
    ebc_ref_fft fft;
    int fd;
    int cases;
    fft = new();
    fd  = $fopen({dump_dir, "/fft_cases.txt"}, "w");
    if (fd == 0) begin
      $display("  cannot write %s/fft_cases.txt", dump_dir);
      return;
    end
    cases = 0;
    for (int m = 8; m <= 13; m++) begin
      for (int variant = 0; variant < 4; variant++) begin
        int unsigned n;
        bit [12:0] scale;
        int amplitude;
        n = 1 << m;
        fft.re = new[n];
        fft.im = new[n];
        case (variant)
          0: begin
            scale = '1;
            amplitude = 60000;
          end
          1: begin
            scale = 13'h1ffe;
            amplitude = 30000;
          end
          2: begin
            scale = '1;
            scale[12-m+1] = 1'b0;
            scale[12] = 1'b0;
            amplitude = 8000;
          end
          default: begin
            scale = '0;
            amplitude = 131071;
          end
        endcase
        for (int unsigned i = 0; i < n; i++) begin
          if (variant == 3) begin
            fft.re[i] = amplitude;
            fft.im[i] = -amplitude;
          end else begin
            fft.re[i] = $urandom_range(2 * amplitude) - amplitude;
            fft.im[i] = $urandom_range(2 * amplitude) - amplitude;
          end
        end
        $fdisplay(fd, "case %0d %0d", m, scale);
        for (int unsigned i = 0; i < n; i++) $fdisplay(fd, "%0d %0d", fft.re[i], fft.im[i]);
        fft.run(m, scale);
        $fdisplay(fd, "overflow %0d", fft.overflow);
        for (int unsigned k = 0; k < n; k++) begin
          int unsigned address;
          address = ebc_ref_dsp::bitrev(k, m);
          $fdisplay(fd, "%0d %0d", fft.re[address], fft.im[address]);
        end
        cases++;
      end
    end
    $fclose(fd);
    $display("  wrote %0d FFT cases", cases);
  endtask

  // Step records of the model evaluator, checked by the Python script
  task automatic dump_model();
    ebc_ref_model_eval model;
    diff_t delay_diff[4];
    diff_t phase_diff[4];
    int fd;
    fd = $fopen({dump_dir, "/model_cases.txt"}, "w");
    if (fd == 0) begin
      $display("  cannot write %s/model_cases.txt", dump_dir);
      return;
    end
    model = new();
    for (int segment = 0; segment < 3; segment++) begin
      case (segment)
        0: begin
          delay_diff = '{
              diff_t'(48'sh0A3_1234_5678),
              diff_t'(48'sh12_3456_789A),
              diff_t'(-48'sh3_4567_89AB),
              diff_t'(48'sh7654_3210)
          };
          phase_diff = '{
              diff_t'(48'h8123_4567_89AB),
              diff_t'(48'sh0123_4567_89AB),
              diff_t'(-48'sh45_6789_ABCD),
              diff_t'(48'sh1234_5678)
          };
        end
        1: begin
          delay_diff = '{
              diff_t'(-48'sh7FFF_FFFF_FFFF),
              diff_t'(48'sh7FFF_FFFF_FFFF),
              diff_t'(48'sh7FFF_FFFF_FFFF),
              diff_t'(48'sh7FFF_FFFF_FFFF)
          };
          phase_diff = '{
              diff_t'(48'hFFFF_FFFF_FFFF),
              diff_t'(48'sh7FFF_FFFF_FFFF),
              diff_t'(48'sh7FFF_FFFF_FFFF),
              diff_t'(48'sh7FFF_FFFF_FFFF)
          };
        end
        default: begin
          for (int i = 0; i < 4; i++) begin
            delay_diff[i] = diff_t'({$urandom(), $urandom()});
            phase_diff[i] = diff_t'({$urandom(), $urandom()});
          end
        end
      endcase
      $fdisplay(fd, "segment %0d %0d %0d %0d %0d %0d %0d %0d", delay_diff[0], delay_diff[1],
                delay_diff[2], delay_diff[3], phase_diff[0], phase_diff[1], phase_diff[2],
                phase_diff[3]);
      model.load(delay_diff, phase_diff);
      for (int k = 0; k <= 200000; k++) begin
        if (k < 50 || k % 997 == 0 || k == 200000) begin
          $fdisplay(fd, "%0d %0d %0d %0d %0d", k, model.delay, model.delay_inc, model.phase,
                    model.phase_inc);
        end
        model.step();
      end
    end
    $fclose(fd);
    $display("  wrote 3 model segments");
  endtask

  // Whole stream chain on random data, checked by the Python script
  task automatic dump_chain();
    ebc_ref_node node;
    stream_cfg_t cfg;
    longint unsigned start, last;
    cplx8_t samples[4];
    int fd;
    int packets;
    diff_t delay0, phase0, phase1;
    fd = $fopen({dump_dir, "/chain.txt"}, "w");
    if (fd == 0) begin
      $display("  cannot write %s/chain.txt", dump_dir);
      return;
    end
    node = new(2, 13, 0);
    start = 8192;
    last = start + 20 * 512 - 1 + ResamplerLatency;
    cfg = make_cfg(9, 1'b0, 16'h0030, 2.3, 0.0);
    cfg.dither = 1'b1;
    cfg.gain_bank = 1'b1;
    cfg.phase_diff[0] = diff_t'(48'h3456_789A_BCDE);
    cfg.phase_diff[1] = diff_t'(48'sh0012_3456_789A);
    // Copy packed struct elements out first, because Verilator prints them too wide
    delay0 = cfg.delay_diff[0];
    phase0 = cfg.phase_diff[0];
    phase1 = cfg.phase_diff[1];
    $fdisplay(fd, "config %0d %0d %0d %0d %0d %0d %0d", start, cfg.log2n, delay0, phase0, phase1,
              cfg.dither, cfg.fft_scale);
    for (int k = 0; k < 8; k++) begin
      for (int j = 0; j < 8192; j++) begin
        int value;
        value = $urandom_range(32767) - 16384;
        node.set_prototype(0, k, j, value);
        node.set_prototype(1, k, j, value);
        $fdisplay(fd, "p %0d %0d %0d", k, j, value);
      end
    end
    for (int c = 0; c < 7168; c++) begin
      int g_re, g_im;
      g_re = $urandom_range(32767) - 16384;
      g_im = $urandom_range(32767) - 16384;
      for (int s = 0; s < 2; s++) begin
        node.set_gain(s, 1, c, g_re, g_im);
        node.set_gain(s, 0, c, 1, 0);
      end
      if (c < 448) $fdisplay(fd, "g %0d %0d %0d", c, g_re, g_im);
    end
    for (int i = 0; i < ResamplerPhases * ResamplerTaps; i++) begin
      int value;
      value = $urandom_range(1400) - 700;
      if (i % ResamplerTaps == 12) value += 12000;
      node.streams[0].resampler_coef[i] = value;
      node.streams[1].resampler_coef[i] = value;
      $fdisplay(fd, "h %0d %0d", i, value);
    end
    node.start_stream(1, cfg, start);
    cfg.out_fmt = FmtC4;
    node.start_stream(0, cfg, start);
    for (longint unsigned t = 0; t <= last; t++) begin
      int re, im;
      for (int s = 1; s < 4; s++) samples[s] = cplx8_t'($urandom());
      samples[0] = samples[1];
      re = int'(samples[1].re);
      im = int'(samples[1].im);
      $fdisplay(fd, "x %0d %0d %0d", t, re, im);
      node.push(t, 1'b1, samples);
    end
    for (longint unsigned t = start; t < start + 20 * 512; t++) begin
      int unsigned slot;
      slot = int'(t % (8 * 8192));
      $fdisplay(fd, "r %0d %0d %0d", t, node.streams[1].history_re[slot],
                node.streams[1].history_im[slot]);
    end
    packets = 0;
    for (int s = 0; s < 2; s++) begin
      while (node.num_ready(
          s
      ) > 0) begin
        ebc_ref_packet packet;
        packet = node.pop(s);
        $fdisplay(fd, "chunk %0d %0d %0d", s, packet.timestamp, packet.flags);
        for (int c = 0; c < 448; c++) begin
          bit [7:0] value;
          int re, im;
          if (s == 0) begin
            value = packet.beats[1+c/64][8*(c%64)+:8];
            re = int'($signed(value[3:0]));
            im = int'($signed(value[7:4]));
          end else begin
            value = packet.beats[1+c/32][16*(c%32)+:8];
            re = int'($signed(value));
            value = packet.beats[1+c/32][16*(c%32)+8+:8];
            im = int'($signed(value));
          end
          $fdisplay(fd, "c %0d %0d", re, im);
        end
        packets++;
      end
    end
    $fdisplay(fd, "requant_sat %0d overflow_frames %0d errors %0d", node.requant_sat[1],
              node.overflow_frames[1], node.error_count());
    $fclose(fd);
    $display("  wrote %0d chain packets", packets);
  endtask

  // Interpolator on moving delays, checked against its equation by the Python script
  task automatic dump_interp();
    ebc_ref_node node;
    stream_cfg_t cfg;
    longint unsigned start;
    longint unsigned last;
    cplx8_t samples[4];
    diff_t delay_diff[4];
    real delay0[4];
    real rate;
    int fd;
    int outputs;
    fd = $fopen({dump_dir, "/interp.txt"}, "w");
    if (fd == 0) begin
      $display("  cannot write %s/interp.txt", dump_dir);
      return;
    end
    node  = new(4, 10, 0);
    start = 64'h0000_0001_0000_0000 - 64'd4096;
    last  = start + 8600 + ResamplerLatency;

    // Random taps over every phase, with a strong centre so that the output stays in range
    for (int i = 0; i < ResamplerPhases * ResamplerTaps; i++) begin
      int value;
      value = $urandom_range(4000) - 2000;
      if (i % ResamplerTaps == 12) value += 9000;
      for (int s = 0; s < 4; s++) node.streams[s].resampler_coef[i] = value;
      $fdisplay(fd, "h %0d %0d", i, value);
    end

    // Half a sample each at the largest rate, so the four streams cover every phase and
    // streams 0 and 1 cross an integer upward and downward
    delay0[0] = -60.26;
    delay0[1] = 3.26;
    delay0[2] = 17.24;
    delay0[3] = -9.24;
    rate = 0.97 * (2.0 ** -14);
    for (int s = 0; s < 4; s++) begin
      cfg = make_cfg(10, 1'b0, 16'h0040, delay0[s], s % 2 == 0 ? rate : -rate);
      for (int i = 0; i < 4; i++) delay_diff[i] = cfg.delay_diff[i];
      $fdisplay(fd, "segment %0d %0d %0d %0d %0d %0d", s, start, delay_diff[0], delay_diff[1],
                delay_diff[2], delay_diff[3]);
      node.start_stream(s, cfg, start);
      node.streams[s].trace_on = 1'b1;
    end

    // Random input with a short burst of filled counts
    for (longint unsigned t = start - 512; t <= last; t++) begin
      bit present;
      present = !(t >= start + 1500 && t < start + 1503);
      for (int s = 0; s < 4; s++) begin
        int re, im;
        samples[s] = cplx8_t'($urandom());
        re = present ? int'(samples[s].re) : 0;
        im = present ? int'(samples[s].im) : 0;
        $fdisplay(fd, "x %0d %0d %0d %0d %0d", t, s, re, im, !present);
      end
      node.push(t, present, samples);
    end
    outputs = 0;
    for (int s = 0; s < 4; s++) begin
      foreach (node.streams[s].trace[i]) begin
        ebc_ref_trace_t record;
        int dint;
        int re, im;
        record = node.streams[s].trace[i];
        dint = record.dint;
        re = record.re;
        im = record.im;
        $fdisplay(fd, "y %0d %0d %0d %0d %0d %0d %0d %0d", s, record.count, dint, record.dfrac, re,
                  im, record.fill, record.delay);
        outputs++;
      end
    end
    $fdisplay(fd, "errors %0d", node.error_count());
    $fclose(fd);
    $display("  wrote %0d interpolator outputs", outputs);
  endtask

  // Tables, checked against numpy by the Python script
  task automatic dump_tables();
    int fd;
    ebc_ref_dsp::build_tables();
    fd = $fopen({dump_dir, "/tables.txt"}, "w");
    if (fd == 0) begin
      $display("  cannot write %s/tables.txt", dump_dir);
      return;
    end
    for (int i = 0; i < 1024; i++) $fdisplay(fd, "q %0d %0d", i, ebc_ref_dsp::quarter_wave[i]);
    for (int e = 0; e < 8192; e++) begin
      $fdisplay(fd, "t %0d %0d %0d", e, ebc_ref_dsp::twiddle_cos[e], ebc_ref_dsp::twiddle_sin[e]);
    end
    $fclose(fd);
    $display("  wrote rotator and twiddle tables");
  endtask

  // Rotator against a floating-point rotation
  task automatic test_rotator();
    real worst;
    worst = 0.0;
    for (int trial = 0; trial < 2000; trial++) begin
      int x_re, x_im, y_re, y_im;
      bit [31:0] theta;
      real angle, e_re, e_im, error;
      x_re  = $urandom_range(40000) - 20000;
      x_im  = $urandom_range(40000) - 20000;
      theta = $urandom();
      ebc_ref_dsp::rotate(x_re, x_im, theta, 20'd0, y_re, y_im);
      angle = TwoPi * (real'(theta[31:20]) + 0.5) / 4096.0;
      e_re  = (x_re * $cos(angle) - x_im * $sin(angle)) * 131071.0 / 131072.0;
      e_im  = (x_re * $sin(angle) + x_im * $cos(angle)) * 131071.0 / 131072.0;
      error = (y_re - e_re) ** 2 + (y_im - e_im) ** 2;
      if (error > worst) worst = error;
      check(error < 1.0, $sformatf(
            "theta 0x%08h x (%0d,%0d) y (%0d,%0d) expected (%.2f,%.2f)",
            theta,
            x_re,
            x_im,
            y_re,
            y_im,
            e_re,
            e_im
            ));
    end
    $display("  rotator worst error %.3f LSB", $sqrt(worst));
    finish_case("refmodel_rotator");
  endtask

  // Delay ramps across an integer sample inside a frame
  task automatic test_delay_crossing(bit growing);
    ebc_ref_node node;
    stream_cfg_t cfg;
    longint unsigned start;
    longint unsigned last;
    real delay0, rate;
    int crossings, extra_used;
    longint unsigned crossing_count;
    longint previous_used;
    string name;
    name = growing ? "refmodel_delay_crossing_up" : "refmodel_delay_crossing_down";
    node = centre_tap_node(1, 13, 0);
    start = 8192;
    delay0 = growing ? 3.99 : 4.01;
    rate = growing ? 2.0 ** -15 : -(2.0 ** -15);
    cfg = make_cfg(10, 1'b0, 16'h0001, delay0, rate);
    node.start_stream(0, cfg, start);
    node.streams[0].trace_on = 1'b1;
    last = start + 2048 + ResamplerLatency;
    push_counts(node, 0, last);

    crossings = 0;
    extra_used = 0;
    previous_used = -1;
    check(node.streams[0].trace.size() == 2049, $sformatf(
          "%0d outputs, expected 2049", node.streams[0].trace.size()));
    foreach (node.streams[0].trace[i]) begin
      ebc_ref_trace_t record;
      longint expected_dint;
      longint used;
      bit [15:0] named;
      record = node.streams[0].trace[i];
      check(record.count == start + i, $sformatf("output %0d has count %0d", i, record.count));

      // Find the input count from the sample value
      expected_dint =
          longint'($floor(real'(longint'(delay0 * (2.0 ** 39))) / (2.0 ** 39) + real'(i) * rate));
      named = {record.im[15:8], record.re[15:8]};
      used = longint'(record.count) - expected_dint;
      check(named == used[15:0], $sformatf(
            "output %0d used input %0d, expected %0d", record.count, named, used[15:0]));
      check(record.dint == expected_dint, $sformatf(
            "output %0d dint %0d, expected %0d", record.count, record.dint, expected_dint));
      check(!record.delay && !record.fill, $sformatf("output %0d flagged", record.count));
      if (previous_used >= 0 && used - previous_used != 1) begin
        crossings++;
        crossing_count = record.count;
        extra_used = int'(used - previous_used);
      end
      previous_used = used;
    end
    check(crossings == 1, $sformatf("%0d crossings, expected 1", crossings));
    check(extra_used == (growing ? 0 : 2), $sformatf("tap line step %0d at the crossing", extra_used
          ));
    check(crossing_count % 1024 != 0, "crossing fell on a frame boundary");
    check(node.jump_count[0] == 0 && node.clamp_count[0] == 0, "jump or clamp counted");
    $display("  integer crossing at count %0d, frame offset %0d, tap step %0d", crossing_count,
             crossing_count % 1024, extra_used);
    check(node.error_count() == 0, "model reported errors");
    finish_case(name);
  endtask

  // Jumps zero 24 outputs, a delay past the window is clamped
  task automatic test_jump_clamp();
    ebc_ref_node node;
    stream_cfg_t cfg;
    longint unsigned start, jump_at, clamp_at, last;
    int unsigned zeroed, clamped, packets;
    start = 8192;
    jump_at = start + 8192;
    clamp_at = start + 32768;
    last = clamp_at + 4095 + ResamplerLatency;
    node = centre_tap_node(1, 13, 0);
    unity_gains(node, 0);
    boxcar_prototype(node, 0);
    node.start_stream(0, make_cfg(10, 1'b0, 16'h0002, 0.0, 0.0), start);
    node.start_stream(0, make_cfg(10, 1'b0, 16'h0003, 10.25, 0.0), jump_at);
    node.start_stream(0, make_cfg(10, 1'b0, 16'h0004, 200.0, 0.0), clamp_at);
    node.streams[0].trace_on = 1'b1;
    push_counts(node, 0, last);

    zeroed  = 0;
    clamped = 0;
    foreach (node.streams[0].trace[i]) begin
      ebc_ref_trace_t record;
      bit expect_zero;
      record = node.streams[0].trace[i];
      expect_zero = (record.count >= jump_at && record.count < jump_at + 24) ||
          (record.count >= clamp_at && record.count < clamp_at + 24);
      check(record.zeroed == expect_zero, $sformatf(
            "output %0d zeroed %0d", record.count, record.zeroed));
      if (expect_zero) begin
        check(record.re == 0 && record.im == 0 && record.delay, $sformatf(
              "zeroed output %0d is (%0d,%0d) delay %0d",
              record.count,
              record.re,
              record.im,
              record.delay
              ));
      end
      check(record.clamped == (record.count >= clamp_at), $sformatf(
            "output %0d clamped %0d", record.count, record.clamped));
      if (record.count >= clamp_at) check(record.dint == 127, "clamped dint is not 127");
      zeroed += record.zeroed;
      clamped += record.clamped;
    end
    check(node.jump_count[0] == 2, $sformatf("jump count %0d, expected 2", node.jump_count[0]));
    check(node.clamp_count[0] == clamped && clamped == 4096, $sformatf(
          "clamp count %0d, clamped outputs %0d, expected 4096", node.clamp_count[0], clamped));
    check(zeroed == 48, $sformatf("%0d zeroed outputs, expected 48", zeroed));

    // Frames whose eight-frame span holds a flagged output carry the delay flag
    packets = 0;
    while (node.num_ready(
        0
    ) > 0) begin
      ebc_ref_packet packet;
      longint unsigned frame;
      bit expected;
      packet = node.pop(0);
      frame = packet.timestamp / 1024;
      expected = (frame >= jump_at / 1024 && frame < jump_at / 1024 + 8) ||
          frame >= clamp_at / 1024;
      check(packet.flags[2] == expected, $sformatf(
            "chunk %0d delay flag %0d", packet.timestamp, packet.flags[2]));
      packets++;
    end
    check(packets == 2 * 36, $sformatf("%0d packets, expected 72", packets));
    check(node.error_count() == 0, "model reported errors");
    finish_case("refmodel_jump_clamp");
  endtask

  // A filled input flags every frame whose span holds it
  task automatic test_fill_flags();
    ebc_ref_node node;
    longint unsigned start, gap, last;
    int unsigned packets;
    start = 8192;
    gap   = start + 5120 + 11;
    last  = start + 512 * 24 - 1 + ResamplerLatency;
    node  = centre_tap_node(2, 13, 3);
    for (int s = 0; s < 2; s++) begin
      unity_gains(node, s);
      boxcar_prototype(node, s);
    end
    node.start_stream(0, make_cfg(8, 1'b0, 16'h0010, 0.0, 0.0), start);
    node.start_stream(1, make_cfg(9, 1'b1, 16'h0011, -5.0, 0.0), start);
    node.streams[0].trace_on = 1'b1;
    node.streams[1].trace_on = 1'b1;
    push_counts(node, 0, last, gap);

    // Outputs gap+dint-11 to gap+dint+12 carry the sample flag
    for (int s = 0; s < 2; s++) begin
      int unsigned flagged;
      flagged = 0;
      foreach (node.streams[s].trace[i]) begin
        ebc_ref_trace_t record;
        longint low;
        record = node.streams[s].trace[i];
        low = longint'(gap) + record.dint - 11;
        check(record.fill == (longint'(record.count) >= low && longint'(record.count) <= low + 23),
              $sformatf("stream %0d output %0d fill %0d", s, record.count, record.fill));
        flagged += record.fill;
      end
      check(flagged == 24, $sformatf("stream %0d has %0d filled outputs, expected 24", s, flagged));
    end

    packets = 0;
    for (int s = 0; s < 2; s++) begin
      int unsigned length;
      int dint;
      longint unsigned expected_ts;
      length = s == 0 ? 256 : 512;
      dint = s == 0 ? 0 : -5;
      expected_ts = start;
      while (node.num_ready(
          s
      ) > 0) begin
        ebc_ref_packet packet;
        bit expected_fill;
        bit expected_refill;
        packet = node.pop(s);
        check(packet.timestamp == expected_ts, $sformatf(
              "stream %0d timestamp %0d, expected %0d", s, packet.timestamp, expected_ts));
        check(packet.chunk == 0, "chunk index is not 0");
        check(packet.node == 3, "node field");
        expected_ts += 512;

        expected_fill   = 1'b0;
        expected_refill = 1'b0;
        for (
            longint unsigned f = packet.timestamp / length;
            f < (packet.timestamp + 512) / length;
            f++
        ) begin
          longint low, high;
          low  = longint'(f * length) - 7 * length;
          high = longint'(f * length) + length - 1;
          if (longint'(gap) + dint + 12 >= low && longint'(gap) + dint - 11 <= high)
            expected_fill = 1'b1;
          if (f * length < start + 7 * length) expected_refill = 1'b1;
        end
        check(packet.flags[1] == expected_fill, $sformatf(
              "stream %0d chunk %0d fill %0d, expected %0d",
              s,
              packet.timestamp,
              packet.flags[1],
              expected_fill
              ));
        check(packet.flags[0] == expected_refill, $sformatf(
              "stream %0d chunk %0d refill %0d, expected %0d",
              s,
              packet.timestamp,
              packet.flags[0],
              expected_refill
              ));
        check(packet.flags[4:2] == 0, "delay, overflow or RAM flag set");
        packets++;
      end
      check(expected_ts == start + 24 * 512, $sformatf("stream %0d ended at %0d", s, expected_ts));
    end
    check(packets == 48, $sformatf("%0d packets, expected 48", packets));
    check(node.error_count() == 0, "model reported errors");
    finish_case("refmodel_fill_flags");
  endtask

  // A bin-centred tone lands in its kept channel
  task automatic test_tone();
    ebc_ref_node node;
    int unsigned log2n[4] = '{8, 9, 11, 13};
    int tone_bin[4];
    int expected_channel[4];
    longint unsigned start, last;
    cplx8_t samples[4];
    node  = centre_tap_node(4, 13, 0);
    start = 8192;
    last  = start + 9 * 8192 - 1 + ResamplerLatency;
    for (int s = 0; s < 4; s++) begin
      int unsigned n;
      real frequency;
      n = 1 << log2n[s];
      tone_bin[s] = (s % 2 == 0) ? int'(n / 8 + 3) : int'(3 * n / 4 - 5);
      frequency = real'(tone_bin[s]) / n;
      if (frequency >= 0.5) frequency -= 1.0;
      expected_channel[s] = int'($floor((frequency + 7.0 / 16.0) * n + 0.5));
      unity_gains(node, s);
      boxcar_prototype(node, s);
      node.start_stream(s, make_cfg(log2n[s], 1'b0, 16'h0020, 0.0, 0.0), start);
    end
    for (longint unsigned t = 0; t <= last; t++) begin
      for (int s = 0; s < 4; s++) begin
        real angle;
        angle = TwoPi * real'(tone_bin[s]) * real'(t % (1 << log2n[s])) / real'(1 << log2n[s]);
        samples[s].re = 8'(int'($floor(100.0 * $cos(angle) + 0.5)));
        samples[s].im = 8'(int'($floor(100.0 * $sin(angle) + 0.5)));
      end
      node.push(t, 1'b1, samples);
    end

    for (int s = 0; s < 4; s++) begin
      int unsigned n;
      int unsigned seen_peaks;
      n = 1 << log2n[s];
      seen_peaks = 0;
      while (node.num_ready(
          s
      ) > 0) begin
        ebc_ref_packet packet;
        packet = node.pop(s);
        if (packet.flags[0]) continue;
        for (int unsigned c = 0; c < 448; c++) begin
          bit [15:0] value;
          int re, im, channel, magnitude;
          value = packet.beats[1+c/32][16*(c%32)+:16];
          re = int'($signed(value[7:0]));
          im = int'($signed(value[15:8]));
          magnitude = re * re + im * im;
          channel = (n == 256) ? int'(c % 224) : int'(packet.chunk * 448 + c);
          if (channel == expected_channel[s]) begin
            check(magnitude >= 400, $sformatf(
                  "stream %0d channel %0d magnitude^2 %0d", s, channel, magnitude));
            seen_peaks++;
          end else begin
            check(magnitude <= 4, $sformatf(
                  "stream %0d channel %0d leaks (%0d,%0d)", s, channel, re, im));
          end
        end
        check(packet.flags == 0, $sformatf("stream %0d flags 0x%0h", s, packet.flags));
      end
      check(seen_peaks == ((n == 256) ? 9 * 8192 / n - 8 : 9 * 8192 / n - 7), $sformatf(
            "stream %0d saw %0d peaks", s, seen_peaks));
      $display("  stream %0d N %0d tone bin %0d kept channel %0d peaks %0d", s, n, tone_bin[s],
               expected_channel[s], seen_peaks);
    end
    check(node.error_count() == 0, "model reported errors");
    finish_case("refmodel_tone_channel");
  endtask

  // Length change refills from zero, and a stop ends the packets
  task automatic test_length_change();
    ebc_ref_node node;
    stream_cfg_t cfg;
    longint unsigned start, change, stop, last, gap;
    cplx8_t samples[4];
    int unsigned old_packets, new_packets;
    node   = centre_tap_node(1, 13, 0);
    start  = 8192;
    change = start + 16384;
    stop   = change + 8192;
    last   = stop + 4096 + ResamplerLatency;
    unity_gains(node, 0);
    boxcar_prototype(node, 0);
    node.start_stream(0, make_cfg(10, 1'b0, 16'h0040, 0.0, 0.0), start);
    cfg = make_cfg(8, 1'b0, 16'h0041, 0.0, 0.0);
    cfg.model_load = 1'b0;
    node.start_stream(0, cfg, change);
    node.stop_stream(0, stop);
    for (int s = 0; s < 4; s++) samples[s] = '{re: 8'sd100, im: 8'sd0};
    gap = change - 100;
    for (longint unsigned t = 0; t <= last; t++) node.push(t, t != gap, samples);

    old_packets = 0;
    new_packets = 0;
    while (node.num_ready(
        0
    ) > 0) begin
      ebc_ref_packet packet;
      bit is_new;
      int unsigned n;
      packet = node.pop(0);
      is_new = packet.timestamp >= change;
      n = is_new ? 256 : 1024;
      check(packet.timestamp < stop, $sformatf("packet at %0d after the stop", packet.timestamp));
      check(packet.log2n == (is_new ? 8 : 10) && packet.epoch == (is_new ? 16'h0041 : 16'h0040),
            $sformatf(
            "chunk %0d log2n %0d epoch 0x%0h", packet.timestamp, packet.log2n, packet.epoch));
      for (int half = 0; half < (is_new ? 2 : 1); half++) begin
        longint unsigned frame_start;
        longint unsigned since;
        int dc_offset;
        int terms;
        int expected;
        frame_start = is_new ? packet.timestamp + 256 * half :
            packet.timestamp - 512 * packet.chunk;
        since = frame_start - (is_new ? change : start);
        terms = (since / n >= 7) ? 8 : int'(since / n) + 1;
        expected = int'($floor(25600.0 * terms / 8.0 * 256.0 / 262144.0 + 0.5));
        dc_offset = is_new ? 112 + 224 * half : 0;
        if (!is_new && packet.chunk != 1) continue;
        for (int c = 0; c < 448; c++) begin
          cplx8_t value;
          int re;
          value = packet.beats[1+c/32][16*(c%32)+:16];
          re = int'(value.re);
          if (is_new && c / 224 != half) continue;
          if (c == dc_offset) begin
            check(re >= expected - 1 && re <= expected + 1, $sformatf(
                  "frame %0d DC channel %0d, expected %0d with %0d terms",
                  frame_start,
                  re,
                  expected,
                  terms
                  ));
          end else begin
            check(re >= -1 && re <= 1 && value.im >= -1 && value.im <= 1, $sformatf(
                  "frame %0d channel %0d is (%0d,%0d)", frame_start, c, re, value.im));
          end
        end
      end

      // Only old-length frames see the filled input before the change
      check(packet.flags[1] == (!is_new && packet.timestamp / 1024 >= (gap - 11) / 1024), $sformatf(
            "chunk %0d fill flag %0d", packet.timestamp, packet.flags[1]));

      // A chunk is flagged when its first frame is a refill frame
      check(packet.flags[0] == ((packet.timestamp - (is_new ? change : start)) / n < 7), $sformatf(
            "chunk %0d refill flag %0d", packet.timestamp, packet.flags[0]));
      if (is_new) new_packets++;
      else old_packets++;
    end
    check(old_packets == 32 && new_packets == 16, $sformatf(
          "%0d and %0d packets, expected 32 and 16", old_packets, new_packets));
    check(node.error_count() == 0, "model reported errors");
    finish_case("refmodel_length_change");
  endtask

  // Header fields, payload layout and the comparison itself
  task automatic test_headers();
    ebc_ref_node node;
    longint unsigned start, last, expected_ts;
    int unsigned packets;
    node  = centre_tap_node(2, 13, 16'h0ABC);
    start = 16384;
    last  = start + 10 * 1024 - 1 + ResamplerLatency;
    unity_gains(node, 1);
    boxcar_prototype(node, 1);
    node.start_stream(1, make_cfg(10, 1'b1, 16'hBEEF, 0.0, 0.0), start);
    push_counts(node, 0, last);
    check(node.num_ready(0) == 0, "stopped stream produced packets");

    packets = 0;
    expected_ts = start;
    while (node.num_ready(
        1
    ) > 0) begin
      ebc_ref_packet packet;
      ebc_pkg::out_hdr_t header;
      ebc_ref_packet copy;
      string why;
      packet = node.pop(1);
      header = packet.beats[0];
      check(
          header.kind == PktAntenna && header.format == 4'd1 && header.stream == 8'd1 &&
            header.beam == 8'd0 && header.log2n == 8'd10,
          $sformatf("header %s", packet.sprint()));
      check(header.timestamp == expected_ts && header.chunk == 8'((expected_ts / 512) % 2),
            $sformatf(
            "timestamp %0d chunk %0d, expected %0d", header.timestamp, header.chunk, expected_ts));
      check(header.epoch == 16'hBEEF && header.node == 16'h0ABC, "epoch or node");
      check(header.flags == 8'((expected_ts < start + 7 * 1024) ? 1 : 0), $sformatf(
            "flags 0x%02h at %0d", header.flags, expected_ts));
      check(header.contributors == 0 && header.frames == 0 && header.reserved == 0,
            "contributors, frames or reserved bits");
      check(header.payload_beats == 8'd7 && packet.beats.size() == 8, $sformatf(
            "payload beats %0d, %0d beats", header.payload_beats, packet.beats.size()));

      // Decoded fields agree with the raw header
      copy = new();
      copy.beats = packet.beats;
      copy.decode();
      check(
          copy.timestamp == expected_ts && copy.epoch == 16'hBEEF && copy.fmt == 1 &&
            copy.stream == 1 && copy.payload_beats == 7 && copy.node == 16'h0ABC,
          "decode disagrees with the header");
      check(packet.compare(copy, why), {"identical packet compares unequal: ", why});

      // A flipped payload bit and a flipped timestamp bit are caught
      copy.beats[3][77] = !copy.beats[3][77];
      check(!packet.compare(copy, why), "flipped payload bit not caught");
      check(why == $sformatf(
            "payload beat 3 channel 9 (kept channel 137): expected 0x%0h, seen 0x%0h",
            packet.beats[3][79:72],
            copy.beats[3][79:72]
            ), {"payload why: ", why});
      copy.beats = packet.beats;
      copy.beats[0][40] = !copy.beats[0][40];
      check(!packet.compare(copy, why), "flipped timestamp bit not caught");
      check(why.substr(0, 15) == "header timestamp", {"header why: ", why});
      copy.beats = packet.beats;
      void'(copy.beats.pop_back());
      check(!packet.compare(copy, why), "short packet not caught");

      expected_ts += 512;
      packets++;
    end
    check(packets == 20, $sformatf("%0d packets, expected 20", packets));

    check(node.error_count() == 0, "model reported errors");
    finish_case("refmodel_headers");
  endtask

  // Ring node 1 locked at a fixed count: beam 0 middle east, beam 1 head east,
  // beam 2 middle west, the others off, every stream enabled at 1,024 points
  localparam longint unsigned RingLockCount = 64'd1_000_000;
  localparam longint unsigned RingUnit = (RingLockCount - 3072) / 512 * 512 + 512;

  function automatic ebc_ref_ring_node ring_node();
    ebc_ref_ring_node node;
    beam_cfg_t cfg;
    node = new(1, 4, 10);
    cfg = '0;
    cfg.epoch = 16'h1234;
    cfg.deadline = 16'd4000;
    cfg.role = RoleMiddle;
    cfg.dir = ring_dir_e'(0);
    node.set_beam(0, 0, cfg);
    cfg.role = RoleHead;
    node.set_beam(1, 0, cfg);
    cfg.role = RoleMiddle;
    cfg.dir = ring_dir_e'(1);
    node.set_beam(2, 0, cfg);
    for (int s = 0; s < 4; s++) node.set_stream(s, 0, 1'b1, 16'h0055, 10);
    node.lock(RingLockCount);
    return node;
  endfunction

  // Data packet of beam 0 stream 0 for the next unit, as the upstream node sends it
  function automatic ebc_ref_ring_packet ring_packet();
    ebc_ref_ring_packet packet;
    packet = new();
    packet.kind = 0;
    packet.beam = 0;
    packet.stream = 0;
    packet.timestamp = RingUnit;
    packet.log2n = 10;
    packet.chunk = int'((RingUnit % 1024) / 512);
    packet.beam_epoch = 16'h1234;
    packet.stream_epoch = 16'h0055;
    packet.contributors = 1;
    packet.hops = 0;
    return packet;
  endfunction

  // Deliver one packet east 100 samples after its unit is ready and check the cause
  // counted, -1 for none
  function automatic void ring_case(string what, ebc_ref_ring_packet packet, bit crc_good,
                                    int expected);
    ebc_ref_ring_node node;
    int seen;
    int drops;
    node = ring_node();
    node.receive(0, packet, crc_good, node.ready(RingUnit) + 100);
    seen = -1;
    drops = 0;
    for (int c = 0; c < NumDropCauses; c++) begin
      drops += int'(node.drops[0][c] + node.drops[1][c]);
      if (node.drops[0][c] != 0) seen = c;
    end
    check(drops <= 1 && seen == expected,
          $sformatf("%s: %0d drops, cause %0d, expected cause %0d", what, drops, seen, expected));
    check(node.errors == 0, $sformatf("%s: model reported errors", what));
  endfunction

  // The receive checks of the ring document in their order, the first failing one deciding
  task automatic test_ring_checks();
    ebc_ref_ring_packet packet;
    ebc_ref_ring_node node;

    ring_case("CRC before the hop limit", ring_packet(), 1'b0, int'(DropCrc));
    packet = ring_packet();
    packet.hops = 15;
    packet.kind = 2;
    ring_case("hop limit before the kind", packet, 1'b1, int'(DropHops));
    packet = ring_packet();
    packet.kind = 2;
    ring_case("kind 2", packet, 1'b1, int'(DropMismatch));
    packet = ring_packet();
    packet.beam = 12;
    ring_case("beam outside the build", packet, 1'b1, int'(DropMismatch));
    packet = ring_packet();
    packet.stream = 5;
    ring_case("stream outside the build", packet, 1'b1, int'(DropMismatch));
    packet = ring_packet();
    packet.timestamp += 16;
    ring_case("timestamp off the grid", packet, 1'b1, int'(DropMismatch));
    packet = ring_packet();
    packet.beam = 1;
    ring_case("beam headed here", packet, 1'b1, int'(DropMismatch));
    packet = ring_packet();
    packet.beam = 2;
    ring_case("beam of the other direction", packet, 1'b1, int'(DropMismatch));
    packet = ring_packet();
    packet.beam = 3;
    ring_case("beam off here", packet, 1'b1, -1);
    packet = ring_packet();
    packet.timestamp -= 512;
    packet.beam_epoch ^= 16'h0001;
    ring_case("late before the epochs", packet, 1'b1, int'(DropLate));
    packet = ring_packet();
    packet.timestamp += 30 * 512;
    packet.chunk ^= 1;
    ring_case("early before the chunk", packet, 1'b1, int'(DropEarly));
    packet = ring_packet();
    packet.beam_epoch ^= 16'h0100;
    ring_case("beam epoch", packet, 1'b1, int'(DropMismatch));
    packet = ring_packet();
    packet.stream_epoch ^= 16'h0100;
    ring_case("stream epoch", packet, 1'b1, int'(DropMismatch));
    packet = ring_packet();
    packet.log2n = 9;
    ring_case("log2n", packet, 1'b1, int'(DropMismatch));
    packet = ring_packet();
    packet.chunk ^= 1;
    ring_case("chunk", packet, 1'b1, int'(DropMismatch));
    ring_case("packet that passes", ring_packet(), 1'b1, -1);

    // A node that is off forwards with the hop count plus one, and the accepted packet
    // goes on without a local contribution, because no chunk was given
    node = ring_node();
    packet = ring_packet();
    packet.beam = 3;
    node.receive(0, packet, 1'b1, node.ready(RingUnit) + 100);
    check(node.sent[0][12].size() == 1 && node.sent[0][12][0].hops == 1,
          "the packet of a beam that is off was not forwarded with one more hop");
    node = ring_node();
    node.receive(0, ring_packet(), 1'b1, node.ready(RingUnit) + 100);
    check(node.sent[0][0].size() == 1 && node.sent[0][0][0].flags == 1 << RingFlagBlank &&
          node.next[0][0] == RingUnit + 512,
          "the accepted packet was not forwarded with the blank flag, or next did not advance");
    node.receive(0, ring_packet(), 1'b1, node.ready(RingUnit) + 200);
    check(node.drops[0][DropLate] == 1, "a second packet of the unit was not late");
    finish_case("refmodel_ring_checks");
  endtask

  initial begin
    failures = 0;
    case_errors = 0;
    if (!$value$plusargs("dump_dir=%s", dump_dir)) dump_dir = "build/refmodel";
    $display("refmodel: writing FFT, model and table dumps to %s", dump_dir);
    dump_fft();
    dump_model();
    dump_tables();
    dump_chain();
    dump_interp();
    $display("refmodel: rotator");
    test_rotator();
    $display("refmodel: delay crossings");
    test_delay_crossing(1'b1);
    test_delay_crossing(1'b0);
    $display("refmodel: jump and clamp");
    test_jump_clamp();
    $display("refmodel: fill flags");
    test_fill_flags();
    $display("refmodel: length change and stop");
    test_length_change();
    $display("refmodel: headers");
    test_headers();
    $display("refmodel: tones");
    test_tone();
    $display("refmodel: ring receive checks");
    test_ring_checks();
    if (failures == 0) $display("refmodel: all model cases passed");
    else $display("refmodel: %0d model cases failed", failures);
    if (failures != 0) $fatal(1, "refmodel self-test failed");
    $finish;
  end
endmodule
