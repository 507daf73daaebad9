// Bank accesses swept across landings and releases

typedef class ebc_tb_test;

class ebc_tb_test_release;
  localparam int unsigned StreamBankWords = 20;
  localparam int unsigned BeamBankWords = 12;
  localparam int unsigned SweepLead = 40;
  localparam int unsigned SweepLimit = 400;
  localparam int unsigned SweepTail = 6;
  localparam bit [15:0] RegBeamBase = 16'h2000;
  localparam bit [15:0] BeamStride = 16'h0100;

  ebc_tb_test test;
  ebc_tb_env env;
  ebc_tb_cp cp;
  ebc_tb_prng prng;
  int unsigned num_streams;
  int unsigned delay_limit;

  // Beam bank words as software wrote them, by beam, bank and word
  bit [31:0] beam_words[ebc_pkg::NumBeams][2][BeamBankWords];

  function new(ebc_tb_test test, ebc_tb_env env, longint unsigned seed, int unsigned num_streams,
               int unsigned max_log2n);
    this.test = test;
    this.env = env;
    this.cp = env.cp;
    this.num_streams = num_streams;
    prng = new(mix64(seed ^ 64'h5EE9));

    // Delay limit of the ring specification with the harness's 1,024 skew rows
    delay_limit = 15000;
    if (16 * 1024 - 2740 < delay_limit) delay_limit = 16 * 1024 - 2740;
    if (6 * (1 << max_log2n) - 2228 < delay_limit) delay_limit = 6 * (1 << max_log2n) - 2228;
    for (int n = 0; n < ebc_pkg::NumBeams; n++) begin
      for (int b = 0; b < 2; b++) begin
        for (int w = 0; w < BeamBankWords; w++) beam_words[n][b][w] = '0;
        beam_words[n][b][3] = delay_limit < 12000 ? delay_limit : 12000;
      end
    end
  endfunction

  static task run(ebc_tb_test test, string name, longint unsigned seed, ebc_tb_env envs[$],
                  int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_release sweep;
    sweep = new(test, envs[0], seed, num_streams, max_log2n);
    sweep.run_sweep();
  endtask

  // Word w of a stream bank
  static function bit [31:0] stream_word(ebc_pkg::stream_cfg_t cfg, int unsigned word);
    if (word == 0) return ebc_tb_cp::ctrl_word(cfg, cfg.enable);
    if (word == 1) return 32'(cfg.epoch);
    if (word == 2) return 32'(cfg.fft_scale);
    if (word == 3) return {15'h0, cfg.spec_enable, cfg.spec_frames};
    if (word < 12) begin
      if (word[0]) return 32'(cfg.delay_diff[(word-4)/2][47:32]);
      return cfg.delay_diff[(word-4)/2][31:0];
    end
    if (word[0]) return 32'(cfg.phase_diff[(word-12)/2][47:32]);
    return cfg.phase_diff[(word-12)/2][31:0];
  endfunction

  // Put a written word into a stream bank, for the words that the sweep writes
  static function void set_stream_word(ref ebc_pkg::stream_cfg_t cfg, input int unsigned word,
                                       input bit [31:0] value);
    if (word == 1) cfg.epoch = value[15:0];
    else if (word == 2) cfg.fft_scale = value[12:0];
    else if (word >= 4 && word < 12) begin
      if (word[0]) cfg.delay_diff[(word-4)/2][47:32] = value[15:0];
      else cfg.delay_diff[(word-4)/2][31:0] = value;
    end else if (word >= 12) begin
      if (word[0]) cfg.phase_diff[(word-12)/2][47:32] = value[15:0];
      else cfg.phase_diff[(word-12)/2][31:0] = value;
    end
  endfunction

  // Words that the sweep writes: neither CTRL nor SPEC_CFG of a stream, and not a beam's CTRL,
  // so that no role, enable or length changes
  function int unsigned sweep_word(bit beam, int unsigned index);
    int unsigned k;
    if (beam) return 1 + index % (3 + 2 * num_streams);
    k = index % (StreamBankWords - 2);
    return k < 2 ? 1 + k : 2 + k;
  endfunction

  function bit [15:0] word_address(bit beam, int unsigned target, bit bank, int unsigned word);
    if (beam) return RegBeamBase + BeamStride * 16'(target) + (bank ? BankStride : 16'h0) +
        16'(4 * word);
    return cp.bank_base(target, bank) + 16'(4 * word);
  endfunction

  function bit [31:0] sweep_value(bit beam, int unsigned word);
    if (beam && (word == 2 || word == 3)) return 32'(prng.below(delay_limit + 1));
    if (word == 1) return 32'(prng.below(65536));
    if (!beam && word == 2) return 32'(prng.below(8192));
    if (!beam && word[0] && word >= 4) return 32'(prng.below(65536));
    return 32'(prng.next64());
  endfunction

  // Expected word of a bank from the mirror
  function bit [31:0] mirror_word(bit beam, int unsigned target, bit bank, int unsigned word);
    if (beam) return beam_words[target][bank][word];
    return stream_word(cp.commit.bank[target][bank], word);
  endfunction

  function bit active_bank(bit beam, int unsigned target);
    return beam ? cp.commit.beam_active[target] : cp.commit.active[target];
  endfunction

  // Read every word of both banks and compare it with the mirror
  task check_banks(bit beam, int unsigned target, string when);
    bit [31:0] value;
    for (int b = 0; b < 2; b++) begin
      for (int unsigned w = 0; w < (beam ? 4 + 2 * num_streams : StreamBankWords); w++) begin
        cp.read(word_address(beam, target, b[0], w), value);
        if (value != mirror_word(beam, target, b[0], w))
          ebc_tb_log::error($sformatf(
                            "%s %0d bank %0d word %0d reads 0x%08h %s, expected 0x%08h",
                            target_kind(beam),
                            target,
                            b,
                            w,
                            value,
                            when,
                            mirror_word(
                                beam, target, b[0], w
                            )
                            ));
      end
    end
  endtask

  // The state word that tells the switch: STREAM_STATUS of a stream, or the beam's bits of
  // ARM_PENDING, ARM_DRAINING and ACTIVE_BANKS
  task read_state(bit beam, int unsigned target, bit landing, output bit [31:0] value);
    if (!beam) begin
      cp.read(RegStreamBase + StreamStride * 16'(target) + StreamStatus, value);
      return;
    end
    if (landing) cp.read(RegArmPending, value);
    else cp.read(RegActiveBanks, value);
    value = 32'(value[16+target]);
  endtask

  // Sweep back-to-back writes of both banks across the landing, from phase cycles after a
  // start SweepLead samples before the count. Every write is refused, nothing changes, and the
  // state moves from pending to draining once.
  task sweep_landing(bit beam, int unsigned target, longint unsigned at, int unsigned phase);
    bit [31:0] state;
    bit [31:0] state_old;
    bit [31:0] state_new;
    bit [31:0] unused;
    bit error;
    bit old_active;
    int unsigned seen_before;
    int unsigned seen_after;
    old_active = active_bank(beam, target);
    state_old = beam ? 32'h1 : 32'h11 | (32'(old_active) << 3);
    state_new = beam ? 32'h0 : 32'h21 | (32'(old_active) << 3);
    env.wait_count(at - SweepLead);
    repeat (phase) @(posedge cp.vif.clk);
    seen_before = 0;
    seen_after = 0;
    for (int unsigned i = 0; i < SweepLimit && seen_after < SweepTail; i++) begin
      int unsigned word;
      word = sweep_word(beam, i);
      cp.transfer(1'b1, word_address(beam, target, !old_active, word), sweep_value(beam, word),
                  4'hF, unused, error);
      if (!error)
        ebc_tb_log::error($sformatf("landing sweep %0d: write to the locked shadow accepted", i));
      cp.transfer(1'b1, word_address(beam, target, old_active, word), sweep_value(beam, word),
                  4'hF, unused, error);
      if (!error)
        ebc_tb_log::error($sformatf("landing sweep %0d: write to the active bank accepted", i));
      read_state(beam, target, 1'b1, state);
      if (state == state_old && seen_after == 0) seen_before++;
      else if (state == state_new) seen_after++;
      else
        ebc_tb_log::error($sformatf("landing sweep %0d: state 0x%08h, expected 0x%08h then 0x%08h",
                                    i, state, state_old, state_new));
    end
    if (seen_before == 0 || seen_after == 0)
      ebc_tb_log::error($sformatf("landing sweep missed the landing (%0d reads before, %0d after)",
                                  seen_before, seen_after));
    else
      ebc_tb_log::info($sformatf("landing sweep: %0d reads pending, then draining", seen_before));
  endtask

  // Sweep back-to-back writes across the release. A write to the released bank is refused
  // until the release and accepted from it on, and the state read after an accepted write must
  // show the release. Writes to the bank that becomes active are always refused.
  task sweep_release(bit beam, int unsigned target, longint unsigned at, int unsigned phase,
                     ref int unsigned words[$], ref bit [31:0] values[$]);
    bit [31:0] state;
    bit [31:0] state_old;
    bit [31:0] state_new;
    bit [31:0] unused;
    bit error;
    bit old_active;
    bit released;
    int unsigned refused;
    int unsigned tail;
    old_active = active_bank(beam, target);
    state_old = beam ? 32'(old_active) : 32'h21 | (32'(old_active) << 3);
    state_new = beam ? 32'(!old_active) : 32'h01 | (32'(!old_active) << 3);
    env.wait_count(at + (longint'(8) << test.max_log2n) - SweepLead);
    repeat (phase) @(posedge cp.vif.clk);
    released = 1'b0;
    refused = 0;
    tail = 0;
    for (int unsigned i = 0; i < SweepLimit && tail < SweepTail; i++) begin
      int unsigned word;
      bit [31:0] value;
      word = sweep_word(beam, i);
      value = sweep_value(beam, word);
      cp.transfer(1'b1, word_address(beam, target, old_active, word), value, 4'hF, unused, error);
      if (error && released)
        ebc_tb_log::error($sformatf("release sweep %0d: write to the released bank refused after the release showed", i));
      if (error) refused++;
      else begin
        words.push_back(word);
        values.push_back(value);
      end
      cp.transfer(1'b1, word_address(beam, target, !old_active, word), sweep_value(beam, word),
                  4'hF, unused, error);
      if (!error)
        ebc_tb_log::error($sformatf("release sweep %0d: write to the new active bank accepted", i));
      read_state(beam, target, 1'b0, state);
      if (state == state_new) begin
        released = 1'b1;
        tail++;
      end else if (state != state_old || released) begin
        ebc_tb_log::error($sformatf("release sweep %0d: state 0x%08h, expected 0x%08h then 0x%08h",
                                    i, state, state_old, state_new));
      end
      if (words.size() > 0 && !released)
        ebc_tb_log::error($sformatf("release sweep %0d: a write to the released bank was accepted before the release showed", i));
    end
    if (refused == 0 || words.size() == 0)
      ebc_tb_log::error($sformatf("release sweep missed the release (%0d writes refused, %0d accepted)",
                                  refused, words.size()));
    else
      ebc_tb_log::info($sformatf("release sweep: %0d writes refused, then %0d accepted", refused,
                                 words.size()));
  endtask

  static function string target_kind(bit beam);
    return beam ? "beam" : "stream";
  endfunction

  // Change one target by an arm, sweep its landing and release, and check both banks
  task round(bit beam, int unsigned target, int unsigned phase);
    ebc_pkg::stream_cfg_t cfg;
    longint unsigned at;
    int unsigned reason;
    int unsigned words[$];
    bit [31:0] values[$];
    ebc_ref_arm arm;
    bit shadow;
    ebc_tb_log::info($sformatf("%s %0d: sweep at phase %0d", target_kind(beam), target, phase));

    // Write a new epoch into the shadow and arm it
    if (beam) begin
      cp.wait_beams_released(10'(1 << target));
      shadow = !cp.commit.beam_active[target];
      beam_words[target][shadow][1] = 32'(16'h1D00 + 16'(phase));
      cp.write(word_address(1'b1, target, shadow, 1), beam_words[target][shadow][1]);
      cp.next_landing(8192, at);
      cp.arm('0, 10'(1 << target), at, reason);
    end else begin
      cp.wait_released(target);
      cfg = cp.commit.shadow_cfg(target);
      cfg.epoch = 16'h1C00 + 16'(16 * phase + target);
      cp.write_stream(target, cfg);
      cp.next_landing(1 << test.max_log2n, at);
      cp.arm(4'(1 << target), '0, at, reason);
    end
    test.expect_reason(reason, ebc_ref_commit::ReasonOk, "arm before the sweep");
    if (reason != ebc_ref_commit::ReasonOk) return;
    check_banks(beam, target, "after the arm");

    sweep_landing(beam, target, at, phase);
    check_banks(beam, target, "after the landing");
    sweep_release(beam, target, at, phase, words, values);

    // Release the arm in the mirror, copy the bank and put the accepted writes over the copy
    arm = null;
    foreach (cp.commit.arms[i]) begin
      if ((beam ? cp.commit.arms[i].beams[target] : cp.commit.arms[i].streams[target]) == 1'b1)
        arm = cp.commit.arms[i];
    end
    if (arm == null) begin
      ebc_tb_log::error("the arm is missing from the mirror");
      return;
    end
    if (beam) begin
      shadow = cp.commit.beam_active[target];
      beam_words[target][shadow] = beam_words[target][!shadow];
      cp.commit.release_arm(arm);
      foreach (words[i]) beam_words[target][shadow][words[i]] = values[i];
    end else begin
      cp.commit.release_arm(arm);
      cfg = cp.commit.shadow_cfg(target);
      foreach (words[i]) set_stream_word(cfg, words[i], values[i]);
      cp.commit.write_shadow(target, cfg);
    end
    check_banks(beam, target, "after the release");

    // Put the released copy back, so that later arms change only the epoch
    if (!beam) begin
      cfg = cp.commit.active_cfg(target);
      cfg.model_load = 1'b0;
      cp.write_stream(target, cfg);
      check_banks(beam, target, "after the copy is written back");
    end
  endtask

  task run_sweep();
    longint unsigned start;
    test.bring_up_all();
    env.start_all(ebc_pkg::FmtC8, 16'h1B00, start);
    for (int s = 0; s < num_streams; s++) check_banks(1'b0, s, "after the start");
    for (int n = 0; n < 2; n++) check_banks(1'b1, n, "after reset");

    // Start the sweeps of streams at six phases and of beams at three
    for (int phase = 0; phase < 6; phase++) begin
      round(1'b0, phase % num_streams, phase);
      if (phase < 3) round(1'b1, phase % 2, phase);
    end
    env.wait_count(start + 24 * env.nmax());
    env.finish(test.chunks(8), 8);
  endtask
endclass
