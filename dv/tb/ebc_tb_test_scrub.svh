// Scrubber test

class ebc_tb_test_scrub;
  localparam bit [15:0] RegEccInject = 16'(EBC_ECC_INJECT);
  localparam bit [15:0] RegEccCapture = 16'(EBC_ECC_CAPTURE);
  localparam bit [15:0] RegScrubCfg = 16'(EBC_SCRUB_CFG);
  localparam bit [15:0] RegRamCntBase = 16'h0300;
  localparam bit [15:0] RamCntStride = 16'h0008;
  localparam bit [15:0] CntSec = 16'h0000;
  localparam bit [15:0] CntDed = 16'h0004;
  localparam int unsigned StatusSec = 1;
  localparam int unsigned StatusDed = 2;
  localparam int unsigned Rate = 2;
  localparam int unsigned BitA = 3;
  localparam int unsigned BitB = 9;
  localparam int unsigned PollCycles = 64;

  // One table word with an injected error
  typedef struct {
    ebc_pkg::table_e table_id;
    ebc_pkg::ram_group_e group;
    int unsigned stream;
    int unsigned bank;
    int unsigned index;
    bit [31:0] value;
  } word_t;

  string name;
  longint unsigned seed;
  ebc_tb_env envs[$];
  ebc_tb_env env;
  int unsigned num_streams;
  int unsigned max_log2n;
  word_t single_words[$];

  function new(string name, longint unsigned seed, ebc_tb_env envs[$], int unsigned num_streams,
               int unsigned max_log2n);
    this.name = name;
    this.seed = seed;
    this.envs = envs;
    this.env = envs[0];
    this.num_streams = num_streams;
    this.max_log2n = max_log2n;
  endfunction

  static task run_named(string name, longint unsigned seed, ebc_tb_env envs[$],
                        int unsigned num_streams, int unsigned max_log2n);
    ebc_tb_test_scrub test;
    test = new(name, seed, envs, num_streams, max_log2n);
    test.body();
  endtask

  function longint unsigned nmax();
    return longint'(1) << max_log2n;
  endfunction

  function int unsigned gain_bank_depth();
    return 7 * int'(nmax()) / 8;
  endfunction

  // Words of the RAM that holds a table, and the RAM address of a table index
  function int unsigned depth(ebc_pkg::table_e table_id);
    case (table_id)
      ebc_pkg::TblResamplerCoef: return ebc_pkg::ResamplerPhases;
      ebc_pkg::TblPrototype: return int'(nmax());
      default: return 2 * gain_bank_depth();
    endcase
  endfunction

  function int unsigned ram_address(word_t word);
    case (word.table_id)
      ebc_pkg::TblResamplerCoef: return word.index / ebc_pkg::ResamplerTaps;
      ebc_pkg::TblPrototype:
      return (word.index % int'(nmax())) | ((word.index / int'(nmax())) << max_log2n);
      default: return word.index + word.bank * gain_bank_depth();
    endcase
  endfunction

  // Cycles within which a damaged word must be fixed or reported, from the scrubber document
  function longint unsigned bound(ebc_pkg::table_e table_id);
    return longint'(depth(table_id) + 1) * num_streams * (longint'(1) << Rate) + 16;
  endfunction

  function longint unsigned now_cycles();
    return $time / 16;
  endfunction

  task body();
    if (envs.size() != 1 || num_streams != 4 || max_log2n != 10) begin
      ebc_tb_log::error(
          $sformatf("%s needs the single-node harness with four streams at 1,024 points", name));
      return;
    end
    case (name)
      "top_scrub": test_scrub();
      default: ebc_tb_log::error($sformatf("no scrubber test named %s", name));
    endcase
  endtask

  task bring_up();
    $assertoff;
    #1;
    env.assert_resets();
    repeat (4) @(posedge env.nif.clk_core);
    $asserton;
    env.sink.armed = 1'b1;
    env.power_on();
    env.bring_up();
  endtask

  // Read and write one table word through the window
  task select_word(word_t word);
    env.cp.write(RegTblSel,
                 32'(word.table_id) | (32'(1 << word.stream) << 4) | (32'(word.bank) << 8));
    env.cp.write(RegTblIndex, word.index);
  endtask

  task read_word(word_t word, output bit [31:0] value, output bit ded);
    env.cp.drain_posted();
    select_word(word);
    env.cp.transfer(1'b0, RegTblData, 32'h0, 4'h0, value, ded);
  endtask

  task write_word(word_t word, bit [31:0] value);
    select_word(word);
    env.cp.write_checked(RegTblData, value, 1'b0, "table word");
    env.cp.drain_posted();
  endtask

  // Rewrite a word with its own value while the injection is on
  task inject(inout word_t word, input bit double_bit);
    bit [31:0] value;
    bit ded;
    read_word(word, value, ded);
    if (ded)
      ebc_tb_log::error($sformatf(
                        "%s: word %0d of table %0d reads PSLVERR before the injection",
                        name,
                        word.index,
                        word.table_id
                        ));
    word.value = value;
    env.cp.write(RegEccInject,
                 (32'(BitB) << 16) | (32'(BitA) << 6) | (32'(double_bit) << 5) |
                 (32'(word.group) << 1) | 32'h1);
    write_word(word, value);
    env.cp.write(RegEccInject, 32'h0);
    ebc_tb_log::info($sformatf(
                     "%s: %s error injected into table %0d stream %0d bank %0d index %0d",
                     name,
                     double_bit ? "double-bit" : "single-bit",
                     word.table_id,
                     word.stream,
                     word.bank,
                     word.index
                     ));
  endtask

  function word_t make_word(ebc_pkg::table_e table_id, int unsigned stream, int unsigned bank,
                            int unsigned index);
    word_t word;
    word.table_id = table_id;
    word.group = table_id == ebc_pkg::TblResamplerCoef ? ebc_pkg::RamResCoef :
        table_id == ebc_pkg::TblPrototype ? ebc_pkg::RamPrototype : ebc_pkg::RamGain;
    word.stream = stream;
    word.bank = bank;
    word.index = index;
    word.value = '0;
    return word;
  endfunction

  task read_ram_counter(ebc_pkg::ram_group_e group, bit [15:0] offset,
                        output longint unsigned value);
    env.cp.read_counter(RegRamCntBase + RamCntStride * 16'(group) + offset, value);
  endtask

  // Inject a double-bit error and wait until the capture names it
  task check_double(inout word_t word);
    longint unsigned started;
    longint unsigned elapsed;
    longint unsigned ded_before;
    longint unsigned ded_after;
    bit [31:0] capture;
    bit [31:0] status;
    bit found;

    read_ram_counter(word.group, CntDed, ded_before);
    env.cp.write(RegEccCapture, 32'h0);
    env.cp.write(RegStatus, 32'(1) << StatusDed);
    inject(word, 1'b1);
    started = now_cycles();
    found   = 1'b0;

    // Other words with a double-bit error can be captured first, so clear those and poll on
    while (now_cycles() - started <= bound(
        word.table_id
    )) begin
      env.cp.read(RegEccCapture, capture);
      if (capture[31]) begin
        if (capture[23:20] == 4'(word.group) && capture[19:0] == 20'(ram_address(word))) begin
          found = 1'b1;
          break;
        end
        env.cp.write(RegEccCapture, 32'h0);
      end
      repeat (PollCycles) @(posedge env.nif.clk_core);
    end
    elapsed = now_cycles() - started;
    if (!found) begin
      ebc_tb_log::error($sformatf(
                        "%s: double-bit error of group %0d address %0d not captured within %0d cycles",
                        name,
                        word.group,
                        ram_address(
                            word
                        ),
                        bound(
                            word.table_id
                        )
                        ));
      return;
    end
    ebc_tb_log::info($sformatf(
                     "%s: group %0d address %0d captured after %0d cycles, bound %0d",
                     name,
                     word.group,
                     ram_address(
                         word
                     ),
                     elapsed,
                     bound(
                         word.table_id
                     )
                     ));

    // Check the counter, the status bit and the interrupt
    read_ram_counter(word.group, CntDed, ded_after);
    if (ded_after <= ded_before)
      ebc_tb_log::error($sformatf(
                        "%s: DED counter of group %0d stays at %0d", name, word.group, ded_after));
    env.cp.read(RegStatus, status);
    if (!status[StatusDed])
      ebc_tb_log::error($sformatf("%s: STATUS.ded is clear after a double-bit error", name));
    if (env.cp.vif.irq !== 1'b1)
      ebc_tb_log::error($sformatf("%s: the interrupt is low after a double-bit error", name));
  endtask

  // Repair a word by writing it again, all taps of a coefficient phase
  task repair(word_t word);
    if (word.table_id == ebc_pkg::TblResamplerCoef) begin
      word_t tap_word;
      tap_word = word;
      for (int unsigned tap = 0; tap < ebc_pkg::ResamplerTaps; tap++) begin
        tap_word.index = (word.index / ebc_pkg::ResamplerTaps) * ebc_pkg::ResamplerTaps + tap;
        write_word(tap_word, env.model.streams[word.stream].resampler_coef[tap_word.index]);
      end
    end else begin
      write_word(word, word.value);
    end
  endtask

  task test_scrub();
    longint unsigned start;
    longint unsigned scrub_on;
    longint unsigned sec_before[ebc_pkg::NumRamGroups];
    longint unsigned sec_fixed[ebc_pkg::NumRamGroups];
    longint unsigned sec_after[ebc_pkg::NumRamGroups];
    longint unsigned wait_cycles;
    int unsigned running[$];
    int unsigned stopped[$];
    ebc_pkg::ram_group_e groups[3];
    word_t word;
    bit [31:0] value;
    bit ded;

    groups = '{ebc_pkg::RamResCoef, ebc_pkg::RamPrototype, ebc_pkg::RamGain};
    bring_up();
    env.cp.write(RegScrubCfg, 32'h0);
    env.cp.write(RegIrqMask, 32'(1) << StatusDed);
    foreach (groups[g]) read_ram_counter(groups[g], CntSec, sec_before[groups[g]]);

    // Single-bit errors in words that the datapath reads and in words it never reads
    single_words.push_back(make_word(
                           ebc_pkg::TblResamplerCoef, 0, 0, 256 * ebc_pkg::ResamplerTaps + 5));
    single_words.push_back(make_word(ebc_pkg::TblResamplerCoef, 1, 0, 500 * ebc_pkg::ResamplerTaps
                           ));
    single_words.push_back(make_word(ebc_pkg::TblPrototype, 1, 0, 3 * int'(nmax()) + 100));
    single_words.push_back(make_word(ebc_pkg::TblPrototype, 2, 0, 6 * int'(nmax()) + 7));
    single_words.push_back(make_word(ebc_pkg::TblGain, 2, 0, 50));
    foreach (single_words[i]) begin
      word = single_words[i];
      inject(word, 1'b0);
      single_words[i] = word;
    end

    // Run three streams, stream 3 stays stopped so that its static tables can be repaired
    for (int s = 0; s < 3; s++) begin
      env.cp.write_stream(s, env.stream_cfg(s, ebc_pkg::FmtC8, 16'h0500 + s));
      running.push_back(s);
    end
    env.cp.start_streams(running, start);
    env.wait_count(start + 2 * nmax());

    // Scrub from here on, and inject the double-bit errors one at a time
    env.cp.write(RegScrubCfg, Rate);
    scrub_on = now_cycles();
    ebc_tb_log::info($sformatf("%s: scrubbing one step every %0d cycles", name, 1 << Rate));

    word = make_word(ebc_pkg::TblPrototype, 3, 0, 5 * int'(nmax()) + 300);
    check_double(word);
    repair(word);
    word = make_word(ebc_pkg::TblResamplerCoef, 3, 0, 700 * ebc_pkg::ResamplerTaps + 3);
    check_double(word);
    repair(word);
    env.cp.wait_released(0);
    word = make_word(ebc_pkg::TblGain, 0, 1, 20);
    check_double(word);
    repair(word);

    // A single-bit error in a running stream's shadow gain bank
    word = make_word(ebc_pkg::TblGain, 1, 1, 30);
    inject(word, 1'b0);
    single_words.push_back(word);

    // Wait for the longest bound, then every single-bit error must be gone
    wait_cycles = bound(ebc_pkg::TblGain);
    ebc_tb_log::info($sformatf("%s: waiting %0d cycles for the write-backs", name, wait_cycles));
    repeat (wait_cycles) @(posedge env.nif.clk_core);
    foreach (groups[g]) read_ram_counter(groups[g], CntSec, sec_fixed[groups[g]]);
    foreach (single_words[i]) begin
      read_word(single_words[i], value, ded);
      if (ded || value != single_words[i].value)
        ebc_tb_log::error($sformatf(
                          "%s: word %0d of table %0d stream %0d reads 0x%08h (PSLVERR %b), written 0x%08h",
                          name,
                          single_words[i].index,
                          single_words[i].table_id,
                          single_words[i].stream,
                          value,
                          ded,
                          single_words[i].value
                          ));
    end
    repeat (4 * nmax()) @(posedge env.nif.clk_core);
    foreach (groups[g]) begin
      read_ram_counter(groups[g], CntSec, sec_after[groups[g]]);
      ebc_tb_log::info($sformatf(
                       "%s: group %0d SEC counter %0d before, %0d after the wait, %0d at the end",
                       name,
                       groups[g],
                       sec_before[groups[g]],
                       sec_fixed[groups[g]],
                       sec_after[groups[g]]
                       ));
      if (sec_fixed[groups[g]] <= sec_before[groups[g]])
        ebc_tb_log::error($sformatf("%s: no single-bit error counted in group %0d", name, groups[g]
                          ));
      if (sec_after[groups[g]] != sec_fixed[groups[g]])
        ebc_tb_log::error(
            $sformatf(
            "%s: group %0d still counts single-bit errors after the bound", name, groups[g]));
    end

    // Start stream 3 and compare the outputs of every stream with the model
    env.cp.write_stream(3, env.stream_cfg(3, ebc_pkg::FmtC8, 16'h0503));
    stopped.push_back(3);
    env.cp.start_streams(stopped, start);
    env.wait_count(start + 10 * nmax());
    env.finish(8, 8);
    ebc_tb_log::info($sformatf("%s: scrubbing ran for %0d cycles", name, now_cycles() - scrub_on));
  endtask
endclass
