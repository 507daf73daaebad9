// Counter set testbench

`timescale 1ns / 1ps

module tb_counters #(
    parameter int unsigned NumStreams         = 4,
    parameter bit          BeamEnable         = 1'b1,
    parameter bit          SpectrometerEnable = 1'b1,
    parameter string       Config             = "default"
);

  import ebc_pkg::*;

  localparam string UnitName = "counters";
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam longint unsigned CountMax = 64'hFFFF_FFFF;
  localparam int unsigned IngestDelay = 2;
  localparam int unsigned RandomCycles = 40_000;

  typedef enum int {
    KindNode,
    KindArmReject,
    KindStream,
    KindSpec,
    KindRam,
    KindRingStream,
    KindLink,
    KindStreamIngest
  } kind_e;

  typedef struct {
    string       name;
    int unsigned addr;
    kind_e       kind;
    int          index;
    int          sub;
    int          partner;
  } counter_t;

  // Declare the clock, reset and ports
  logic                              clk = 1'b0;
  logic                              rst_n = 1'b1;
  logic           [            15:0] addr = '0;
  logic           [            15:0] addr_held = '0;
  logic                              clear = 1'b0;
  timebase_t                         time_base = '0;
  logic           [  NumStreams-1:0] pending = '0;
  count_t         [  NumStreams-1:0] at = '0;
  logic           [  NumStreams-1:0] enable_cur = '0;
  logic           [  NumStreams-1:0] enable_next = '0;
  logic                              arm_reject = 1'b0;
  ingest_status_t                    ingest_status = '0;
  stream_events_t [  NumStreams-1:0] stream_events = '0;
  ecc_event_t     [NumRamGroups-1:0] ecc = '0;
  link_events_t   [    NumLinks-1:0] link_events = '0;
  beam_events_t   [  NumStreams-1:0] beam_events = '0;
  logic           [    NumLinks-1:0] beam_drop = '0;
  logic                              hit;
  logic           [            31:0] rdata;

  always #5 clk = ~clk;

  ebc_counters #(
      .NumStreams        (NumStreams),
      .BeamEnable        (BeamEnable),
      .SpectrometerEnable(SpectrometerEnable)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .addr_i          (addr),
      .clear_i         (clear),
      .time_i          (time_base),
      .stream_pending_i(pending),
      .stream_at_i     (at),
      .enable_cur_i    (enable_cur),
      .enable_next_i   (enable_next),
      .arm_reject_i    (arm_reject),
      .ingest_status_i (ingest_status),
      .stream_events_i (stream_events),
      .ecc_i           (ecc),
      .link_events_i   (link_events),
      .beam_events_i   (beam_events),
      .beam_drop_i     (beam_drop),
      .hit_o           (hit),
      .rdata_o         (rdata)
  );

  // Hold the counter list and the model
  counter_t                                 counters      [          $];
  int                                       by_addr       [int unsigned];
  longint unsigned                          model         [          $];
  bit              [                   2:0] ingest_history[IngestDelay]  [NumStreams];
  int unsigned                              register_words[int unsigned];
  logic            [$bits(dut.count_q)-1:0] preset_all;

  `include "tb_register_table.svh"
  `include "tb_case.svh"

  // Split NAME[i] into its base and index, -1 without an index
  function automatic void split_name(string name, output string base, output int index);
    base  = name;
    index = -1;
    for (int k = 0; k < name.len(); k++) begin
      if (name[k] == "[") begin
        base  = name.substr(0, k - 1);
        index = name.substr(k + 1, name.len() - 2).atoi();
        return;
      end
    end
  endfunction

  function automatic int find(string base, string names[$]);
    foreach (names[k]) begin
      if (names[k] == base) begin
        return k;
      end
    end
    return -1;
  endfunction

  // Name each counter's event from its register name
  function automatic bit decode(ref counter_t c);
    string base;
    int index;
    int sub;
    string names_node[$] = '{
        "CNT_FILLED",
        "CNT_STALE",
        "CNT_OUT_OF_WINDOW",
        "CNT_INGEST_OVERFLOW",
        "CNT_LOSS_OF_LOCK"
    };
    string names_stream[$] = '{
        "CNT_CLAMP",
        "CNT_JUMP",
        "CNT_FFT_OVERFLOW",
        "CNT_REQUANT_SAT",
        "CNT_OUT_DROP"
    };
    string names_spec[$] = '{"CNT_SPEC_DUMP", "CNT_SPEC_DROP"};
    string names_ram[$] = '{"CNT_SEC", "CNT_DED"};
    string names_ring[$] = '{"CNT_BLANK", "CNT_TAG_MISS", "CNT_BEAM_SAT"};
    string names_link[$] = '{
        "CNT_LINK_DROP_CRC",
        "CNT_LINK_DROP_LATE",
        "CNT_LINK_DROP_EARLY",
        "CNT_LINK_DROP_MISMATCH",
        "CNT_LINK_DROP_HOPS",
        "CNT_LINK_DROP_RX_FULL",
        "CNT_LINK_SKIP_SENT",
        "CNT_LINK_GENERATED",
        "CNT_LINK_TX_FLITS",
        "CNT_LINK_CYCLES",
        "CNT_LINK_BEAM_OUT_DROP",
        "CNT_LINK_BLANK",
        "CNT_LINK_TAG_MISS"
    };
    string names_ingest[$] = '{"CNT_STREAM_FILLED", "CNT_STREAM_STALE", "CNT_STREAM_OUT_OF_WINDOW"};
    split_name(c.name, base, index);
    c.partner = -1;
    c.index   = index;
    if (index < 0) begin
      c.index = 0;
      sub = find(base, names_node);
      if (sub >= 0) begin
        c.kind = KindNode;
        c.sub  = sub;
        return 1'b1;
      end
      c.kind = KindArmReject;
      c.sub  = 0;
      return base == "CNT_ARM_REJECT";
    end
    sub = find(base, names_stream);
    c.kind = KindStream;
    if (sub < 0) begin
      sub = find(base, names_spec);
      c.kind = KindSpec;
    end
    if (sub < 0) begin
      sub = find(base, names_ram);
      c.kind = KindRam;
    end
    if (sub < 0) begin
      sub = find(base, names_ring);
      c.kind = KindRingStream;
    end
    if (sub < 0) begin
      sub = find(base, names_link);
      c.kind = KindLink;
    end
    if (sub < 0) begin
      sub = find(base, names_ingest);
      c.kind = KindStreamIngest;
    end
    c.sub = sub;
    return sub >= 0;
  endfunction

  // Take the counters from the register table
  task automatic load_table();
    load_regs();
    foreach (regs[r]) begin
      counter_t c;
      register_words[regs[r].addr] = 1;
      if (regs[r].access != "RC" || regs[r].name == "ECC_CAPTURE") begin
        continue;
      end
      c.name = regs[r].name;
      c.addr = regs[r].addr;
      if (!decode(c)) begin
        $fatal(1, "no event known for counter %s", c.name);
      end
      if (regs[r].reset != 0) begin
        $fatal(1, "counter %s has a nonzero reset value", c.name);
      end
      by_addr[c.addr] = counters.size();
      counters.push_back(c);
    end
    foreach (counters[k]) begin
      if (counters[k].kind == KindLink && counters[k].sub == 8) begin
        counters[k].partner = by_addr[counters[k].addr+4];
        counters[by_addr[counters[k].addr+4]].partner = k;
      end
    end
    $display("  loaded %0d counters", counters.size());
  endtask

  // Tell whether a stream runs at count T
  function automatic bit running(int s);
    if (pending[s] && time_base.count >= at[s]) begin
      return enable_next[s];
    end
    return enable_cur[s];
  endfunction

  function automatic bit fires(int k, bit [2:0] ingest_late[NumStreams]);
    counter_t c;
    c = counters[k];
    unique case (c.kind)
      KindNode: begin
        unique case (c.sub)
          0: return ingest_status.filled;
          1: return ingest_status.stale;
          2: return ingest_status.out_of_window;
          3: return ingest_status.overflow;
          default: return ingest_status.loss_of_lock;
        endcase
      end
      KindArmReject: return arm_reject;
      KindStream: begin
        unique case (c.sub)
          0: return stream_events[c.index].clamp;
          1: return stream_events[c.index].jump;
          2: return stream_events[c.index].fft_overflow;
          3: return stream_events[c.index].requant_sat;
          default: return stream_events[c.index].out_drop;
        endcase
      end
      KindSpec:
      return c.sub == 0 ? stream_events[c.index].spec_dump : stream_events[c.index].spec_drop;
      KindRam: return c.sub == 0 ? ecc[c.index].sec : ecc[c.index].ded;
      KindRingStream: begin
        unique case (c.sub)
          0: return beam_events[c.index].blank;
          1: return beam_events[c.index].tag_miss;
          default: return beam_events[c.index].beam_sat;
        endcase
      end
      KindLink: begin
        if (c.sub < NumDropCauses) return link_events[c.index].drop[c.sub];
        unique case (c.sub)
          6: return link_events[c.index].skip_sent;
          7: return link_events[c.index].generated;
          8: return link_events[c.index].tx_flit;
          9: return 1'b1;
          10: return beam_drop[c.index];
          11: return link_events[c.index].blank;
          default: return link_events[c.index].tag_miss;
        endcase
      end
      default: return ingest_late[c.index][c.sub];
    endcase
  endfunction

  // Advance the model over the coming clock edge
  function automatic void model_step();
    bit [2:0] ingest_late[NumStreams];
    bit [2:0] ingest_now [NumStreams];
    bit       cleared    [         $];
    ingest_late = ingest_history[IngestDelay-1];
    for (int s = 0; s < NumStreams; s++) begin
      ingest_now[s] = running(s) ?
          {ingest_status.out_of_window, ingest_status.stale, ingest_status.filled} : 3'b000;
    end
    for (int d = IngestDelay - 1; d > 0; d--) begin
      ingest_history[d] = ingest_history[d-1];
    end
    ingest_history[0] = ingest_now;
    foreach (counters[k]) begin
      bit hit_now;
      bit event_now;
      hit_now = clear && (addr_held == 16'(counters[k].addr) ||
                          (counters[k].partner >= 0 &&
                           addr_held == 16'(counters[counters[k].partner].addr)));
      event_now = fires(k, ingest_late);
      if (hit_now) begin
        model[k] = longint'(event_now);
      end else if (event_now && model[k] < CountMax) begin
        model[k]++;
      end
    end
  endfunction

  // Check the decode and the word of the held address in this cycle, then take one clock
  task automatic tick();
    #1;
    if (by_addr.exists(32'(addr_held))) begin
      if (!hit) begin
        fail($sformatf("%s at 0x%04x is not decoded", counters[by_addr[32'(addr_held)]].name,
                       addr_held));
      end
      if (rdata != 32'(model[by_addr[32'(addr_held)]])) begin
        fail($sformatf("%s reads 0x%08x, model 0x%08x", counters[by_addr[32'(addr_held)]].name,
                       rdata, model[by_addr[32'(addr_held)]]));
      end
    end else begin
      if (hit) begin
        fail($sformatf("address 0x%04x is decoded but is not a counter", addr_held));
      end
      if (rdata != '0) begin
        fail($sformatf("address 0x%04x is not a counter but reads 0x%08x", addr_held, rdata));
      end
    end
    model_step();
    addr_held = addr;
    @(negedge clk);
  endtask

  task automatic quiet();
    clear = 1'b0;
    arm_reject = 1'b0;
    ingest_status = '0;
    stream_events = '0;
    ecc = '0;
    link_events = '0;
    beam_events = '0;
    beam_drop = '0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) tick();
  endtask

  // Read every counter, one per cycle, with the events quiet
  task automatic sweep();
    quiet();
    foreach (counters[k]) begin
      addr = 16'(counters[k].addr);
      tick();
    end
    idle(2);
  endtask

  task automatic clear_all();
    quiet();
    foreach (counters[k]) begin
      addr  = 16'(counters[k].addr);
      clear = 1'b1;
      tick();
    end
    tick();
    clear = 1'b0;
    idle(IngestDelay + 1);
  endtask

  // Drive the event of counter k for this cycle
  task automatic set_event(int k, bit focus = 1'b1);
    counter_t c;
    c = counters[k];
    unique case (c.kind)
      KindNode: begin
        unique case (c.sub)
          0: ingest_status.filled = 1'b1;
          1: ingest_status.stale = 1'b1;
          2: ingest_status.out_of_window = 1'b1;
          3: ingest_status.overflow = 1'b1;
          default: ingest_status.loss_of_lock = 1'b1;
        endcase
      end
      KindArmReject: arm_reject = 1'b1;
      KindStream: begin
        unique case (c.sub)
          0: stream_events[c.index].clamp = 1'b1;
          1: stream_events[c.index].jump = 1'b1;
          2: stream_events[c.index].fft_overflow = 1'b1;
          3: stream_events[c.index].requant_sat = 1'b1;
          default: stream_events[c.index].out_drop = 1'b1;
        endcase
      end
      KindSpec: begin
        if (c.sub == 0) stream_events[c.index].spec_dump = 1'b1;
        else stream_events[c.index].spec_drop = 1'b1;
      end
      KindRam: begin
        if (c.sub == 0) ecc[c.index].sec = 1'b1;
        else ecc[c.index].ded = 1'b1;
        ecc[c.index].addr = 20'($urandom());
      end
      KindRingStream: begin
        unique case (c.sub)
          0: beam_events[c.index].blank = 1'b1;
          1: beam_events[c.index].tag_miss = 1'b1;
          default: beam_events[c.index].beam_sat = 1'b1;
        endcase
      end
      KindLink: begin
        if (c.sub < NumDropCauses) link_events[c.index].drop[c.sub] = 1'b1;
        else if (c.sub == 6) link_events[c.index].skip_sent = 1'b1;
        else if (c.sub == 7) link_events[c.index].generated = 1'b1;
        else if (c.sub == 8) link_events[c.index].tx_flit = 1'b1;
        else if (c.sub == 10) beam_drop[c.index] = 1'b1;
        else if (c.sub == 11) link_events[c.index].blank = 1'b1;
        else if (c.sub == 12) link_events[c.index].tag_miss = 1'b1;
      end
      default: begin
        if (focus) begin
          pending = '0;
          enable_cur = '0;
          enable_cur[c.index] = 1'b1;
        end
        unique case (c.sub)
          0: ingest_status.filled = 1'b1;
          1: ingest_status.stale = 1'b1;
          default: ingest_status.out_of_window = 1'b1;
        endcase
      end
    endcase
  endtask

  // Check the reset values and the decoded addresses
  task automatic test_reset_and_map();
    int unsigned decoded;
    begin_test("reset_and_map");
    if ($bits(dut.count_q) != 32 * counters.size()) begin
      fail($sformatf(
           "the RTL holds %0d counter bits, the register map has %0d counters",
           $bits(
               dut.count_q
           ),
           counters.size()
           ));
    end
    sweep();
    decoded = 0;
    // Scan every word, one per clock
    for (int unsigned word = 0; word < 16'h1000; word += 4) begin
      addr = 16'(word);
      tick();
      #0.001;
      if (hit) begin
        decoded++;
      end
      if (hit != by_addr.exists(word)) begin
        fail($sformatf(
             "address 0x%04x decoded %0d, register map says %0d", word, hit, by_addr.exists(word)));
      end
      if (hit && !register_words.exists(word)) begin
        fail($sformatf("address 0x%04x is decoded but not in the register map", word));
      end
    end
    for (int unsigned word = 0; word < 16'h1000; word++) begin
      if (word % 4 == 0) begin
        continue;
      end
      addr = 16'(word);
      tick();
      #0.001;
      if (hit) begin
        fail($sformatf("unaligned address 0x%04x is decoded", word));
      end
    end
    $display("  %0d counter addresses decoded, %0d in the register map", decoded, counters.size());
    addr = '0;
    tick();
    end_test("reset_and_map");
  endtask

  // Fire each event alone and read every counter
  task automatic test_each_counter();
    begin_test("each_counter");
    foreach (counters[k]) begin
      int times;
      if (counters[k].kind == KindLink && counters[k].sub == 9) begin
        continue;
      end
      times = $urandom_range(1, 4);
      repeat (times) begin
        quiet();
        set_event(k);
        addr = 16'(counters[k].addr);
        tick();
        quiet();
        tick();
      end
      idle(IngestDelay);
      addr = 16'(counters[k].addr);
      idle(2);
      #1;
      if (rdata != 32'(times)) begin
        fail($sformatf("%s reads %0d after %0d events", counters[k].name, rdata, times));
      end
      tick();
    end
    sweep();
    pending = '0;
    enable_cur = '0;
    clear_all();
    sweep();
    end_test("each_counter");
  endtask

  // Race a clear against the counter's own event
  task automatic test_clear_race();
    begin_test("clear_race");
    foreach (counters[k]) begin
      if (counters[k].kind == KindLink && counters[k].sub == 9) begin
        continue;
      end
      quiet();
      addr = 16'(counters[k].addr);
      repeat (3) begin
        set_event(k);
        tick();
      end
      quiet();
      idle(IngestDelay);

      // Clear in the cycle in which the event reaches the counter
      if (counters[k].kind == KindStreamIngest) begin
        set_event(k);
        tick();
        quiet();
        tick();
      end else begin
        set_event(k);
      end
      clear = 1'b1;
      tick();
      quiet();
      tick();
      #1;
      if (rdata != 1) begin
        fail($sformatf("%s reads %0d after a clear that met its event", counters[k].name, rdata));
      end
      tick();

      // Clear with no event present
      clear = 1'b1;
      tick();
      quiet();
      idle(IngestDelay);
      #1;
      if (rdata != 0) begin
        fail($sformatf("%s reads %0d after a clear with no event", counters[k].name, rdata));
      end
      tick();
    end
    sweep();
    end_test("clear_race");
  endtask

  // Saturate every counter and clear it from there
  task automatic test_saturation();
    longint unsigned presets[3] = '{64'hFFFF_FFF0, 64'hFFFF_FFFE, 64'hFFFF_FFFF};
    begin_test("saturation");
    foreach (presets[p]) begin
      quiet();
      enable_cur = '1;
      pending = '0;
      idle(IngestDelay + 1);
      for (int k = 0; k < counters.size(); k++) begin
        preset_all[32*k+:32] = 32'(presets[p]);
      end
      // Mute the step checks, which a forced jump would trip
      $assertoff(0, dut);
      force dut.count_q = preset_all;
      @(negedge clk);
      release dut.count_q;
      foreach (model[k]) begin
        model[k] = presets[p];
      end
      foreach (ingest_history[d, s]) begin
        ingest_history[d][s] = '0;
      end
      model_step();
      @(negedge clk);
      $asserton(0, dut);
      repeat (40) begin
        foreach (counters[k]) begin
          if ($urandom_range(0, 3) != 0) begin
            set_event(k);
          end
        end
        enable_cur = '1;
        pending = '0;
        addr = 16'(counters[$urandom_range(0, counters.size()-1)].addr);
        tick();
        quiet();
      end
      idle(IngestDelay);
      sweep();
      foreach (counters[k]) begin
        if (model[k] != CountMax) begin
          fail($sformatf("%s did not reach saturation from 0x%08x", counters[k].name, presets[p]));
        end
      end

      // Clear a saturated counter with and without its event
      foreach (counters[k]) begin
        addr = 16'(counters[k].addr);
        tick();
        if ($urandom_range(0, 1) == 0) begin
          set_event(k);
        end
        clear = 1'b1;
        tick();
        quiet();
      end
      idle(IngestDelay);
      sweep();
      clear_all();
    end
    enable_cur = '0;
    end_test("saturation");
  endtask

  // Move landings across T for the stream ingest counters
  task automatic test_landing();
    begin_test("landing");
    quiet();
    for (int round = 0; round < 200; round++) begin
      int unsigned offset;
      time_base.count = {$urandom(), $urandom()};
      if ($urandom_range(0, 3) == 0) begin
        time_base.count[31:0] = 32'hFFFF_FFF0 + 32'($urandom_range(0, 15));
      end
      for (int s = 0; s < NumStreams; s++) begin
        offset = $urandom_range(0, 24);
        at[s]  = time_base.count + count_t'(offset);
        if ($urandom_range(0, 4) == 0) begin
          at[s] = {$urandom(), $urandom()};
        end
        pending[s] = $urandom_range(0, 3) != 0;
        enable_cur[s] = 1'($urandom());
        enable_next[s] = !enable_cur[s];
      end
      repeat (32) begin
        ingest_status.filled = 1'($urandom());
        ingest_status.stale = 1'($urandom());
        ingest_status.out_of_window = 1'($urandom());
        addr = 16'(counters[$urandom_range(0, counters.size()-1)].addr);
        tick();
        if ($urandom_range(0, 6) < 4) begin
          time_base.count++;
        end
      end
    end
    quiet();
    idle(IngestDelay);
    sweep();
    clear_all();
    end_test("landing");
  endtask

  // Run random events, clears and landings
  task automatic test_random();
    int unsigned all_words[$];
    begin_test("random");
    foreach (register_words[word]) begin
      all_words.push_back(word);
    end
    time_base.count = {$urandom(), $urandom()};
    for (int unsigned run = 0; run < RandomCycles; run++) begin
      int density;
      density = (run / 2000) % 4;
      quiet();
      foreach (counters[k]) begin
        if ($urandom_range(0, 15) < density * 4 && counters[k].kind != KindStreamIngest) begin
          set_event(k, 1'b0);
        end
      end
      if ($urandom_range(0, 63) == 0) begin
        for (int s = 0; s < NumStreams; s++) begin
          pending[s] = 1'($urandom());
          at[s] = time_base.count + count_t'($urandom_range(0, 40));
          enable_cur[s] = 1'($urandom());
          enable_next[s] = 1'($urandom());
        end
      end
      if ($urandom_range(0, 3) == 0) begin
        addr = 16'(counters[$urandom_range(0, counters.size()-1)].addr);
      end else if ($urandom_range(0, 3) == 0) begin
        addr = 16'(all_words[$urandom_range(0, all_words.size()-1)]);
      end
      clear = $urandom_range(0, 7) == 0;
      tick();
      if ($urandom_range(0, 6) < 4) begin
        time_base.count++;
      end
    end
    quiet();
    idle(IngestDelay);
    sweep();
    end_test("random");
  endtask

  initial begin
    $display("counters_%s: NumStreams %0d BeamEnable %0d SpectrometerEnable %0d", Config,
             NumStreams, BeamEnable, SpectrometerEnable);
    load_table();
    foreach (counters[k]) begin
      model.push_back(0);
    end
    foreach (ingest_history[d, s]) begin
      ingest_history[d][s] = '0;
    end
    time_base.locked = 1'b1;
    time_base.count  = 64'd1000;

    // Start reset high, so that every flop sees its falling edge
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tick();

    if (case_on("reset_and_map")) test_reset_and_map();
    if (case_on("each_counter")) test_each_counter();
    if (case_on("clear_race")) test_clear_race();
    if (case_on("saturation")) test_saturation();
    if (case_on("landing")) test_landing();
    if (case_on("random")) test_random();
    case_check($sformatf("counters_%s", Config));

    if (errors == 0) begin
      $display("TEST counters_%s.all PASS", Config);
    end else begin
      $display("TEST counters_%s.all FAIL (%0d errors)", Config, errors);
    end
    $finish;
  end

endmodule
