// Control-processor model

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
  ebc_pkg::stream_cfg_t cfg[4];
  ebc_tb_stream_run runs[4][$];

  function new(string name, virtual ebc_tb_apb_if vif, int unsigned num_streams,
               int unsigned max_log2n);
    this.name = name;
    this.vif = vif;
    this.num_streams = num_streams;
    this.max_log2n = max_log2n;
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
    if (error) ebc_tb_log::error($sformatf("%s: write 0x%08h to 0x%04h returned PSLVERR", name,
                                           data, address));
  endtask

  task write_expect_error(bit [15:0] address, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] unused;
    bit error;
    transfer(1'b1, address, data, strobe, unused, error);
    if (!error) ebc_tb_log::error($sformatf("%s: write to 0x%04h with strobes %b was accepted",
                                            name, address, strobe));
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
  task poll(bit [15:0] address, bit [31:0] mask, bit [31:0] value, int unsigned limit,
            string what);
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
    nmax = 1 << max_log2n;
    write(RegTblSel, 32'(ebc_pkg::TblPrototype) | (32'(mask) << 4));
    for (int unsigned k = first_tap; k <= last_tap; k++) begin
      write(RegTblIndex, k * nmax);
      for (int unsigned j = 0; j < branches; j++) begin
        int value;
        value = prototype_value(k - first_tap, j, nmax, last_tap - first_tap + 1);
        write(RegTblData, 32'(value) & 32'h3FFFF);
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
    prng = new(seed);
    write(RegTblSel, 32'(ebc_pkg::TblGain) | (32'(mask) << 4) | (32'(bank) << 8));
    write(RegTblIndex, 0);
    for (int unsigned c = 0; c < channels; c++) begin
      int re;
      int im;
      re = 192 + int'(prng.below(129));
      im = int'(prng.below(97)) - 48;
      write(RegTblData, {16'(im), 16'(re)});
      for (int s = 0; s < num_streams; s++) if (mask[s]) model.set_gain(s, bank, c, re, im);
    end
  endtask

  // Write the active bank of a stopped stream, enable last
  task write_stream(int unsigned stream, ebc_pkg::stream_cfg_t value);
    bit [15:0] bank;
    bank = RegStreamBase + StreamStride * stream + StreamBank0;
    write(bank + BankCtrl, ctrl_word(value, 1'b0));
    write(bank + BankEpoch, 32'(value.epoch));
    write(bank + BankFftScale, 32'(value.fft_scale));
    for (int i = 0; i < 4; i++) begin
      write(bank + BankDelayDiff + 16'(8 * i), value.delay_diff[i][31:0]);
      write(bank + BankDelayDiff + 16'(8 * i + 4), 32'(value.delay_diff[i][47:32]));
      write(bank + BankPhaseDiff + 16'(8 * i), value.phase_diff[i][31:0]);
      write(bank + BankPhaseDiff + 16'(8 * i + 4), 32'(value.phase_diff[i][47:32]));
    end
    cfg[stream] = value;
  endtask

  static function bit [31:0] ctrl_word(ebc_pkg::stream_cfg_t value, bit enable);
    return {24'h0, value.model_load, value.dither, value.out_fmt == ebc_pkg::FmtC4,
            value.log2n, enable};
  endfunction

  // Enable streams whose banks are written, away from a grid edge so that the start is known
  task start_streams(int unsigned streams[$], output longint unsigned start);
    bit refused[$];
    longint unsigned time_before;
    longint unsigned time_after;
    longint unsigned expected;
    forever begin
      read_time(time_before);
      expected = next_multiple(time_before + StartLead, StartGrid);
      if (expected - StartLead - time_before >= 64 + 8 * streams.size()) break;
      repeat (64) @(posedge vif.clk);
    end
    foreach (streams[i]) begin
      bit [31:0] unused;
      bit error;
      transfer(1'b1, RegStreamBase + StreamStride * streams[i] + StreamBank0 + BankCtrl,
               ctrl_word(cfg[streams[i]], 1'b1), 4'hF, unused, error);
      refused[i] = error;
      if (error)
        ebc_tb_log::error($sformatf("%s: enable of stopped stream %0d returned PSLVERR", name,
                                    streams[i]));
    end
    read_time(time_after);
    if (next_multiple(time_after + StartLead, StartGrid) != expected)
      ebc_tb_log::error($sformatf("%s: start count is ambiguous (%0d, %0d)", name, time_before,
                                  time_after));
    if (model.pushed_any && model.last_count >= expected)
      ebc_tb_log::error($sformatf("%s: model already past start count %0d", name, expected));
    foreach (streams[i]) begin
      ebc_tb_stream_run run;
      int unsigned stream;
      stream = streams[i];
      if (refused[i]) continue;
      cfg[stream].enable = 1'b1;
      model.start_stream(stream, cfg[stream], expected);
      run = new();
      run.cfg = cfg[stream];
      run.start = expected;
      runs[stream].push_back(run);
      ebc_tb_log::info($sformatf("%s: stream %0d starts at %0d (epoch 0x%04h, format %0d)", name,
                                 stream, expected, cfg[stream].epoch, cfg[stream].out_fmt));
    end
    start = expected;
  endtask

  task start_stream(int unsigned stream, ebc_pkg::stream_cfg_t value,
                    output longint unsigned start);
    int unsigned streams[$];
    write_stream(stream, value);
    streams.push_back(stream);
    start_streams(streams, start);
  endtask

  task stop_stream(int unsigned stream, output longint unsigned stop);
    bit [31:0] unused;
    bit error;
    longint unsigned time_before;
    longint unsigned time_after;
    longint unsigned expected;
    bit [31:0] status;

    // Wait until the start has drained, a stop is refused while it is pending
    forever begin
      read(RegStreamBase + StreamStride * stream, status);
      if (status[2:1] == 2'b00) break;
      repeat (256) @(posedge vif.clk);
    end
    forever begin
      read_time(time_before);
      expected = next_multiple(time_before + StartLead, StartGrid);
      if (expected - StartLead - time_before >= 64) break;
      repeat (64) @(posedge vif.clk);
    end
    transfer(1'b1, RegStreamBase + StreamStride * stream + StreamBank0 + BankCtrl,
             ctrl_word(cfg[stream], 1'b0), 4'hF, unused, error);
    read_time(time_after);
    stop = '1;
    if (error) begin
      ebc_tb_log::error($sformatf("%s: clearing the enable of stream %0d returned PSLVERR", name,
                                  stream));
      return;
    end
    if (next_multiple(time_after + StartLead, StartGrid) != expected)
      ebc_tb_log::error($sformatf("%s: stop count of stream %0d is ambiguous", name, stream));
    cfg[stream].enable = 1'b0;
    model.stop_stream(stream, expected);
    if (runs[stream].size() > 0) runs[stream][$].stop = expected;
    stop = expected;
    ebc_tb_log::info($sformatf("%s: stream %0d stops at %0d", name, stream, expected));
  endtask

  // Forget the node state time_after a core reset
  function void forget(ebc_ref_node model);
    this.model = model;
    for (int s = 0; s < 4; s++) begin
      cfg[s] = '0;
      runs[s].delete();
    end
  endfunction
endclass
