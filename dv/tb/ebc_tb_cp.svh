// Control-processor model

// Default resampler coefficients, read once from the test inputs
class ebc_tb_coef;
  static string path = "dv/tests/cases/resampler_coef.memh";
  static int values[ebc_pkg::ResamplerPhases * ebc_pkg::ResamplerTaps];
  static bit loaded = 1'b0;

  static function bit load();
    logic [15:0] words[ebc_pkg::ResamplerPhases * ebc_pkg::ResamplerTaps];
    int fd;
    if (loaded) return 1'b1;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      ebc_tb_log::error($sformatf("cannot open the resampler coefficients %s", path));
      return 1'b0;
    end
    $fclose(fd);
    foreach (words[i]) words[i] = 16'hxxxx;
    $readmemh(path, words);
    foreach (words[i]) begin
      if ($isunknown(words[i])) begin
        ebc_tb_log::error($sformatf("%s has no word %0d", path, i));
        return 1'b0;
      end
      values[i] = int'($signed(words[i]));
    end
    loaded = 1'b1;
    return 1'b1;
  endfunction
endclass

class ebc_tb_stream_run;
  ebc_pkg::stream_cfg_t cfg;
  longint unsigned start;
  longint unsigned stop = '1;
endclass

class ebc_tb_cp;
  virtual ebc_tb_apb_if vif;
  string name;
  ebc_ref_node model;
  int unsigned num_streams;
  int unsigned max_log2n;
  int unsigned wait_limit = 200000;
  int unsigned accesses = 0;
  longint unsigned access_cycles = 0;

  // Mirrors of what the node accepted
  ebc_ref_commit commit;
  ebc_pkg::stream_cfg_t cfg[4];
  ebc_tb_stream_run runs[4][$];
  int unsigned arms_accepted = 0;
  int unsigned arms_refused = 0;

  // Clear while a test arms before the node has locked
  bit time_locked = 1'b1;

  // Table writes sent since the last wait for the write buffer
  bit posted = 1'b0;
  ebc_tb_coverage coverage;

  function new(string name, virtual ebc_tb_apb_if vif, int unsigned num_streams,
               int unsigned max_log2n);
    this.name = name;
    this.vif = vif;
    this.num_streams = num_streams;
    this.max_log2n = max_log2n;
    commit = new(num_streams, max_log2n, 1'b1);
    for (int s = 0; s < 4; s++) cfg[s] = commit.reset_cfg();
  endfunction

  task idle_bus();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endtask

  // Run one transfer; the caller is aligned to a clock edge
  task transfer(bit write, bit [15:0] address, bit [31:0] data, bit [3:0] strobe,
                output bit [31:0] read_data, output bit error);
    int unsigned waited;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= address;
    vif.pwdata <= write ? data : 32'h0;
    vif.pstrb <= write ? strobe : 4'h0;
    vif.pprot <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waited = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) break;
      waited++;
      if (waited == wait_limit) begin
        ebc_tb_log::error($sformatf("%s: APB access to 0x%04h never completed", name, address));
        break;
      end
    end
    read_data = vif.prdata;
    error = vif.pslverr === 1'b1;
    access_cycles += waited + 2;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    accesses++;
  endtask

  task write(bit [15:0] address, bit [31:0] data);
    bit [31:0] unused;
    bit error;
    transfer(1'b1, address, data, 4'hF, unused, error);
    if (error)
      ebc_tb_log::error($sformatf("%s: write 0x%08h to 0x%04h returned PSLVERR", name, data, address
                        ));
  endtask

  task write_expect_error(bit [15:0] address, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] unused;
    bit error;
    transfer(1'b1, address, data, strobe, unused, error);
    if (!error)
      ebc_tb_log::error($sformatf(
                        "%s: write to 0x%04h with strobes %b was accepted", name, address, strobe));
  endtask

  task read(bit [15:0] address, output bit [31:0] data);
    bit error;
    transfer(1'b0, address, 32'h0, 4'h0, data, error);
    if (error) ebc_tb_log::error($sformatf("%s: read of 0x%04h returned PSLVERR", name, address));
  endtask

  task read_time(output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    read(RegTimeLo, low);
    read(RegTimeHi, high);
    value = {high, low};
  endtask

  task read_counter(bit [15:0] address, output longint unsigned value);
    bit [31:0] data;
    read(address, data);
    value = data;
  endtask

  task read_stream_counter(int unsigned stream, bit [15:0] offset, output longint unsigned value);
    read_counter(RegStreamCntBase + StreamCntStride * stream + offset, value);
  endtask

  // Poll a register until the masked bits match
  task poll(bit [15:0] address, bit [31:0] mask, bit [31:0] value, int unsigned limit, string what);
    bit [31:0] data;
    for (int unsigned i = 0; i < limit; i++) begin
      read(address, data);
      if ((data & mask) == value) return;
      repeat (16) @(posedge vif.clk);
    end
    ebc_tb_log::error($sformatf("%s: timed out waiting for %s", name, what));
  endtask

  // Load the first branches of taps first_tap to last_tap, the other words stay cleared
  task load_prototype(bit [3:0] mask, int unsigned first_tap, int unsigned last_tap,
                      int unsigned branches);
    int unsigned nmax;
    bit refused;
    nmax = 1 << max_log2n;
    refused = 1'b0;
    for (int s = 0; s < num_streams; s++)
      if (mask[s] && commit.static_table_refused(s)) refused = 1'b1;
    write(RegTblSel, 32'(ebc_pkg::TblPrototype) | (32'(mask) << 4));
    for (int unsigned k = first_tap; k <= last_tap; k++) begin
      write(RegTblIndex, k * nmax);
      for (int unsigned j = 0; j < branches; j++) begin
        int value;
        value = prototype_value(k - first_tap, j, nmax, last_tap - first_tap + 1);
        write_checked(RegTblData, 32'(value) & 32'h3FFFF, refused, "prototype");
        if (refused) continue;
        for (int s = 0; s < num_streams; s++) if (mask[s]) model.set_prototype(s, k, j, value);
      end
    end
  endtask

  // Windowed sinc over taps branches, unity gain per branch in units of 2^-16
  static function int prototype_value(int unsigned k, int unsigned j, int unsigned nmax,
                                      int unsigned taps);
    real position;
    real sinc;
    real window;
    position = (real'(k * nmax + j) - 0.5 * taps * nmax + 0.5) / real'(nmax);
    sinc = $sin(3.141592653589793 * position) / (3.141592653589793 * position);
    window = 0.5 - 0.5 * $cos(6.283185307179586 * (real'(k * nmax + j) + 0.5) / real'(taps * nmax));
    return $rtoi(sinc * window * 65536.0 + (sinc >= 0.0 ? 0.5 : -0.5));
  endfunction

  // Load the first channels of one gain bank, the others stay cleared
  task load_gains(bit [3:0] mask, int unsigned bank, longint unsigned seed, int unsigned channels);
    ebc_tb_prng prng;
    bit refused;
    prng = new(seed);
    refused = 1'b0;
    for (int s = 0; s < num_streams; s++)
      if (mask[s] && commit.gain_table_refused(s, bank[0])) refused = 1'b1;
    write(RegTblSel, 32'(ebc_pkg::TblGain) | (32'(mask) << 4) | (32'(bank) << 8));
    write(RegTblIndex, 0);
    for (int unsigned c = 0; c < channels; c++) begin
      int re;
      int im;
      re = 192 + int'(prng.below(129));
      im = int'(prng.below(97)) - 48;
      write_checked(RegTblData, {16'(im), 16'(re)}, refused, "gain");
      if (refused) continue;
      for (int s = 0; s < num_streams; s++) if (mask[s]) model.set_gain(s, bank, c, re, im);
    end
  endtask

  // Stream registers of one bank
  function bit [15:0] bank_base(int unsigned stream, bit bank);
    return RegStreamBase + StreamStride * 16'(stream) + StreamBank0 + (bank ? BankStride : 16'h0);
  endfunction

  static function bit [31:0] ctrl_word(ebc_pkg::stream_cfg_t value, bit enable);
    return {
      23'h0,
      value.gain_bank,
      value.model_load,
      value.dither,
      value.out_fmt == ebc_pkg::FmtC4,
      value.log2n,
      enable
    };
  endfunction

  // Write one register, expecting PSLVERR when refused is set
  task write_checked(bit [15:0] address, bit [31:0] data, bit refused, string what);
    bit [31:0] unused;
    bit error;
    transfer(1'b1, address, data, 4'hF, unused, error);
    if (address == RegTblData) posted = 1'b1;
    if (error != refused)
      ebc_tb_log::error($sformatf(
                        "%s: %s write 0x%08h to 0x%04h %s",
                        name,
                        what,
                        data,
                        address,
                        refused ? "was accepted, it must be refused" : "returned PSLVERR"
                        ));
  endtask

  // Write every register of the shadow bank
  task write_stream(int unsigned stream, ebc_pkg::stream_cfg_t value);
    bit [15:0] base;
    bit refused;
    base = bank_base(stream, !commit.active[stream]);
    refused = commit.shadow_write_refused(stream);
    write_checked(base + BankCtrl, ctrl_word(value, value.enable), refused, "shadow CTRL");
    write_checked(base + BankEpoch, 32'(value.epoch), refused, "shadow EPOCH");
    write_checked(base + BankFftScale, 32'(value.fft_scale), refused, "shadow FFT_SCALE");
    for (int i = 0; i < 4; i++) begin
      write_checked(base + BankDelayDiff + 16'(8 * i), value.delay_diff[i][31:0], refused,
                    "shadow delay");
      write_checked(base + BankDelayDiff + 16'(8 * i + 4), 32'(value.delay_diff[i][47:32]), refused,
                    "shadow delay");
      write_checked(base + BankPhaseDiff + 16'(8 * i), value.phase_diff[i][31:0], refused,
                    "shadow phase");
      write_checked(base + BankPhaseDiff + 16'(8 * i + 4), 32'(value.phase_diff[i][47:32]), refused,
                    "shadow phase");
    end
    if (!refused) commit.write_shadow(stream, value);
  endtask

  // Read back the shadow bank and compare it with the mirror
  task check_shadow(int unsigned stream, string when);
    bit [15:0] base;
    bit [31:0] data;
    ebc_pkg::stream_cfg_t want;
    want = commit.shadow_cfg(stream);
    base = bank_base(stream, !commit.active[stream]);
    read(base + BankCtrl, data);
    if (data != ctrl_word(want, want.enable))
      ebc_tb_log::error($sformatf(
                        "%s: stream %0d shadow CTRL reads 0x%08h %s, expected 0x%08h",
                        name,
                        stream,
                        data,
                        when,
                        ctrl_word(
                            want, want.enable
                        )
                        ));
    read(base + BankEpoch, data);
    if (data != 32'(want.epoch))
      ebc_tb_log::error($sformatf(
                        "%s: stream %0d shadow EPOCH reads 0x%08h %s, expected 0x%04h",
                        name,
                        stream,
                        data,
                        when,
                        want.epoch
                        ));
  endtask

  // Check an arm result against the mirror at both ends of the time the check can have used
  local function bit predict(int unsigned seen, int unsigned at_before, int unsigned at_after,
                             string what);
    if (at_before != at_after) begin
      ebc_tb_log::error(
          $sformatf(
          "%s: %s outcome depends on the commit cycle (%0d or %0d)", name, what, at_before, at_after
          ));
      return 1'b0;
    end
    if (seen != at_before) begin
      ebc_tb_log::error($sformatf(
                        "%s: %s returned reason %0d, expected %0d", name, what, seen, at_before));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Arm the shadow banks of streams for count at and return the reason seen
  task arm(bit [3:0] streams, bit [9:0] beams, longint unsigned at, output int unsigned reason);
    longint unsigned time_before;
    longint unsigned time_after;
    bit [31:0] result;
    int unsigned expect_before;
    int unsigned expect_after;
    ebc_pkg::stream_cfg_t old_cfg[4];
    drain_posted();
    read_time(time_before);
    settle(time_before);
    write(RegArmTargets, {6'h0, beams, 12'h0, streams});
    write(RegArmCountLo, at[31:0]);
    write(RegArmCountHi, at[63:32]);
    expect_before = commit.check(streams, beams, at, time_before, time_locked);
    write(RegArmCmd, 32'h1);
    read(RegArmResult, result);
    read_time(time_after);
    expect_after = commit.check(streams, beams, at, time_after, time_locked);
    reason = int'(result[3:0]);
    if (coverage != null) coverage.sample_arm(reason, 1'b0);
    if (result[4]) ebc_tb_log::error($sformatf("%s: ARM_RESULT of an arm has cancel set", name));
    if (!predict(
            reason,
            expect_before,
            expect_after,
            $sformatf(
                "arm of streams %b beams %b at %0d", streams, beams, at)
        ))
      return;
    if (reason != ebc_ref_commit::ReasonOk) begin
      arms_refused++;
      ebc_tb_log::info(
          $sformatf(
          "%s: arm of streams %b at %0d refused with reason %0d", name, streams, at, reason));
      return;
    end
    arms_accepted++;
    for (int s = 0; s < 4; s++) old_cfg[s] = commit.active_cfg(s);
    void'(commit.accept(streams, beams, at));
    for (int s = 0; s < num_streams; s++) begin
      if (streams[s]) land(s, old_cfg[s], commit.shadow_cfg(s), at);
    end
  endtask

  // Tell the model and the run list what changes at count at
  local function void land(int unsigned stream, ebc_pkg::stream_cfg_t old_cfg,
                           ebc_pkg::stream_cfg_t new_cfg, longint unsigned at);
    ebc_tb_stream_run run;
    if (model.pushed_any && model.last_count >= at)
      ebc_tb_log::error($sformatf("%s: model already past landing count %0d", name, at));
    cfg[stream] = new_cfg;
    if (coverage != null) coverage.sample_change(old_cfg, new_cfg);
    if (!old_cfg.enable && !new_cfg.enable) return;
    if (old_cfg.enable && !new_cfg.enable) begin
      model.stop_stream(stream, at);
      if (runs[stream].size() > 0) runs[stream][$].stop = at;
      ebc_tb_log::info($sformatf("%s: stream %0d stops at %0d", name, stream, at));
      return;
    end
    model.start_stream(stream, new_cfg, at);
    if (old_cfg.enable && runs[stream].size() > 0) runs[stream][$].stop = at;
    run = new();
    run.cfg = new_cfg;
    run.start = at;
    runs[stream].push_back(run);
    ebc_tb_log::info($sformatf(
                     "%s: stream %0d %s at %0d (epoch 0x%04h, log2n %0d, format %0d)",
                     name,
                     stream,
                     old_cfg.enable ? "changes" : "starts",
                     at,
                     new_cfg.epoch,
                     new_cfg.log2n,
                     new_cfg.out_fmt
                     ));
  endfunction

  // Cancel the arm at count at and return the reason seen
  task cancel(longint unsigned at, output int unsigned reason);
    longint unsigned time_before;
    longint unsigned time_after;
    bit [31:0] result;
    int unsigned expect_before;
    int unsigned expect_after;
    ebc_ref_arm arm;
    drain_posted();
    read_time(time_before);
    settle(time_before);
    write(RegArmCountLo, at[31:0]);
    write(RegArmCountHi, at[63:32]);
    expect_before = commit.check_cancel(at, time_before);
    write(RegArmCmd, 32'h2);
    read(RegArmResult, result);
    read_time(time_after);
    expect_after = commit.check_cancel(at, time_after);
    reason = int'(result[3:0]);
    if (coverage != null) coverage.sample_arm(reason, 1'b1);
    if (!result[4])
      ebc_tb_log::error($sformatf("%s: ARM_RESULT of a cancel has cancel clear", name));
    if (!predict(reason, expect_before, expect_after, $sformatf("cancel at %0d", at))) return;

    // ARM_REJECT counts refused cancels as well
    if (reason != ebc_ref_commit::ReasonOk) begin
      arms_refused++;
      return;
    end
    arm = commit.take_cancel(at);
    for (int s = 0; s < num_streams; s++) begin
      if (!arm.streams[s]) continue;
      cfg[s] = commit.active_cfg(s);
      if (!model.streams[s].remove_event(at)) continue;
      if (runs[s].size() > 0 && runs[s][$].start == at) void'(runs[s].pop_back());
      if (runs[s].size() > 0 && runs[s][$].stop == at) runs[s][$].stop = '1;
    end
    ebc_tb_log::info($sformatf("%s: arm at %0d cancelled", name, at));
  endtask

  // Mark arms that have started draining, and fail on a release the node made too early
  task settle(longint unsigned now);
    commit.advance(now);
  endtask

  // Wait until no arm names the stream, then check the release and the copy
  task wait_released(int unsigned stream);
    bit [31:0] status;
    bit [31:0] banks;
    longint unsigned now;
    bit released;
    released = 1'b0;
    for (int unsigned i = 0; i < 100000; i++) begin
      read(RegStreamBase + StreamStride * 16'(stream) + StreamStatus, status);
      if (status[5:4] == 2'b00) begin
        released = 1'b1;
        break;
      end
      repeat (64) @(posedge vif.clk);
    end
    if (!released) begin
      ebc_tb_log::error($sformatf("%s: stream %0d never released its arm", name, stream));
      return;
    end
    read_time(now);
    for (int i = commit.arms.size() - 1; i >= 0; i--) begin
      ebc_ref_arm arm;
      arm = commit.arms[i];
      if (!arm.streams[stream]) continue;
      if (now < commit.release_count(arm))
        ebc_tb_log::error($sformatf(
                          "%s: arm at %0d released at T = %0d, before %0d",
                          name,
                          arm.count,
                          now,
                          commit.release_count(
                              arm
                          )
                          ));
      commit.release_arm(arm);
      read(RegActiveBanks, banks);
      for (int s = 0; s < num_streams; s++) begin
        if (!commit.stream_locked(s) && banks[s] != commit.active[s])
          ebc_tb_log::error($sformatf(
                            "%s: ACTIVE_BANKS bit %0d is %b after the release at %0d",
                            name,
                            s,
                            banks[s],
                            arm.count
                            ));
        if (arm.streams[s]) check_shadow(s, "after the release");
      end
    end
  endtask

  // Wait until no arm names one of the beams, then check the release
  task wait_beams_released(bit [9:0] beams);
    bit [31:0] pending;
    bit [31:0] draining;
    bit [31:0] banks;
    bit [9:0] held;
    longint unsigned now;
    bit released;
    held = '0;
    foreach (commit.arms[i]) held |= commit.arms[i].beams & beams;
    if (held == '0) return;

    // Read ARM_PENDING first, so that an arm moving to draining between the reads is still seen
    released = 1'b0;
    for (int unsigned i = 0; i < 100000; i++) begin
      read(RegArmPending, pending);
      read(RegArmDraining, draining);
      if (((pending[25:16] | draining[25:16]) & held) == '0) begin
        released = 1'b1;
        break;
      end
      repeat (64) @(posedge vif.clk);
    end
    if (!released) begin
      ebc_tb_log::error($sformatf("%s: beams 0x%03h never released their arm", name, held));
      return;
    end

    read_time(now);
    for (int i = commit.arms.size() - 1; i >= 0; i--) begin
      ebc_ref_arm arm;
      arm = commit.arms[i];
      if ((arm.beams & held) == '0) continue;
      if (now < commit.release_count(arm))
        ebc_tb_log::error($sformatf("%s: beam arm at %0d released at T = %0d, before %0d", name,
                                    arm.count, now, commit.release_count(arm)));
      commit.release_arm(arm);
    end
    read(RegActiveBanks, banks);
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      if (commit.beam_locked(b) || banks[16+b] == commit.beam_active[b]) continue;
      ebc_tb_log::error($sformatf("%s: ACTIVE_BANKS beam bit %0d is %b after the release", name, b,
                                  banks[16+b]));
    end
  endtask

  // Frame boundary at both lengths and a chunk boundary
  static function longint unsigned landing_grid(int unsigned old_log2n, int unsigned new_log2n);
    longint unsigned grid;
    grid = ebc_pkg::ChunkSamples;
    if ((64'd1 << old_log2n) > grid) grid = 64'd1 << old_log2n;
    if ((64'd1 << new_log2n) > grid) grid = 64'd1 << new_log2n;
    return grid;
  endfunction

  // Wait until the posted table writes are answered, which an ARM_CMD write would also wait for
  task drain_posted();
    bit [31:0] unused;
    bit error;
    if (!posted) return;
    transfer(1'b0, RegTblData, 32'h0, 4'h0, unused, error);
    posted = 1'b0;
  endtask

  // Choose a landing count on a grid, far enough ahead for the guard and held by no other arm
  task next_landing(longint unsigned grid, output longint unsigned at);
    longint unsigned now;
    bit held;
    drain_posted();
    read_time(now);
    at = next_multiple(now + ebc_ref_commit::Guard + ArmMargin, grid);
    do begin
      held = 1'b0;
      foreach (commit.arms[i]) if (commit.arms[i].count == at) held = 1'b1;
      if (held) at += grid;
    end while (held);
  endtask

  // Start streams whose shadow banks are written, together at one count
  task start_streams(int unsigned streams[$], output longint unsigned start);
    bit [3:0] mask;
    int unsigned reason;
    mask = '0;
    foreach (streams[i]) begin
      ebc_pkg::stream_cfg_t value;
      wait_released(streams[i]);
      value = commit.shadow_cfg(streams[i]);
      value.enable = 1'b1;
      value.model_load = 1'b1;
      write_checked(bank_base(streams[i], !commit.active[streams[i]]) + BankCtrl, ctrl_word(
                    value, 1'b1), commit.shadow_write_refused(streams[i]), "shadow CTRL");
      commit.write_shadow(streams[i], value);
      mask[streams[i]] = 1'b1;
    end
    begin
      longint unsigned grid;
      grid = ebc_pkg::ChunkSamples;
      foreach (streams[i]) begin
        longint unsigned stream_grid;
        stream_grid =
            landing_grid(commit.active_cfg(streams[i]).log2n, commit.shadow_cfg(streams[i]).log2n);
        if (stream_grid > grid) grid = stream_grid;
      end
      next_landing(grid, start);
    end
    arm(mask, '0, start, reason);
    if (reason != ebc_ref_commit::ReasonOk) begin
      ebc_tb_log::error($sformatf("%s: start of streams %b at %0d refused", name, mask, start));
      start = '1;
    end
  endtask

  task start_stream(int unsigned stream, ebc_pkg::stream_cfg_t value,
                    output longint unsigned start);
    int unsigned streams[$];
    wait_released(stream);
    write_stream(stream, value);
    streams.push_back(stream);
    start_streams(streams, start);
  endtask

  // Arm new settings of a running stream at count at
  task change_stream(int unsigned stream, ebc_pkg::stream_cfg_t value, longint unsigned at,
                     output int unsigned reason);
    wait_released(stream);
    write_stream(stream, value);
    arm(4'(1 << stream), '0, at, reason);
  endtask

  // Arm a stop of several streams at one frame boundary that the guard allows
  task stop_streams(int unsigned streams[$], output longint unsigned stop);
    bit [3:0] mask;
    longint unsigned grid;
    int unsigned reason;
    mask = '0;
    grid = ebc_pkg::ChunkSamples;
    foreach (streams[i]) wait_released(streams[i]);
    foreach (streams[i]) begin
      ebc_pkg::stream_cfg_t value;
      int unsigned stream;
      stream = streams[i];
      value = commit.shadow_cfg(stream);
      value.enable = 1'b0;
      write_checked(bank_base(stream, !commit.active[stream]) + BankCtrl, ctrl_word(value, 1'b0),
                    commit.shadow_write_refused(stream), "shadow CTRL");
      commit.write_shadow(stream, value);
      mask[stream] = 1'b1;
      if (landing_grid(commit.active_cfg(stream).log2n, value.log2n) > grid)
        grid = landing_grid(commit.active_cfg(stream).log2n, value.log2n);
    end
    next_landing(grid, stop);
    arm(mask, '0, stop, reason);
    if (reason != ebc_ref_commit::ReasonOk) stop = '1;
  endtask

  task stop_stream(int unsigned stream, output longint unsigned stop);
    int unsigned streams[$];
    streams.push_back(stream);
    stop_streams(streams, stop);
  endtask

  // Load phases of the default resampler coefficients, wrapping past the last phase
  task load_resampler(bit [3:0] mask, int unsigned first_phase, int unsigned last_phase);
    if (first_phase > last_phase) begin
      load_resampler(mask, first_phase, ebc_pkg::ResamplerPhases - 1);
      load_resampler(mask, 0, last_phase);
      return;
    end
    load_resampler_run(mask, first_phase, last_phase);
  endtask

  // Load one run of phases, the other words stay cleared
  task load_resampler_run(bit [3:0] mask, int unsigned first_phase, int unsigned last_phase);
    bit refused;
    if (!ebc_tb_coef::load()) return;
    refused = 1'b0;
    for (int s = 0; s < num_streams; s++)
      if (mask[s] && commit.static_table_refused(s)) refused = 1'b1;
    write(RegTblSel, 32'(ebc_pkg::TblResamplerCoef) | (32'(mask) << 4));
    write(RegTblIndex, first_phase * ebc_pkg::ResamplerTaps);
    for (
        int unsigned i = first_phase * ebc_pkg::ResamplerTaps;
        i < (last_phase + 1) * ebc_pkg::ResamplerTaps;
        i++
    ) begin
      int value;
      value = ebc_tb_coef::values[i];
      write_checked(RegTblData, 32'(value) & 32'hFFFF, refused, "resampler coefficient");
      if (refused) continue;
      for (int s = 0; s < num_streams; s++) if (mask[s]) model.streams[s].resampler_coef[i] = value;
    end
  endtask

  // Forget the node state after a core reset
  function void forget(ebc_ref_node model);
    this.model = model;
    commit.reset();
    for (int s = 0; s < 4; s++) begin
      cfg[s] = commit.reset_cfg();
      runs[s].delete();
    end
  endfunction
endclass
