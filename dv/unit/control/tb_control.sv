// Control block testbench

module tb_control #(
    parameter int unsigned NumStreams         = 4,
    parameter int unsigned MaxLog2N           = 13,
    parameter int unsigned SkewRows           = 1024,
    parameter bit          BeamEnable         = 1'b1,
    parameter bit          SpectrometerEnable = 1'b1,
    parameter string       Config             = "default"
);

  import ebc_pkg::*;

  localparam string UnitName = "control";
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned Nmax = 2 ** MaxLog2N;
  localparam longint unsigned Drain = 8 * Nmax;
  localparam int unsigned DedLastCounter = 5 + 5 * NumStreams + 2 * NumRamGroups - 1;
  localparam int unsigned StreamRamGroups = 7;
  localparam int unsigned BeamBankWords = 32;
  localparam int unsigned BeamTargets = ((1 << NumBeams) - 1) << 16;
  localparam int unsigned DelayLimit = 15000 < 16 * SkewRows - 2740 ?
      (15000 < 6 * Nmax - 2228 ? 15000 : 6 * Nmax - 2228) :
      (16 * SkewRows - 2740 < 6 * Nmax - 2228 ? 16 * SkewRows - 2740 : 6 * Nmax - 2228);

  // Clock, reset and ports
  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic                              psel = 1'b0;
  logic                              penable = 1'b0;
  logic                              pwrite = 1'b0;
  logic           [            15:0] paddr = '0;
  logic           [            31:0] pwdata = '0;
  logic           [             3:0] pstrb = '0;
  logic           [             2:0] pprot = '0;
  logic                              pready;
  logic           [            31:0] prdata;
  logic                              pslverr;
  logic                              irq;
  timebase_t                         time_base = '0;
  logic                              ram_ready = 1'b0;
  ingest_cfg_t                       ingest_cfg;
  ingest_status_t                    ingest_status = '0;
  stream_sw_t     [  NumStreams-1:0] stream_sw;
  beam_sw_t       [    NumBeams-1:0] beam_sw;
  logic           [            15:0] node_id;
  tbl_req_t                          tbl_req;
  tbl_rsp_t                          tbl_rsp = '0;
  stream_events_t [  NumStreams-1:0] stream_events = '0;
  ecc_event_t     [NumRamGroups-1:0] ecc;
  ecc_event_t     [  NumStreams-1:0] ram_ecc            [         NumRamGroups] = '{default: '0};
  ecc_inject_t                       inject;
  ring_cfg_t                         ring_cfg;
  link_events_t   [    NumLinks-1:0] link_events = '0;
  beam_events_t   [  NumStreams-1:0] beam_events = '0;
  logic           [    NumLinks-1:0] beam_drop = '0;
  bit                                active_bank        [MaxStreams + NumBeams];

  always #8 clk = ~clk;

  ebc_control #(
      .NumStreams        (NumStreams),
      .MaxLog2N          (MaxLog2N),
      .SkewRows          (SkewRows),
      .BeamEnable        (BeamEnable),
      .SpectrometerEnable(SpectrometerEnable)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .irq_o          (irq),
      .time_i         (time_base),
      .ram_ready_i    (ram_ready),
      .ingest_cfg_o   (ingest_cfg),
      .ingest_status_i(ingest_status),
      .stream_sw_o    (stream_sw),
      .beam_sw_o      (beam_sw),
      .node_id_o      (node_id),
      .tbl_req_o      (tbl_req),
      .tbl_rsp_i      (tbl_rsp),
      .stream_events_i(stream_events),
      .ecc_i          (ecc),
      .inject_o       (inject),
      .ring_cfg_o     (ring_cfg),
      .link_events_i  (link_events),
      .beam_events_i  (beam_events),
      .beam_drop_i    (beam_drop)
  );

  // Gather the RAM errors as the top level does, merging the streams of groups 0 to 6
  for (genvar g = 0; g < NumRamGroups; g++) begin : g_ecc
    if (g < StreamRamGroups) begin : g_merge
      ebc_ecc_merge #(
          .NumSources(NumStreams)
      ) u_merge (
          .clk_i   (clk),
          .rst_ni  (rst_n),
          .events_i(ram_ecc[g]),
          .event_o (ecc[g])
      );
    end else begin : g_single
      assign ecc[g] = ram_ecc[g][0];
    end
  end

  `include "tb_register_table.svh"

  int                 by_addr                 [int unsigned];
  int unsigned        by_name                 [string];
  logic        [31:0] mirror                  [int unsigned];

  // Table responder state
  logic        [31:0] table_mem               [longint];
  bit                 table_ded               [longint];
  int                 responder_min_delay = 0;
  int                 responder_max_delay = 6;
  bit                 responder_hold = 1'b0;
  int                 transactions = 0;
  tbl_req_t           transaction_log         [$];
  int                 relock_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && ingest_cfg.relock) begin
      relock_pulses <= relock_pulses + 1;
    end
  end

  // Index the register table by address and name
  task automatic load_table();
    load_regs();
    foreach (regs[k]) begin
      by_addr[regs[k].addr] = k;
      by_name[regs[k].name] = regs[k].addr;
    end
  endtask

  function automatic int unsigned addr_of(string name);
    if (!by_name.exists(name)) begin
      $fatal(1, "register %s is not in the table", name);
    end
    return by_name[name];
  endfunction

  function automatic void reset_mirror();
    foreach (regs[k]) begin
      mirror[regs[k].addr] = regs[k].reset;
    end
    foreach (active_bank[t]) begin
      active_bank[t] = 1'b0;
    end
  endfunction

  `include "tb_apb.svh"
  `include "tb_case.svh"

  // Keep the mirror of every RW register written
  function automatic void register_written(logic [15:0] addr, logic [31:0] data);
    if (by_addr.exists(32'(addr)) && regs[by_addr[32'(addr)]].access == "RW") begin
      mirror[32'(addr)] = data & regs[by_addr[32'(addr)]].mask;
    end
  endfunction

  // Copy a released beam bank into the other bank of the mirror
  function automatic void release_beam_bank(int n);
    int unsigned base;
    base = 32'h2000 + 32'h100 * n + 32'h80 * active_bank[MaxStreams+n];
    active_bank[MaxStreams+n] = !active_bank[MaxStreams+n];
    for (int word = 0; word < BeamBankWords; word++) begin
      if (by_addr.exists(base + 4 * word)) begin
        mirror[base+4*word] = mirror[(base+4*word)^32'h80];
      end
    end
  endfunction

  task automatic check_mirror(input int unsigned addr);
    check(16'(addr), mirror[addr], regs[by_addr[addr]].name);
  endtask

  // Check every register but the tables and the cycle counters against the mirror
  task automatic check_all_mirrors();
    foreach (regs[k]) begin
      if (regs[k].access != "TBL" && !is_cycle_counter(k)) begin
        check_mirror(regs[k].addr);
      end
    end
  endtask

  // Answer table requests after a random delay
  function automatic longint table_key(tbl_req_t req, int stream);
    return (longint'(req.table_id) << 40) | (longint'(stream) << 32) | (longint'(req.bank) << 24)
           | longint'(req.index);
  endfunction

  initial begin : responder
    forever begin
      @(negedge clk);
      tbl_rsp = '0;
      if (rst_n && tbl_req.req && !responder_hold) begin
        tbl_req_t held;
        int       stream;
        int       delay;
        longint   key;
        held  = tbl_req;
        delay = $urandom_range(responder_min_delay, responder_max_delay);
        repeat (delay) begin
          @(negedge clk);
          if (tbl_req !== held) begin
            fail("table request changed before its ack");
          end
        end
        stream = 0;
        for (int s = 0; s < MaxStreams; s++) begin
          if (held.streams[s]) begin
            stream = s;
          end
        end
        key = table_key(held, stream);
        if (held.write) begin
          table_mem[key] = held.wdata;
        end else begin
          tbl_rsp.rdata = table_mem.exists(key) ? table_mem[key] : 32'hdead_0000 | 32'(held.index);
          tbl_rsp.ded   = table_ded.exists(key);
        end
        tbl_rsp.ack = 1'b1;
        transactions++;
        transaction_log.push_back(held);
        @(negedge clk);
        tbl_rsp = '0;
        if (tbl_req.req) begin
          fail("table request still high after its ack");
        end
      end
    end
  end

  // Pulse events for one cycle
  task automatic pulse_stream(input int s, input int which);
    stream_events[s] = stream_events_t'(5'b10000 >> which);
    @(negedge clk);
    stream_events = '0;
  endtask

  task automatic pulse_spec(input int s, input bit drop);
    stream_events[s].spec_dump = !drop;
    stream_events[s].spec_drop = drop;
    @(negedge clk);
    stream_events = '0;
  endtask

  task automatic pulse_ingest(input int which);
    ingest_status = '0;
    unique case (which)
      0: ingest_status.filled = 1'b1;
      1: ingest_status.stale = 1'b1;
      2: ingest_status.out_of_window = 1'b1;
      3: ingest_status.overflow = 1'b1;
      default: ingest_status.loss_of_lock = 1'b1;
    endcase
    @(negedge clk);
    ingest_status = '0;
  endtask

  task automatic pulse_ecc(input int g, input bit ded, input logic [19:0] addr);
    ram_ecc[g][0].sec  = !ded;
    ram_ecc[g][0].ded  = ded;
    ram_ecc[g][0].addr = addr;
    @(negedge clk);
    ram_ecc = '{default: '0};
  endtask

  task automatic set_ded(input int g, input int instance_index, input logic [19:0] addr);
    ram_ecc[g][instance_index].ded  = 1'b1;
    ram_ecc[g][instance_index].addr = addr;
  endtask

  function automatic logic [31:0] capture_word(int g, int instance_index, logic [19:0] addr);
    return 32'h8000_0000 | (32'(instance_index) << 24) | (32'(g) << 20) | 32'(addr);
  endfunction

  // Expected settings of a stream from the mirror
  function automatic stream_cfg_t expected_cfg(int s, int bank);
    stream_cfg_t cfg;
    logic [31:0] ctrl;
    ctrl = mirror[addr_of($sformatf("STREAM_CTRL[%0d][%0d]", s, bank))];
    cfg = '0;
    cfg.enable = ctrl[0];
    cfg.log2n = ctrl[4:1];
    cfg.out_fmt = out_fmt_e'(ctrl[5]);
    cfg.dither = ctrl[6];
    cfg.model_load = ctrl[7];
    cfg.gain_bank = ctrl[8];
    cfg.epoch = mirror[addr_of($sformatf("STREAM_EPOCH[%0d][%0d]", s, bank))][15:0];
    cfg.fft_scale = mirror[addr_of($sformatf("STREAM_FFT_SCALE[%0d][%0d]", s, bank))][12:0];
    for (int i = 0; i < 4; i++) begin
      cfg.delay_diff[i] = {
        mirror[addr_of($sformatf("STREAM_DELAY_DIFF_HI[%0d][%0d][%0d]", s, bank, i))][15:0],
        mirror[addr_of($sformatf("STREAM_DELAY_DIFF_LO[%0d][%0d][%0d]", s, bank, i))]
      };
      cfg.phase_diff[i] = {
        mirror[addr_of($sformatf("STREAM_PHASE_DIFF_HI[%0d][%0d][%0d]", s, bank, i))][15:0],
        mirror[addr_of($sformatf("STREAM_PHASE_DIFF_LO[%0d][%0d][%0d]", s, bank, i))]
      };
    end
    return cfg;
  endfunction

  function automatic beam_cfg_t expected_beam(int n, int bank);
    beam_cfg_t cfg;
    logic [31:0] ctrl;
    ctrl = mirror[addr_of($sformatf("BEAM_CTRL[%0d][%0d]", n, bank))];
    cfg = '0;
    cfg.role = beam_role_e'(ctrl[1:0]);
    cfg.dir = ring_dir_e'(ctrl[2]);
    cfg.out_fmt = out_fmt_e'(ctrl[3]);
    cfg.epoch = mirror[addr_of($sformatf("BEAM_EPOCH[%0d][%0d]", n, bank))][15:0];
    cfg.launch_delay = mirror[addr_of($sformatf("BEAM_LAUNCH_DELAY[%0d][%0d]", n, bank))][15:0];
    cfg.deadline = mirror[addr_of($sformatf("BEAM_DEADLINE[%0d][%0d]", n, bank))][15:0];
    for (int s = 0; s < NumStreams; s++) begin
      cfg.phase_step[s] = mirror[addr_of($sformatf("BEAM_PHASE_STEP[%0d][%0d][%0d]", n, bank, s))];
      cfg.phase[s] = mirror[addr_of($sformatf("BEAM_PHASE[%0d][%0d][%0d]", n, bank, s))];
    end
    return cfg;
  endfunction

  // Check the settings outputs against the mirror
  task automatic check_settings(input string what);
    for (int s = 0; s < NumStreams; s++) begin
      if (stream_sw[s].next !== expected_cfg(s, !active_bank[s])) begin
        fail($sformatf("%s: stream %0d next settings differ", what, s));
      end
      if (stream_sw[s].cur !== expected_cfg(s, active_bank[s])) begin
        fail($sformatf("%s: stream %0d active settings differ", what, s));
      end
    end
    for (int n = 0; n < NumBeams; n++) begin
      if (BeamEnable) begin
        if (beam_sw[n].pending !== 1'b0 || beam_sw[n].cur !== expected_beam(
                n, active_bank[MaxStreams+n]
            ) || beam_sw[n].next !== expected_beam(
                n, !active_bank[MaxStreams+n]
            )) begin
          fail($sformatf("%s: beam %0d settings differ", what, n));
        end
      end else if (beam_sw[n] !== '0) begin
        fail($sformatf("%s: beam %0d settings not zero without beams", what, n));
      end
    end
    if (node_id !== mirror[addr_of("NODE_ID")][15:0]) begin
      fail($sformatf("%s: node_id_o differs", what));
    end
    if (ring_cfg.hop_limit !== mirror[addr_of("RING_CFG")][7:0]) begin
      fail($sformatf("%s: ring_cfg_o differs", what));
    end
  endtask

  // First access after reset
  task automatic test_first_access();
    logic            [31:0] rdata;
    bit                     err;
    int                     waits;
    longint unsigned        commit;
    begin_test("first_access");
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    apb(1'b0, 16'h0000, '0, 4'h0, rdata, err, waits, commit);
    if (rdata !== 32'hebc0_0100 || err || waits != 1) begin
      fail($sformatf("first read after reset: data %h err %0d wait cycles %0d", rdata, err, waits));
    end
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    apb(1'b1, 16'(addr_of("NODE_ID")), 32'h0000_5a5a, 4'hf, rdata, err, waits, commit);
    if (err || waits != 1) begin
      fail($sformatf("first write after reset: err %0d wait cycles %0d", err, waits));
    end
    check(16'(addr_of("NODE_ID")), 32'h0000_5a5a, "after the first write");
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    end_test("first_access");
  endtask

  // Reset values of every register
  task automatic test_reset_values();
    begin_test("reset_values");
    reset_mirror();
    foreach (regs[k]) begin
      if (regs[k].access != "TBL" && !is_cycle_counter(k)) begin
        check(16'(regs[k].addr), regs[k].reset, regs[k].name);
      end
    end
    check_settings("after reset");
    if (ingest_cfg.playout !== 6'd32 || ingest_cfg.lol_limit !== 16'd256 || ingest_cfg.relock !== 1'b0) begin
      fail("ingest settings after reset");
    end
    if (inject !== '0 || tbl_req.req !== 1'b0 || irq !== 1'b0) begin
      fail("outputs after reset");
    end
    end_test("reset_values");
  endtask

  // Access types of the plain registers
  task automatic test_access_types();
    logic            [31:0] rdata;
    logic            [31:0] result_before;
    logic            [31:0] status_before;
    logic            [31:0] status_after;
    bit                     err;
    bit                     ready_before;
    int                     waits;
    longint unsigned        commit;
    begin_test("access_types");
    foreach (regs[k]) begin
      logic [31:0] value;
      if (regs[k].directed) begin
        continue;
      end
      value = $urandom();
      unique case (regs[k].access)
        "RW": begin
          wr(16'(regs[k].addr), value);
          check_mirror(regs[k].addr);
        end
        "RO": begin
          wr(16'(regs[k].addr), ~regs[k].reset);
          check(16'(regs[k].addr), regs[k].reset, regs[k].name);
        end
        "RC": begin
          wr(16'(regs[k].addr), value);
          check(16'(regs[k].addr), '0, regs[k].name);
        end
        default: fail($sformatf("unexpected access %s of %s", regs[k].access, regs[k].name));
      endcase
    end
    check_settings("after random writes");
    if (inject.enable !== mirror[addr_of(
            "ECC_INJECT"
        )][0] || inject.group !== mirror[addr_of(
            "ECC_INJECT"
        )][4:1] || inject.double_bit !== mirror[addr_of(
            "ECC_INJECT"
        )][5] || inject.bit_a !== mirror[addr_of(
            "ECC_INJECT"
        )][15:6] || inject.bit_b !== mirror[addr_of(
            "ECC_INJECT"
        )][25:16]) begin
      fail("inject_o differs from ECC_INJECT");
    end
    foreach (regs[k]) begin
      if (regs[k].access == "RW" && !regs[k].directed) begin
        wr(16'(regs[k].addr), regs[k].reset);
      end
    end
    check_settings("after restore");

    // End the RAM clear for the ARM_CMD write, which waits for it
    ready_before = ram_ready;
    ram_ready = 1'b1;
    rd(16'(addr_of("ARM_RESULT")), result_before);
    rd(16'(addr_of("STATUS")), status_before);
    apb(1'b1, 16'(addr_of("ARM_CMD")), 32'h3, 4'hf, rdata, err, waits, commit);
    if (!err || waits != 1) begin
      fail($sformatf("ARM_CMD with arm and cancel set: err %0d wait cycles %0d", err, waits));
    end
    idle(8);
    check(16'(addr_of("ARM_RESULT")), result_before, "after ARM_CMD with arm and cancel set");
    check(16'(addr_of("ARM_PENDING")), '0, "after ARM_CMD with arm and cancel set");
    check(16'(addr_of("ARM_DRAINING")), '0, "after ARM_CMD with arm and cancel set");
    rd(16'(addr_of("STATUS")), status_after);
    if (status_after[9] !== status_before[9]) begin
      fail("STATUS.arm_reject changed after ARM_CMD with arm and cancel set");
    end
    ram_ready = ready_before;
    end_test("access_types");
  endtask

  // Unmapped and unaligned addresses
  task automatic test_unmapped();
    int tried = 0;
    begin_test("unmapped");
    while (tried < 1500) begin
      logic [15:0] addr;
      logic [31:0] data;
      addr = 16'($urandom());
      if (tried < 300) begin
        addr[15:13] = 3'b000;
      end
      if (by_addr.exists(32'(addr))) begin
        continue;
      end
      tried++;
      if ($urandom_range(0, 1)) begin
        wr(addr, $urandom(), 1'b1);
      end else begin
        rd(addr, data, 1'b1);
        if (data !== '0) begin
          fail($sformatf("unmapped read %h returned %h", addr, data));
        end
      end
    end
    check_all_mirrors();
    end_test("unmapped");
  endtask

  // Refuse an arm that names a target this build does not have
  task automatic refuse_missing_target(input logic [31:0] targets, input string what);
    count_t      at;
    logic [31:0] status;
    at = expected_start(time_base.count);
    wr(16'(addr_of("ARM_TARGETS")), targets);
    wr(16'(addr_of("ARM_COUNT_LO")), at[31:0]);
    wr(16'(addr_of("ARM_COUNT_HI")), at[63:32]);
    wr(16'(addr_of("ARM_CMD")), 32'h1);
    check(16'(addr_of("ARM_RESULT")), 32'h2, what);
    check(16'(addr_of("ARM_PENDING")), '0, what);
    rd(16'(addr_of("STATUS")), status);
    if (!status[9]) begin
      fail($sformatf("%s: STATUS.arm_reject clear", what));
    end
    wr(16'(addr_of("STATUS")), 32'h200);

    // Write the shadow epoch of stream 0, which the refusal must leave unlocked
    wr(16'(addr_of($sformatf("STREAM_EPOCH[0][%0d]", !active_bank[0]))), 32'(targets[15:0]));
  endtask

  // Registers and targets of the default build that this build leaves out
  task automatic test_absent_registers();
    reg_entry_t          full        [$];
    int unsigned         absent      [$];
    bit                  ready_before;
    timebase_t           time_before;
    int                  refusals;
    read_table("full_regs", full);
    foreach (full[k]) begin
      if (!by_addr.exists(full[k].addr)) begin
        absent.push_back(full[k].addr);
      end
    end
    if (absent.size() == 0) begin
      $display("control_%s: absent_registers has nothing to check, this build has every register",
               Config);
      return;
    end
    begin_test("absent_registers");
    $display("control_%s: %0d registers of the default build are absent", Config, absent.size());

    // Refuse reads and writes of every absent register
    foreach (absent[k]) begin
      logic [31:0] data;
      wr(16'(absent[k]), $urandom(), 1'b1);
      rd(16'(absent[k]), data, 1'b1);
      if (data !== '0) begin
        fail($sformatf("absent register %h read %h", absent[k], data));
      end
    end
    check_all_mirrors();

    // Refuse arms that name a stream or a beam that is not built
    ready_before = ram_ready;
    time_before = time_base;
    ram_ready = 1'b1;
    time_base.locked = 1'b1;
    time_base.count = 64'd1_000_000;
    refusals = 0;
    wr(16'(addr_of("CNT_ARM_REJECT")), '0);
    for (int s = NumStreams; s < MaxStreams; s++) begin
      $display("control_%s: arm naming stream %0d", Config, s);
      refuse_missing_target(32'(1) << s, $sformatf("arm of stream %0d alone", s));
      refuse_missing_target((32'(1) << s) | 32'h1, $sformatf("arm of streams 0 and %0d", s));
      refusals += 2;
    end
    if (!BeamEnable) begin
      $display("control_%s: arm naming stream 0 and a beam", Config);
      refuse_missing_target(32'h1 | (32'h1 << 16), "arm of stream 0 and beam 0");
      refuse_missing_target(32'h1 | (32'(1) << (15 + NumBeams)),
                            "arm of stream 0 and the last beam");
      refusals += 2;
    end
    check(16'(addr_of("CNT_ARM_REJECT")), 32'(refusals), "refused arms");
    wr(16'(addr_of("CNT_ARM_REJECT")), '0);
    mirror[addr_of("ARM_RESULT")] = 32'h2;
    check(16'(addr_of("ARM_DRAINING")), '0, "after the refused arms");
    wr(16'(addr_of($sformatf("STREAM_EPOCH[0][%0d]", !active_bank[0]))), '0);
    check_settings("after the refused arms");
    ram_ready = ready_before;
    time_base = time_before;
    end_test("absent_registers");
  endtask

  // Writes with a strobe low
  task automatic test_strobe();
    int start;
    begin_test("strobe");
    start = transactions;
    foreach (regs[k]) begin
      logic            [31:0] rdata;
      bit                     err;
      int                     waits;
      longint unsigned        commit;
      logic            [ 3:0] strb;
      if ($urandom_range(0, 3) != 0 && regs[k].access != "TBL") begin
        continue;
      end
      strb = 4'($urandom_range(0, 14));
      apb(1'b1, 16'(regs[k].addr), $urandom(), strb, rdata, err, waits, commit);
      if (!err) begin
        fail($sformatf("write with strobe %b to %s accepted", strb, regs[k].name));
      end
    end
    if (transactions != start) begin
      fail("a write with a strobe low reached the table bus");
    end
    check_all_mirrors();
    end_test("strobe");
  endtask

  // Transfers with no idle cycle between them
  task automatic test_back_to_back();
    int unsigned plain[$];
    begin_test("back_to_back");
    foreach (regs[k]) begin
      if (regs[k].access == "RW" && !regs[k].directed) begin
        plain.push_back(regs[k].addr);
      end
    end
    for (int n = 0; n < 400; n++) begin
      int unsigned            addr;
      logic            [31:0] rdata;
      bit                     err;
      int                     waits;
      longint unsigned        commit;
      addr = plain[$urandom_range(0, plain.size()-1)];
      if ($urandom_range(0, 1)) begin
        logic [31:0] value;
        value = $urandom();
        apb(1'b1, 16'(addr), value, 4'hf, rdata, err, waits, commit);
        if (!err) begin
          mirror[addr] = value & regs[by_addr[addr]].mask;
        end
      end else begin
        apb(1'b0, 16'(addr), '0, 4'h0, rdata, err, waits, commit);
        if (rdata !== mirror[addr]) begin
          fail($sformatf("back-to-back read %h: %h, expected %h", addr, rdata, mirror[addr]));
        end
      end
      if (err || waits != 1) begin
        fail($sformatf("back-to-back transfer %h: err %0d wait cycles %0d", addr, err, waits));
      end
    end
    check_settings("after back-to-back writes");
    foreach (plain[k]) begin
      wr(16'(plain[k]), regs[by_addr[plain[k]]].reset);
    end
    end_test("back_to_back");
  endtask

  // Ingest settings
  task automatic test_ingest_cfg();
    int unsigned addr;
    begin_test("ingest_cfg");
    addr = addr_of("INGEST_CFG");
    for (int p = 49; p < 64; p++) begin
      wr(16'(addr), (32'(p) | 32'h0005_0000), 1'b1);
    end
    check_mirror(addr);
    for (int p = 0; p < 2; p++) begin
      wr(16'(addr), 32'(p) | 32'h0005_0000, 1'b1);
    end
    check_mirror(addr);
    for (int p = 2; p <= 48; p += 7) begin
      wr(16'(addr), 32'(p) | (32'($urandom_range(0, 65535)) << 16) | 32'hffc0);
      check_mirror(addr);
      if (ingest_cfg.playout !== 6'(p) || ingest_cfg.lol_limit !== mirror[addr][31:16]) begin
        fail("ingest_cfg_o differs from INGEST_CFG");
      end
    end
    wr(16'(addr), regs[by_addr[addr]].reset);
    check(16'(addr_of("RELOCK")), '0, "RELOCK");
    end_test("ingest_cfg");
  endtask

  // Sticky status and interrupt masking
  task automatic fire_status(input int bit_index);
    int s;
    s = $urandom_range(0, NumStreams - 1);
    unique case (bit_index)
      0: pulse_ingest(4);
      1: pulse_ecc($urandom_range(0, NumRamGroups - 1), 1'b0, 20'($urandom()));
      2: pulse_ecc($urandom_range(0, NumRamGroups - 1), 1'b1, 20'($urandom()));
      3: pulse_stream(s, 2);
      4: pulse_stream(s, 3);
      5: pulse_stream(s, 4);
      6: pulse_stream(s, 0);
      7: pulse_stream(s, 1);
      default: pulse_ingest(3);
    endcase
  endtask

  task automatic test_status_irq();
    int unsigned status;
    int unsigned mask;
    begin_test("status_irq");
    status = addr_of("STATUS");
    mask   = addr_of("IRQ_MASK");
    for (int b = 0; b < 9; b++) begin
      fire_status(b);
      idle(3);
      check(16'(status), 32'(1) << b, "after one event");
      if (irq !== 1'b0) begin
        fail("interrupt with the mask clear");
      end
      wr(16'(mask), ~(32'(1) << b));
      idle(3);
      if (irq !== 1'b0) begin
        fail($sformatf("interrupt of bit %0d with its mask bit clear", b));
      end
      wr(16'(mask), 32'(1) << b);
      idle(3);
      if (irq !== 1'b1) begin
        fail($sformatf("no interrupt for bit %0d", b));
      end
      wr(16'(status), ~(32'(1) << b));
      check(16'(status), 32'(1) << b, "after clearing other bits");
      wr(16'(status), 32'(1) << b);
      check(16'(status), '0, "after W1C");
      idle(3);
      if (irq !== 1'b0) begin
        fail($sformatf("interrupt of bit %0d after clearing", b));
      end
    end

    // Clear and set in one cycle
    fork
      wr(16'(status), 32'h1ff);
      begin
        @(negedge clk);
        pulse_stream(0, 2);
      end
    join
    check(16'(status), 32'h8, "event in the clearing cycle");
    wr(16'(status), 32'h1ff);
    wr(16'(mask), '0);
    check(16'(status), '0, "after clearing all");
    end_test("status_irq");
  endtask

  // Counters
  function automatic bit is_cycle_counter(int k);
    int l;
    return $sscanf(regs[k].name, "CNT_LINK_CYCLES[%d]", l) == 1;
  endfunction

  // Stream ingest counters count only for a running stream, test-counters covers them
  function automatic bit is_counter(int k);
    return regs[k].access == "RC" && regs[k].name != "ECC_CAPTURE" && !is_cycle_counter(k) &&
        regs[k].name.substr(0, 10) != "CNT_STREAM_";
  endfunction

  task automatic pulse_link(input int l, input int which);
    link_events = '0;
    if (which < NumDropCauses) begin
      link_events[l].drop[which] = 1'b1;
    end else if (which == 6) begin
      link_events[l].skip_sent = 1'b1;
    end else if (which == 7) begin
      link_events[l].generated = 1'b1;
    end else begin
      link_events[l].tx_flit = 1'b1;
    end
    @(negedge clk);
    link_events = '0;
  endtask

  task automatic pulse_beam(input int s, input int which);
    beam_events[s] = beam_events_t'(3'b100 >> which);
    @(negedge clk);
    beam_events = '0;
  endtask

  task automatic fire_counter(input string name);
    int s;
    int g;
    if (name == "CNT_FILLED") pulse_ingest(0);
    else if (name == "CNT_STALE") pulse_ingest(1);
    else if (name == "CNT_OUT_OF_WINDOW") pulse_ingest(2);
    else if (name == "CNT_INGEST_OVERFLOW") pulse_ingest(3);
    else if (name == "CNT_LOSS_OF_LOCK") pulse_ingest(4);
    else if (name == "CNT_ARM_REJECT") begin
      bit ready;
      ready = ram_ready;
      ram_ready = 1'b1;
      wr(16'(addr_of("ARM_TARGETS")), '0);
      wr(16'(addr_of("ARM_CMD")), 32'h1);
      ram_ready = ready;
    end else if ($sscanf(name, "CNT_CLAMP[%d]", s) == 1) pulse_stream(s, 0);
    else if ($sscanf(name, "CNT_JUMP[%d]", s) == 1) pulse_stream(s, 1);
    else if ($sscanf(name, "CNT_FFT_OVERFLOW[%d]", s) == 1) pulse_stream(s, 2);
    else if ($sscanf(name, "CNT_REQUANT_SAT[%d]", s) == 1) pulse_stream(s, 3);
    else if ($sscanf(name, "CNT_OUT_DROP[%d]", s) == 1) pulse_stream(s, 4);
    else if ($sscanf(name, "CNT_SPEC_DUMP[%d]", s) == 1) pulse_spec(s, 1'b0);
    else if ($sscanf(name, "CNT_SPEC_DROP[%d]", s) == 1) pulse_spec(s, 1'b1);
    else if ($sscanf(name, "CNT_SEC[%d]", g) == 1) pulse_ecc(g, 1'b0, '0);
    else if ($sscanf(name, "CNT_DED[%d]", g) == 1) pulse_ecc(g, 1'b1, '0);
    else if ($sscanf(name, "CNT_BLANK[%d]", s) == 1) pulse_beam(s, 0);
    else if ($sscanf(name, "CNT_TAG_MISS[%d]", s) == 1) pulse_beam(s, 1);
    else if ($sscanf(name, "CNT_BEAM_SAT[%d]", s) == 1) pulse_beam(s, 2);
    else if ($sscanf(name, "CNT_LINK_DROP_CRC[%d]", g) == 1) pulse_link(g, 0);
    else if ($sscanf(name, "CNT_LINK_DROP_LATE[%d]", g) == 1) pulse_link(g, 1);
    else if ($sscanf(name, "CNT_LINK_DROP_EARLY[%d]", g) == 1) pulse_link(g, 2);
    else if ($sscanf(name, "CNT_LINK_DROP_MISMATCH[%d]", g) == 1) pulse_link(g, 3);
    else if ($sscanf(name, "CNT_LINK_DROP_HOPS[%d]", g) == 1) pulse_link(g, 4);
    else if ($sscanf(name, "CNT_LINK_DROP_RX_FULL[%d]", g) == 1) pulse_link(g, 5);
    else if ($sscanf(name, "CNT_LINK_SKIP_SENT[%d]", g) == 1) pulse_link(g, 6);
    else if ($sscanf(name, "CNT_LINK_GENERATED[%d]", g) == 1) pulse_link(g, 7);
    else if ($sscanf(name, "CNT_LINK_TX_FLITS[%d]", g) == 1) pulse_link(g, 8);
    else if ($sscanf(name, "CNT_LINK_BLANK[%d]", g) == 1) begin
      link_events[g].blank = 1'b1;
      @(negedge clk);
      link_events = '0;
    end else if ($sscanf(name, "CNT_LINK_TAG_MISS[%d]", g) == 1) begin
      link_events[g].tag_miss = 1'b1;
      @(negedge clk);
      link_events = '0;
    end else if ($sscanf(name, "CNT_LINK_BEAM_OUT_DROP[%d]", g) == 1) begin
      beam_drop[g] = 1'b1;
      @(negedge clk);
      beam_drop = '0;
    end else fail($sformatf("no event for %s", name));
  endtask

  task automatic test_counters();
    int expected[int unsigned];
    int unsigned first;
    begin_test("counters");
    foreach (regs[k]) begin
      if (is_counter(k)) begin
        wr(16'(regs[k].addr), '1);
      end
    end
    foreach (regs[k]) begin
      if (is_counter(k)) begin
        int times;
        times = $urandom_range(1, 4);
        repeat (times) begin
          fire_counter(regs[k].name);
        end
        expected[regs[k].addr] = times;
      end
    end
    foreach (expected[addr]) begin
      check(16'(addr), 32'(expected[addr]), regs[by_addr[addr]].name);
    end

    // Clear on write
    foreach (expected[addr]) begin
      wr(16'(addr), $urandom());
    end
    foreach (expected[addr]) begin
      check(16'(addr), '0, "after clear");
    end

    // Held event counts every cycle
    first = addr_of("CNT_FILLED");
    ingest_status.filled = 1'b1;
    idle(37);
    ingest_status = '0;
    check(16'(first), 32'd37, "held event");

    // Clear and count in one cycle
    fork
      wr(16'(first), '0);
      begin
        @(negedge clk);
        pulse_ingest(0);
      end
    join
    check(16'(first), 32'd1, "event in the clearing cycle");

    // Saturate, with the step checks muted across the forced jump
    $assertoff(0, dut.u_counters);
    force dut.u_counters.count_q[0] = 32'hffff_fffd;
    @(negedge clk);
    release dut.u_counters.count_q[0];
    @(negedge clk);
    $asserton(0, dut.u_counters);
    repeat (5) begin
      pulse_ingest(0);
    end
    check(16'(first), 32'hffff_ffff, "saturated");
    idle(2);
    check(16'(first), 32'hffff_ffff, "still saturated");
    $assertoff(0, dut.u_counters);
    force dut.u_counters.count_q[DedLastCounter] = 32'hffff_fffe;
    @(negedge clk);
    release dut.u_counters.count_q[DedLastCounter];
    @(negedge clk);
    $asserton(0, dut.u_counters);
    repeat (3) begin
      pulse_ecc(NumRamGroups - 1, 1'b1, '0);
    end
    check(16'(addr_of($sformatf("CNT_DED[%0d]", NumRamGroups - 1))), 32'hffff_ffff, "saturated");
    wr(16'(first), '0);
    wr(16'(addr_of($sformatf("CNT_DED[%0d]", NumRamGroups - 1))), '0);
    wr(16'(addr_of("STATUS")), 32'hfff);
    wr(16'(addr_of("ECC_CAPTURE")), '0);
    foreach (regs[k]) begin
      if (is_counter(k)) begin
        check(16'(regs[k].addr), '0, "final");
      end
    end

    // Link load pair, cleared together by a write to either
    if (BeamEnable) begin
      for (int l = 0; l < NumLinks; l++) begin
        int unsigned flits;
        int unsigned cycles;
        logic [31:0] value;
        flits  = addr_of($sformatf("CNT_LINK_TX_FLITS[%0d]", l));
        cycles = addr_of($sformatf("CNT_LINK_CYCLES[%0d]", l));
        repeat (3) pulse_link(l, 8);
        wr(16'(cycles), '0);
        check(16'(flits), '0, "TX_FLITS after a CYCLES write");
        rd(16'(cycles), value);
        if (value < 2 || value > 8)
          fail($sformatf("CYCLES %0d a few cycles after its clear", value));
        repeat (2) pulse_link(l, 8);
        idle(10);
        wr(16'(flits), '0);
        rd(16'(cycles), value);
        if (value < 2 || value > 8) fail($sformatf("CYCLES %0d after a TX_FLITS write", value));
        check(16'(flits), '0, "TX_FLITS after its clear");
      end
    end
    end_test("counters");
  endtask

  // Double-bit error capture and injection
  task automatic test_ecc();
    int unsigned capture;
    begin_test("ecc");
    capture = addr_of("ECC_CAPTURE");
    wr(16'(capture), '0);
    pulse_ecc(5, 1'b0, 20'h12345);
    check(16'(capture), '0, "after a single-bit error");
    pulse_ecc(7, 1'b1, 20'habcde);
    check(16'(capture), 32'h8000_0000 | (32'd7 << 20) | 32'habcde, "after a double-bit error");
    set_ded(9, 0, 20'h11111);
    set_ded(3, 0, 20'h22222);
    @(negedge clk);
    ram_ecc = '{default: '0};
    check(16'(capture), 32'h8000_0000 | (32'd3 << 20) | 32'h22222, "two groups in one cycle");
    wr(16'(capture), 32'h0);
    check(16'(capture), '0, "after clear");
    wr(16'(addr_of("STATUS")), 32'h1ff);
    for (int g = 0; g < NumRamGroups; g++) begin
      wr(16'(addr_of($sformatf("CNT_SEC[%0d]", g))), '0);
      wr(16'(addr_of($sformatf("CNT_DED[%0d]", g))), '0);
    end
    wr(16'(addr_of("ECC_INJECT")), 32'h0323_2c5d);
    if (inject.enable !== 1'b1 || inject.group !== ram_group_e'(4'he) || inject.double_bit !== 1'b0
        || inject.bit_a !== 10'h0b1 || inject.bit_b !== 10'h323) begin
      fail("inject_o fields");
    end
    wr(16'(addr_of("ECC_INJECT")), '0);
    end_test("ecc");
  endtask

  // Instance of the captured RAM when several RAMs of one group fail
  task automatic test_ecc_instance();
    int unsigned capture;
    int unsigned ded_counter;
    int          low;
    int          high;
    begin_test("ecc_instance");
    capture = addr_of("ECC_CAPTURE");
    ded_counter = addr_of($sformatf("CNT_DED[%0d]", int'(RamPrototype)));
    low = NumStreams - 2;
    high = NumStreams - 1;

    // Fail two streams' prototype RAMs in one cycle
    wr(16'(capture), '0);
    wr(16'(ded_counter), '0);
    set_ded(RamPrototype, high, 20'h0_0a11);
    set_ded(RamPrototype, low, 20'h0_0b22);
    @(negedge clk);
    ram_ecc = '{default: '0};
    idle(4);
    check(16'(capture), capture_word(RamPrototype, low, 20'h0_0b22), "two streams in one cycle");
    check(16'(ded_counter), 32'd2, "CNT_DED after two streams in one cycle");

    // Fail the lower stream, then the higher one in the next cycle
    wr(16'(capture), '0);
    set_ded(RamPrototype, low, 20'h0_0c33);
    @(negedge clk);
    ram_ecc = '{default: '0};
    set_ded(RamPrototype, high, 20'h0_0d44);
    @(negedge clk);
    ram_ecc = '{default: '0};
    idle(4);
    check(16'(capture), capture_word(RamPrototype, high, 20'h0_0d44),
          "lower stream, then higher stream");

    // Fail the higher stream, then the lower one in the next cycle
    wr(16'(capture), '0);
    set_ded(RamGain, high, 20'h0_0e55);
    @(negedge clk);
    ram_ecc = '{default: '0};
    set_ded(RamGain, low, 20'h0_0f66);
    @(negedge clk);
    ram_ecc = '{default: '0};
    idle(4);
    check(16'(capture), capture_word(RamGain, low, 20'h0_0f66), "higher stream, then lower stream");

    // Pass the link of a ring RAM through
    wr(16'(capture), '0);
    set_ded(RamSkew, 0, 20'h0_1177);
    ram_ecc[RamSkew][0].source = EccSourceWidth'(1);
    @(negedge clk);
    ram_ecc = '{default: '0};
    check(16'(capture), capture_word(RamSkew, 1, 20'h0_1177), "skew buffer of link 1");

    // Fail a RAM in the cycle before the clearing write, then in the same cycle
    for (int offset = 0; offset < 2; offset++) begin
      fork
        wr(16'(capture), '0);
        begin
          repeat (offset) @(negedge clk);
          set_ded(RamOutFifo, 0, 20'h0_2288);
          @(negedge clk);
          ram_ecc = '{default: '0};
        end
      join
      check(16'(capture), offset == 0 ? '0 : capture_word(RamOutFifo, 0, 20'h0_2288),
            offset == 0 ? "error before the clearing write" : "error in the clearing cycle");
    end
    wr(16'(capture), '0);
    end_test("ecc_instance");
  endtask

  // Time base readout
  task automatic test_time_latch();
    int unsigned lo;
    int unsigned hi;
    begin_test("time_latch");
    lo = addr_of("TIME_LO");
    hi = addr_of("TIME_HI");
    time_base.count = 64'h1234_5678_9abc_def0;
    check(16'(lo), 32'h9abc_def0, "TIME_LO");
    time_base.count = 64'h0fed_cba9_8765_4321;
    check(16'(hi), 32'h1234_5678, "TIME_HI latched");
    check(16'(hi), 32'h1234_5678, "TIME_HI again");
    wr(16'(lo), '1);
    check(16'(hi), 32'h1234_5678, "TIME_HI after a TIME_LO write");
    check(16'(lo), 32'h8765_4321, "TIME_LO");
    check(16'(hi), 32'h0fed_cba9, "TIME_HI latched again");
    time_base.count = '0;
    end_test("time_latch");
  endtask

  // Accesses while the RAMs clear
  task automatic test_ram_wait();
    logic            [31:0] rdata;
    bit                     err;
    int                     waits;
    longint unsigned        commit;
    int                     start;
    begin_test("ram_wait");
    ram_ready = 1'b0;
    check(16'(addr_of("LOCK")), '0, "LOCK while clearing");
    start = transactions;
    fork
      apb(1'b0, 16'(addr_of("TBL_DATA")), '0, 4'h0, rdata, err, waits, commit);
      begin
        idle(40);
        if (transactions != start) begin
          fail("table access before the RAMs were ready");
        end
        ram_ready = 1'b1;
      end
    join
    if (waits < 40 || err) begin
      fail($sformatf("TBL_DATA read waited %0d cycles, err %0d", waits, err));
    end
    wr(16'(addr_of("TBL_INDEX")), '0);
    ram_ready = 1'b0;
    wr(16'(addr_of("ARM_TARGETS")), '0);
    fork
      apb(1'b1, 16'(addr_of("ARM_CMD")), 32'h1, 4'hf, rdata, err, waits, commit);
      begin
        idle(25);
        ram_ready = 1'b1;
      end
    join
    if (waits < 25 || err) begin
      fail($sformatf("ARM_CMD write waited %0d cycles, err %0d", waits, err));
    end
    check(16'(addr_of("ARM_RESULT")), time_base.locked ? 32'h2 : 32'h1, "empty arm after the wait");
    ram_ready = 1'b0;
    fork
      apb(1'b1, 16'(addr_of("ARM_CMD")), 32'h3, 4'hf, rdata, err, waits, commit);
      begin
        idle(25);
        ram_ready = 1'b1;
      end
    join
    if (waits < 25 || !err) begin
      fail($sformatf("ARM_CMD with arm and cancel set waited %0d cycles, err %0d", waits, err));
    end
    check(16'(addr_of("ARM_RESULT")), time_base.locked ? 32'h2 : 32'h1,
          "after ARM_CMD with arm and cancel set");
    wr(16'(addr_of("STATUS")), 32'hfff);
    ram_ready = 1'b0;
    apb(1'b0, 16'(addr_of("STREAM_CTRL[0][1]")), '0, 4'h0, rdata, err, waits, commit);
    if (waits != 1 || err) begin
      fail("CTRL read waited for the RAMs");
    end
    apb(1'b1, 16'(addr_of("STREAM_EPOCH[0][1]")), '0, 4'hf, rdata, err, waits, commit);
    if (waits != 1 || err) begin
      fail("EPOCH write waited for the RAMs");
    end
    apb(1'b1, 16'(addr_of("TBL_DATA")), '0, 4'h3, rdata, err, waits, commit);
    if (waits != 1 || !err) begin
      fail("TBL_DATA write with a strobe low waited for the RAMs");
    end
    ram_ready = 1'b1;
    check(16'(addr_of("LOCK")), 32'h2, "LOCK after clearing");
    end_test("ram_wait");
  endtask

  // Stream start and stop by arms
  function automatic count_t expected_start(count_t t);
    return ((t + 1024) / 8192 + 1) * 8192;
  endfunction

  // Arm one stream at the start count for T = t and return the count
  task automatic arm_stream(input int s, input count_t t, input int reason, output count_t at);
    time_base.count = t;
    at = expected_start(t);
    wr(16'(addr_of("ARM_TARGETS")), 32'(1) << s);
    wr(16'(addr_of("ARM_COUNT_LO")), at[31:0]);
    wr(16'(addr_of("ARM_COUNT_HI")), at[63:32]);
    time_base.count = t;
    wr(16'(addr_of("ARM_CMD")), 32'h1);
    check(16'(addr_of("ARM_RESULT")), 32'(reason), "ARM_RESULT");
    wr(16'(addr_of("STATUS")), 32'h200);
  endtask

  // Write the enable bit into the shadow CTRL
  task automatic set_shadow_enable(input int s, input bit enable, input bit expect_err = 1'b0);
    int unsigned addr;
    addr = addr_of($sformatf("STREAM_CTRL[%0d][%0d]", s, !active_bank[s]));
    wr(16'(addr), (mirror[addr] & ~32'h1) | 32'(enable), expect_err);
  endtask

  task automatic start_stream(input int s, input count_t t, output count_t at);
    set_shadow_enable(s, 1'b1);
    arm_stream(s, t, 0, at);
  endtask

  task automatic stop_stream(input int s, input count_t t, output count_t at);
    set_shadow_enable(s, 1'b0);
    arm_stream(s, t, 0, at);
  endtask

  task automatic check_switch(input int s, input bit pending, input count_t at, input bit cur,
                              input bit next, input string what);
    if (stream_sw[s].pending !== pending || (pending && stream_sw[s].at !== at)
        || stream_sw[s].next !== expected_cfg(
            s, !active_bank[s]
        ) || stream_sw[s].cur !== expected_cfg(
            s, active_bank[s]
        ) || stream_sw[s].cur.enable !== cur || stream_sw[s].next.enable !== next) begin
      fail($sformatf(
           "%s: stream %0d pending %0d at %h cur.enable %0d next.enable %0d, expected %0d %h %0d %0d",
           what,
           s,
           stream_sw[s].pending,
           stream_sw[s].at,
           stream_sw[s].cur.enable,
           stream_sw[s].next.enable,
           pending,
           at,
           cur,
           next
           ));
    end
  endtask

  // Release four cycles after T reaches the count plus 8 Nmax, then copy the bank
  task automatic wait_drain(input int s, input count_t at);
    int unsigned released;
    time_base.count = at + Drain - 1;
    idle(8);
    if (!stream_sw[s].pending) begin
      fail("arm released before at + 8 Nmax");
    end
    time_base.count = at + Drain;
    idle(3);
    if (!stream_sw[s].pending) begin
      fail("arm released within three cycles of T reaching at + 8 Nmax");
    end
    @(negedge clk);
    if (stream_sw[s].pending) begin
      fail("arm still pending four cycles after T reached at + 8 Nmax");
    end
    released = active_bank[s];
    active_bank[s] = !active_bank[s];
    foreach (regs[k]) begin
      int unsigned base;
      base = 32'h1100 + 32'h200 * s + 32'h80 * released;
      if (regs[k].addr >= base && regs[k].addr < base + 32'h80) begin
        mirror[regs[k].addr] = mirror[regs[k].addr^32'h80];
        if (regs[k].addr == base) begin
          mirror[regs[k].addr][7] = 1'b0;
        end
      end
    end
  endtask

  task automatic test_start_stop();
    count_t times         [$];
    count_t t;
    count_t at;
    int     s;
    int     start_relocks;
    begin_test("start_stop");
    ram_ready = 1'b1;
    time_base.locked = 1'b0;
    set_shadow_enable(0, 1'b1);
    arm_stream(0, 64'd5000, 1, at);
    check_switch(0, 1'b0, '0, 1'b0, 1'b1, "refused start");
    time_base.locked = 1'b1;
    times = '{
        64'd0,
        64'd7167,
        64'd7168,
        64'd7169,
        64'd15359,
        64'h0000_0001_ffff_e3ff,
        64'h1234_5678_9abc_def0
    };
    foreach (times[k]) begin
      s = k % NumStreams;
      t = times[k];
      start_stream(s, t, at);
      check_switch(s, 1'b1, at, 1'b0, 1'b1, $sformatf("start at T=%h", t));
      check(16'(addr_of($sformatf("STREAM_STATUS[%0d]", s))), 32'h12 | (32'(active_bank[s]) << 3),
            "start pending");

      // Refuse what touches a locked or active bank
      wr(16'(addr_of($sformatf("STREAM_EPOCH[%0d][%0d]", s, active_bank[s]))), 32'h1, 1'b1);
      wr(16'(addr_of($sformatf("STREAM_EPOCH[%0d][%0d]", s, !active_bank[s]))), 32'(k), 1'b1);
      set_shadow_enable(s, 1'b0, 1'b1);
      start_relocks = relock_pulses;
      wr(16'(addr_of("RELOCK")), 32'h1, 1'b1);
      idle(2);
      if (relock_pulses != start_relocks) begin
        fail("relock pulse while a start is pending");
      end
      for (int other = 0; other < NumStreams; other++) begin
        if (other != s) begin
          check_switch(other, 1'b0, '0, 1'b0, 1'b0, "other stream");
        end
      end

      wait_drain(s, at);
      check_switch(s, 1'b0, '0, 1'b1, 1'b1, "running");
      check(16'(addr_of($sformatf("STREAM_STATUS[%0d]", s))), 32'h1 | (32'(active_bank[s]) << 3),
            "running");
      wr(16'(addr_of($sformatf("STREAM_FFT_SCALE[%0d][%0d]", s, active_bank[s]))), 32'h1, 1'b1);
      wr(16'(addr_of("RELOCK")), 32'h1, 1'b1);

      // Stop
      t = at + Drain + 64'($urandom_range(0, 20000));
      stop_stream(s, t, at);
      check_switch(s, 1'b1, at, 1'b1, 1'b0, "stop");
      check(16'(addr_of($sformatf("STREAM_STATUS[%0d]", s))), 32'h15 | (32'(active_bank[s]) << 3),
            "stop pending");
      wait_drain(s, at);
      check_switch(s, 1'b0, '0, 1'b0, 1'b0, "stopped");
      check(16'(addr_of($sformatf("STREAM_STATUS[%0d]", s))), 32'(active_bank[s]) << 3, "stopped");
      wr(16'(addr_of($sformatf("STREAM_EPOCH[%0d][%0d]", s, !active_bank[s]))), 32'(k + 100));
      check_settings("after a stop");
    end

    // Start every stream while the others are busy
    t = 64'd300000;
    for (int other = 0; other < NumStreams; other++) begin
      set_shadow_enable(other, 1'b1);
      arm_stream(other, t + 64'(8192 * other), 0, at);
      check_switch(other, 1'b1, at, 1'b0, 1'b1, "start beside busy streams");
    end
    for (int other = 0; other < NumStreams; other++) begin
      wait_drain(other, expected_start(t + 64'(8192 * other)));
    end
    t = expected_start(t + 64'(8192 * NumStreams)) + Drain;
    for (int other = 0; other < NumStreams; other++) begin
      stop_stream(other, t + 64'(8192 * other), at);
    end
    for (int other = 0; other < NumStreams; other++) begin
      wait_drain(other, expected_start(t + 64'(8192 * other)));
    end

    // Lengths from 8 to MaxLog2N in the shadow bank
    for (int b = 0; b < 2; b++) begin
      wr(16'(addr_of($sformatf("STREAM_CTRL[0][%0d]", b))), 32'(MaxLog2N + 1) << 1, 1'b1);
      wr(16'(addr_of($sformatf("STREAM_CTRL[0][%0d]", b))), 32'd7 << 1, 1'b1);
    end
    wr(16'(addr_of($sformatf("STREAM_CTRL[0][%0d]", !active_bank[0]))), (32'd8 << 1) | 32'hc0);
    check_switch(0, 1'b0, '0, 1'b0, 1'b0, "shadow length");
    check_mirror(addr_of($sformatf("STREAM_CTRL[0][%0d]", !active_bank[0])));
    wr(16'(addr_of($sformatf("STREAM_CTRL[0][%0d]", !active_bank[0]))), 32'(MaxLog2N) << 1);

    // Relock once every stream is stopped
    start_relocks = relock_pulses;
    wr(16'(addr_of("RELOCK")), 32'h0);
    wr(16'(addr_of("RELOCK")), 32'h1);
    idle(2);
    if (relock_pulses != start_relocks + 1) begin
      fail($sformatf("%0d relock pulses, expected 1", relock_pulses - start_relocks));
    end
    time_base.count = '0;
    check_settings("after start and stop");
    end_test("start_stop");
  endtask

  // Table window
  task automatic test_table();
    int unsigned        sel;
    int unsigned        index;
    int unsigned        data;
    logic        [31:0] rdata;
    int                 start;
    int                 gain_entries;
    int                 proto_entries;
    begin_test("table");
    sel = addr_of("TBL_SEL");
    index = addr_of("TBL_INDEX");
    data = addr_of("TBL_DATA");
    gain_entries = 7 * Nmax / 8;
    proto_entries = 8 * Nmax;
    ram_ready = 1'b1;
    time_base.locked = 1'b1;

    // Broadcast writes and read back
    for (int round = 0; round < 3; round++) begin
      logic [3:0] mask;
      int         table_id;
      int         bank;
      int         base;
      int         words;
      mask = 4'($urandom_range(1, 2 ** NumStreams - 1));
      table_id = $urandom_range(0, 1) ? 2 : 0;
      bank = $urandom_range(0, 1);
      words = 12;
      base = $urandom_range(0, (table_id == 0 ? gain_entries : proto_entries) - words);
      responder_max_delay = round * 5;
      wr(16'(sel), 32'(table_id) | (32'(mask) << 4) | (32'(bank) << 8));
      wr(16'(index), 32'(base));
      start = transaction_log.size();
      for (int w = 0; w < words; w++) begin
        wr(16'(data), 32'(w) * 32'h0101_0101 + 32'(round));
      end
      check(16'(index), 32'(base + words), "index after writes");
      idle(words * NumStreams * 16);
      if (transaction_log.size() - start != words * $countones(mask)) begin
        fail($sformatf(
             "%0d table writes, expected %0d",
             transaction_log.size() - start,
             words * $countones(
                 mask
             )
             ));
      end
      for (int w = 0; w < words; w++) begin
        int last;
        last = -1;
        for (int s = 0; s < NumStreams; s++) begin
          if (mask[s]) begin
            tbl_req_t req;
            req = transaction_log[start];
            start++;
            if (!req.write || req.table_id !== table_e'(table_id) || req.bank !== 1'(bank)
                || req.index !== 16'(base + w) || req.streams !== 4'(1 << s)
                || req.wdata !== 32'(w) * 32'h0101_0101 + 32'(round)) begin
              fail($sformatf("table write %0d to stream %0d has the wrong fields", w, s));
            end
          end
        end
      end
      for (int s = 0; s < NumStreams; s++) begin
        if (mask[s]) begin
          wr(16'(sel), 32'(table_id) | (32'(1 << s) << 4) | (32'(bank) << 8));
          wr(16'(index), 32'(base));
          for (int w = 0; w < words; w++) begin
            check(16'(data), 32'(w) * 32'h0101_0101 + 32'(round), "table read");
          end
        end
      end
      start = transaction_log.size();
      wr(16'(sel), 32'(table_id) | (32'(mask) << 4) | (32'(bank) << 8));
      wr(16'(index), 32'(base));
      rd(16'(data), rdata);
      if (transaction_log.size() != start + 1
          || transaction_log[start].streams !== 4'(mask & (~mask + 4'd1))) begin
        fail("a read with several streams selected did not use the lowest");
      end
    end
    responder_max_delay = 6;

    // Refused before the table bus
    start = transactions;
    wr(16'(index), 32'd5);
    for (int id = 0; id < 16; id++) begin
      if (id > 2) begin
        wr(16'(sel), 32'(id) | 32'h10);
        wr(16'(data), '0, 1'b1);
        rd(16'(data), rdata, 1'b1);
      end
    end
    wr(16'(sel), 32'h0);
    wr(16'(data), '0, 1'b1);
    rd(16'(data), rdata, 1'b1);
    if (NumStreams < 4) begin
      wr(16'(sel), 32'h2 | (32'(1 << NumStreams) << 4));
      wr(16'(data), '0, 1'b1);
      rd(16'(data), rdata, 1'b1);
      wr(16'(sel), 32'h0 | (32'h1 << 4) | (32'(1 << NumStreams) << 4));
      wr(16'(data), '0, 1'b1);
    end
    wr(16'(sel), 32'h10);
    wr(16'(index), 32'(gain_entries));
    wr(16'(data), '0, 1'b1);
    rd(16'(data), rdata, 1'b1);
    if (proto_entries < 65536) begin
      wr(16'(sel), 32'h12);
      wr(16'(index), 32'(proto_entries));
      wr(16'(data), '0, 1'b1);
    end
    if (transactions != start) begin
      fail("a refused table access reached the table bus");
    end
    check(16'(index), (proto_entries < 65536) ? 32'(proto_entries) : 32'(gain_entries),
          "index after refusals");

    // Last words of each table
    wr(16'(sel), 32'h10);
    wr(16'(index), 32'(gain_entries - 1));
    wr(16'(data), 32'h1357_9bdf);
    wr(16'(sel), 32'h12);
    wr(16'(index), 32'((proto_entries - 1) % 65536));
    wr(16'(data), 32'h2468_ace0);
    wr(16'(sel), 32'h11);
    wr(16'(index), 32'd24575);
    wr(16'(data), 32'h0000_8001);
    wr(16'(data), 32'h0, 1'b1);
    idle(40);
    if (transactions != start + 3) begin
      fail("the last table words were not written");
    end

    // Double-bit error on a read
    wr(16'(sel), 32'h112);
    wr(16'(index), 32'd77);
    wr(16'(data), 32'h0001_1111);
    table_ded[table_key(
        '{
            req:1'b1,
            write:1'b0,
            table_id:TblPrototype,
            streams:4'h1,
            bank:1'b1,
            index:16'd77,
            wdata:'0
        },
        0
    )] = 1'b1;
    wr(16'(index), 32'd77);
    rd(16'(data), rdata, 1'b1);
    if (rdata !== 32'h0001_1111) begin
      fail("read data with a double-bit error");
    end
    check(16'(index), 32'd78, "index after a double-bit error");

    // Streams with an arm, and running streams
    begin
      count_t at;
      wr(16'(addr_of($sformatf("STREAM_CTRL[0][%0d]", !active_bank[0]))),
         (32'(MaxLog2N) << 1) | 32'h101);
      arm_stream(0, 64'd3000, 0, at);
      wr(16'(sel), 32'h12);
      wr(16'(index), '0);
      wr(16'(data), '0, 1'b1);
      rd(16'(data), rdata);
      wr(16'(sel), 32'h11);
      wr(16'(data), '0, 1'b1);
      wr(16'(sel), 32'h10);
      wr(16'(data), '0, 1'b1);
      wr(16'(sel), 32'h110);
      wr(16'(data), 32'h55, 1'b1);
      if (NumStreams > 1) begin
        wr(16'(sel), 32'h2 | (32'h2 << 4));
        wr(16'(data), 32'h66);
        wr(16'(sel), 32'h2 | (32'h3 << 4));
        wr(16'(data), 32'h66, 1'b1);
      end
      wait_drain(0, at);
      wr(16'(sel), 32'h12);
      wr(16'(data), '0, 1'b1);
      wr(16'(sel), 32'h110);
      wr(16'(data), '0, 1'b1);
      wr(16'(sel), 32'h10);
      wr(16'(data), 32'h77);
      stop_stream(0, 64'd90000, at);
      wr(16'(data), '0);
      wr(16'(sel), 32'h110);
      wr(16'(data), '0, 1'b1);
      wr(16'(sel), 32'h12);
      wr(16'(data), '0, 1'b1);
      wait_drain(0, at);
      wr(16'(data), '0);
    end
    wr(16'(sel), 32'h10);
    wr(16'(index), '0);
    time_base.count = '0;
    end_test("table");
  endtask

  // Beam bank words
  function automatic int unsigned beam_word_addr(int n, int bank, int word);
    return 32'h2000 + 32'h100 * n + 32'h80 * bank + 4 * word;
  endfunction

  function automatic bit is_beam_phase(int unsigned addr);
    return by_addr.exists(addr) && regs[by_addr[addr]].name.substr(0, 9) == "BEAM_PHASE";
  endfunction

  // Read every word of one beam bank, mapped or not, against the mirror
  task automatic check_beam_bank(input int n, input int bank, input string what);
    for (int word = 0; word < BeamBankWords; word++) begin
      int unsigned        addr;
      logic        [31:0] data;
      addr = beam_word_addr(n, bank, word);
      if (by_addr.exists(addr)) begin
        check(16'(addr), mirror[addr], $sformatf("%s, %s", what, regs[by_addr[addr]].name));
      end else begin
        rd(16'(addr), data, 1'b1);
        if (data !== '0) begin
          fail($sformatf("%s: unmapped beam word %h read %h", what, addr, data));
        end
      end
    end
  endtask

  task automatic check_beams(input string what);
    for (int n = 0; n < NumBeams; n++) begin
      for (int bank = 0; bank < 2; bank++) begin
        check_beam_bank(n, bank, $sformatf("%s, beam %0d bank %0d", what, n, bank));
      end
    end
    check_settings(what);
    check(16'(addr_of("ACTIVE_BANKS")), active_banks_word(), what);
  endtask

  function automatic logic [31:0] active_banks_word();
    logic [31:0] word;
    word = '0;
    for (int s = 0; s < NumStreams; s++) word[s] = active_bank[s];
    for (int n = 0; n < NumBeams; n++) word[16+n] = BeamEnable && active_bank[MaxStreams+n];
    return word;
  endfunction

  // Write every word of the shadow bank of every beam, the phase words first or last. The
  // phase words carry 0xF in bits 15:12 and the other words stay below 0xF000, so no word can
  // pass for another.
  task automatic write_beam_shadows(input bit phase_first, input int round);
    for (int n = 0; n < NumBeams; n++) begin
      int bank;
      bank = !active_bank[MaxStreams+n];
      for (int pass = 0; pass < 3; pass++) begin
        int group;
        group = phase_first ? pass : 2 - pass;
        for (int word = 0; word < BeamBankWords; word++) begin
          int unsigned        addr;
          logic        [31:0] value;
          addr = beam_word_addr(n, bank, word);
          if (!by_addr.exists(addr)) begin
            if (group == 2) begin
              wr(16'(addr), 32'hffff_ffff ^ 32'(word), 1'b1);
            end
            continue;
          end
          if (is_beam_phase(addr)) begin
            if (group != 0) continue;
            value = {16'($urandom()), 4'hf, 4'(n), 1'(bank), 3'(word - 4), 4'(round)};
            wr(16'(addr), value);
            continue;
          end
          if (group != 1) continue;
          unique case (word)
            0: value = ($urandom() & 32'hffff_fff0) | 32'($urandom_range(1, 15));
            1: value = ($urandom() & 32'hffff_0000) | 32'($urandom_range(1, 16'hefff));
            default: value = 32'($urandom_range(1, DelayLimit));
          endcase
          wr(16'(addr), value);
        end
      end
    end
  endtask

  // Arm every beam at the next multiple of 8,192 after T = t and release the arm
  task automatic land_beams(input count_t t, output count_t at);
    time_base.count = t;
    at = expected_start(t);
    wr(16'(addr_of("ARM_TARGETS")), BeamTargets);
    wr(16'(addr_of("ARM_COUNT_LO")), at[31:0]);
    wr(16'(addr_of("ARM_COUNT_HI")), at[63:32]);
    wr(16'(addr_of("ARM_CMD")), 32'h1);
    check(16'(addr_of("ARM_RESULT")), '0, "beam arm");
    check(16'(addr_of("ARM_PENDING")), BeamTargets, "beam arm pending");
    for (int n = 0; n < NumBeams; n++) begin
      if (!beam_sw[n].pending || beam_sw[n].at !== at) begin
        fail($sformatf("beam %0d not pending at %h", n, at));
      end
    end

    // Refuse shadow writes while the arm holds the lock
    wr(16'(beam_word_addr(0, !active_bank[MaxStreams], 1)), 32'h1234, 1'b1);
    wr(16'(beam_word_addr(NumBeams - 1, !active_bank[MaxStreams+NumBeams-1], 4)), 32'h1, 1'b1);

    time_base.count = at;
    idle(8);
    check(16'(addr_of("ARM_DRAINING")), BeamTargets, "beam arm draining");
    time_base.count = at + Drain - 1;
    idle(8);
    if (beam_sw[0].pending !== 1'b1) begin
      fail("beam arm released before at + 8 Nmax");
    end
    time_base.count = at + Drain;
    idle(4);

    // Flip the banks and copy the new active bank into the released one
    for (int n = 0; n < NumBeams; n++) begin
      release_beam_bank(n);
    end
    check(16'(addr_of("ARM_DRAINING")), '0, "beam arm released");
    wr(16'(addr_of("STATUS")), 32'h600);
  endtask

  // Every word of every beam bank, through two landings
  task automatic test_beam_words();
    count_t at;
    begin_test("beam_words");
    ram_ready = 1'b1;
    time_base.locked = 1'b1;
    if (!BeamEnable) begin
      for (int n = 0; n < NumBeams; n++) begin
        for (int bank = 0; bank < 2; bank++) begin
          for (int word = 0; word < BeamBankWords; word++) begin
            wr(16'(beam_word_addr(n, bank, word)), $urandom(), 1'b1);
          end
        end
      end
      check_beams("without beams");
      time_base.count = 64'd1_000_000;
      at = expected_start(time_base.count);
      wr(16'(addr_of("ARM_TARGETS")), BeamTargets);
      wr(16'(addr_of("ARM_COUNT_LO")), at[31:0]);
      wr(16'(addr_of("ARM_COUNT_HI")), at[63:32]);
      wr(16'(addr_of("ARM_CMD")), 32'h1);
      check(16'(addr_of("ARM_RESULT")), 32'h2, "beam arm without beams");
      wr(16'(addr_of("STATUS")), 32'h200);
    end else begin
      // Phase words first, then the other words, then the unmapped ones
      write_beam_shadows(1'b1, 1);
      check_beams("after the first writes");
      for (int n = 0; n < NumBeams; n++) begin
        wr(16'(beam_word_addr(n, active_bank[MaxStreams+n], 5)), 32'h5, 1'b1);
      end
      land_beams(64'd1_000_000, at);
      check_beams("after the first landing");

      // Unmapped words first, then the other words, then the phase words
      write_beam_shadows(1'b0, 2);
      check_beams("after the second writes");
      land_beams(at + Drain + 64'd3000, at);
      check_beams("after the second landing");
    end
    time_base.count = '0;
    end_test("beam_words");
  endtask

  // An ARM_CMD write behind posted table writes
  task automatic test_arm_behind_table();
    logic            [31:0] rdata;
    bit                     err;
    int                     waits;
    longint unsigned        commit;
    int                     start;
    int                     answered;
    int                     bank;
    count_t                 at;
    begin_test("arm_behind_table");
    ram_ready = 1'b1;
    time_base.locked = 1'b1;
    time_base.count = 64'd2_000_000;
    at = expected_start(time_base.count);
    bank = int'(mirror[addr_of($sformatf("STREAM_CTRL[0][%0d]", !active_bank[0]))][8]);
    wr(16'(addr_of("TBL_SEL")), 32'h10 | (32'(bank) << 8));
    wr(16'(addr_of("TBL_INDEX")), 32'd100);
    wr(16'(addr_of("ARM_TARGETS")), 32'h1);
    wr(16'(addr_of("ARM_COUNT_LO")), at[31:0]);
    wr(16'(addr_of("ARM_COUNT_HI")), at[63:32]);

    // Post four gain writes to the bank that the arm locks, behind a slow table
    responder_min_delay = 20;
    responder_max_delay = 20;
    start = transactions;
    for (int w = 0; w < 4; w++) begin
      wr(16'(addr_of("TBL_DATA")), 32'h0bad_0000 + 32'(w));
    end
    apb(1'b1, 16'(addr_of("ARM_CMD")), 32'h1, 4'hf, rdata, err, waits, commit);
    answered = transactions - start;
    if (err || waits < 2) begin
      fail($sformatf("ARM_CMD behind posted table writes: err %0d wait cycles %0d", err, waits));
    end
    if (answered < 3) begin
      fail($sformatf("ARM_CMD completed with %0d of 4 table writes answered", answered));
    end
    check(16'(addr_of("ARM_RESULT")), '0, "arm behind table writes");
    idle(64);
    if (transactions - start != 4) begin
      fail($sformatf("%0d table writes answered, expected 4", transactions - start));
    end
    responder_min_delay = 0;
    responder_max_delay = 6;

    // Read the words back and refuse a write while the bank is locked
    wr(16'(addr_of("TBL_INDEX")), 32'd100);
    for (int w = 0; w < 4; w++) begin
      check(16'(addr_of("TBL_DATA")), 32'h0bad_0000 + 32'(w), "gain word behind the arm");
    end
    wr(16'(addr_of("TBL_DATA")), 32'h1, 1'b1);
    wait_drain(0, at);
    check(16'(addr_of("STATUS")), 32'h400, "after the release");
    wr(16'(addr_of("STATUS")), 32'h400);
    check_settings("after the arm behind table writes");
    time_base.count = '0;
    end_test("arm_behind_table");
  endtask

  // Posted table writes that fill the buffer
  task automatic test_table_full();
    logic            [31:0] rdata;
    bit                     err;
    int                     waits;
    longint unsigned        commit;
    int                     start;
    int                     longest;
    begin_test("table_full");
    ram_ready = 1'b1;
    wr(16'(addr_of("STATUS")), 32'hfff);
    wr(16'(addr_of("TBL_SEL")), 32'h12);
    wr(16'(addr_of("TBL_INDEX")), 32'd200);
    responder_min_delay = 24;
    responder_max_delay = 24;
    start = transaction_log.size();
    longest = 0;
    for (int w = 0; w < 10; w++) begin
      apb(1'b1, 16'(addr_of("TBL_DATA")), 32'h0002_0000 + 32'(w), 4'hf, rdata, err, waits, commit);
      if (err) begin
        fail($sformatf("table write %0d refused", w));
      end
      if (w < 4 && waits != 1) begin
        fail($sformatf("table write %0d waited %0d cycles with room in the buffer", w, waits));
      end
      longest = waits > longest ? waits : longest;
    end
    if (longest < 2) begin
      fail("no table write waited for room in the buffer");
    end
    idle(10 * 40);
    if (transaction_log.size() - start != 10) begin
      fail($sformatf("%0d table writes, expected 10", transaction_log.size() - start));
    end else begin
      for (int w = 0; w < 10; w++) begin
        tbl_req_t req;
        req = transaction_log[start+w];
        if (!req.write || req.table_id !== TblPrototype || req.streams !== 4'h1
            || req.index !== 16'(200 + w) || req.wdata !== 32'h0002_0000 + 32'(w)) begin
          fail($sformatf("table write %0d has the wrong fields or order", w));
        end
      end
    end
    check(16'(addr_of("TBL_INDEX")), 32'd210, "index after a full buffer");

    // Read behind posted broadcast writes, which must wait for every answer
    wr(16'(addr_of("TBL_SEL")), 32'h2 | (32'(2 ** NumStreams - 1) << 4));
    wr(16'(addr_of("TBL_INDEX")), 32'd300);
    start = transactions;
    for (int w = 0; w < 4; w++) begin
      wr(16'(addr_of("TBL_DATA")), 32'h0003_0000 + 32'(w));
    end
    wr(16'(addr_of("TBL_SEL")), 32'h2 | (32'h1 << 4));
    wr(16'(addr_of("TBL_INDEX")), 32'd303);
    apb(1'b0, 16'(addr_of("TBL_DATA")), '0, 4'h0, rdata, err, waits, commit);
    if (err || rdata !== 32'h0003_0003 || waits < 2) begin
      fail($sformatf("read behind posted writes: err %0d data %h wait cycles %0d", err, rdata,
                     waits));
    end
    if (transactions - start != 4 * NumStreams + 1) begin
      fail($sformatf("%0d table transfers before the read ended, expected %0d",
                     transactions - start, 4 * NumStreams + 1));
    end
    responder_min_delay = 0;
    responder_max_delay = 6;
    check(16'(addr_of("STATUS")), '0, "no time-out with a full buffer");
    wr(16'(addr_of("TBL_INDEX")), 32'd200);
    for (int w = 0; w < 10; w++) begin
      check(16'(addr_of("TBL_DATA")), 32'h0002_0000 + 32'(w), "prototype word after a full buffer");
    end
    wr(16'(addr_of("TBL_SEL")), 32'h10);
    wr(16'(addr_of("TBL_INDEX")), '0);
    end_test("table_full");
  endtask

  // Reset in the middle of a table transfer
  task automatic test_reset_mid_transfer();
    logic            [31:0] rdata;
    bit                     err;
    int                     waits;
    longint unsigned        commit;
    begin_test("reset_mid_transfer");
    ram_ready = 1'b1;
    time_base.locked = 1'b1;
    wr(16'(addr_of("NODE_ID")), 32'h77);
    begin
      count_t at;
      start_stream(0, 64'd0, at);
    end
    responder_hold = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'(addr_of("TBL_DATA"));
    pstrb = 4'h0;
    @(negedge clk);
    penable = 1'b1;
    idle(5);
    if (!tbl_req.req || pready) begin
      fail("table transfer not outstanding");
    end
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    idle(1);
    if (tbl_req.req || pready || stream_sw[0].pending || node_id !== '0) begin
      fail("outputs not reset");
    end
    responder_hold = 1'b0;
    idle(2);
    rst_n = 1'b1;
    apb(1'b0, 16'(addr_of("NODE_ID")), '0, 4'h0, rdata, err, waits, commit);
    if (rdata !== '0 || err || waits != 1) begin
      fail("first read after a reset in mid-transfer");
    end
    reset_mirror();
    check_settings("after reset in mid-transfer");
    end_test("reset_mid_transfer");
  endtask

  // Relock at the edge of the T + 256 rule
  localparam int unsigned TimePhases = 7;
  localparam int unsigned EdgeLead = 24;

  function automatic bit edge_pending(int target);
    return target < MaxStreams ? stream_sw[target].pending : beam_sw[target-MaxStreams].pending;
  endfunction

  function automatic int edge_arm_bit(int target);
    return target < MaxStreams ? target : 16 + target - MaxStreams;
  endfunction

  // T steps in the cycles whose phase is even, counted from the anchor cycle
  function automatic bit edge_step(longint k, longint anchor, int phase);
    return ((((k - anchor + longint'(phase)) % TimePhases) + TimePhases) % TimePhases) % 2 == 0;
  endfunction

  // Step T from C - 256 at the anchor cycle and write RELOCK so that the commit falls
  // offset cycles after the anchor
  task automatic relock_at_edge(input int target, input count_t at, input int phase,
                                input int offset, input bit expect_err);
    longint                 anchor;
    longint                 first;
    count_t                 t;
    count_t                 sampled[longint];
    bit                     pending[longint];
    bit                     stop;
    int                     pulses;
    logic            [31:0] rdata;
    bit                     err;
    int                     waits;
    longint unsigned        commit;
    string                  what;

    what = $sformatf("target %0d phase %0d %s", target, phase, expect_err ? "refused" : "edge");
    wr(16'(addr_of("CNT_ARM_REJECT")), 32'h0);
    pulses = relock_pulses;
    stop   = 1'b0;
    @(negedge clk);
    anchor = cycle + EdgeLead;
    first = cycle + 1;

    // Start T so that it reaches C - 256 in the anchor cycle
    t = at - 256;
    for (longint k = anchor; k > first; k--) begin
      if (edge_step(k, anchor, phase)) t = t - 1;
    end

    fork
      begin
        longint k;
        while (!stop) begin
          @(negedge clk);
          k = cycle;
          if (k > first && edge_step(k, anchor, phase)) t = t + 1;
          time_base.count = t;
          @(posedge clk);
          sampled[cycle] = time_base.count;
          pending[cycle] = edge_pending(target);
        end
      end
      begin
        while (cycle < anchor + offset - 1) @(negedge clk);
        apb(1'b1, 16'(addr_of("RELOCK")), 32'h1, 4'hf, rdata, err, waits, commit);
        idle(6);
        stop = 1'b1;
      end
    join

    // Check that the stimulus hit the planned cycles
    if (commit != longint'(anchor + offset)) begin
      fail($sformatf("%s: commit in cycle %0d, planned %0d", what, commit, anchor + offset));
    end
    if (sampled[commit-4] !== at - 257 + 64'(expect_err)) begin
      fail($sformatf("%s: T four cycles before the commit C - %0d", what, at - sampled[commit-4]));
    end
    if (!expect_err && sampled[commit-3] !== at - 256) begin
      fail($sformatf("%s: T three cycles before the commit C - %0d", what, at - sampled[commit-3]));
    end
    if (!pending[commit]) begin
      fail($sformatf("%s: arm not pending in the commit cycle", what));
    end

    // Accepted: one pulse, arm gone from the second cycle, RELOCK reason with cancel set
    if (!expect_err) begin
      if (err) fail($sformatf("%s: RELOCK write refused", what));
      if (relock_pulses != pulses + 1) begin
        fail($sformatf("%s: %0d relock pulses, expected 1", what, relock_pulses - pulses));
      end
      for (longint k = commit + 2; k <= commit + 5; k++) begin
        if (pending[k]) begin
          fail($sformatf("%s: arm pending %0d cycles after the commit", what, k - commit));
        end
      end
      check(16'(addr_of("ARM_RESULT")), 32'h1a, $sformatf("%s: ARM_RESULT", what));
      check(16'(addr_of("ARM_PENDING")), 32'h0, $sformatf("%s: ARM_PENDING", what));
      rd(16'(addr_of("STATUS")), rdata);
      if (!rdata[9]) fail($sformatf("%s: STATUS.arm_reject clear", what));
      check(16'(addr_of("CNT_ARM_REJECT")), 32'h1, $sformatf("%s: CNT_ARM_REJECT", what));
      wr(16'(addr_of("STATUS")), 32'h200);
      return;
    end

    // Refused: no pulse, the arm and the result stay
    if (!err) fail($sformatf("%s: RELOCK write accepted", what));
    if (relock_pulses != pulses) fail($sformatf("%s: relock pulse after a refused write", what));
    for (longint k = commit; k <= commit + 5; k++) begin
      if (!pending[k]) begin
        fail($sformatf("%s: arm cancelled %0d cycles after the commit", what, k - commit));
      end
    end
    check(16'(addr_of("ARM_RESULT")), 32'h0, $sformatf("%s: ARM_RESULT", what));
    what = $sformatf("%s: ARM_PENDING", what);
    check(16'(addr_of("ARM_PENDING")), 32'(1) << edge_arm_bit(target), what);
    rd(16'(addr_of("STATUS")), rdata);
    if (rdata[9]) fail($sformatf("%s: STATUS.arm_reject set", what));
    check(16'(addr_of("CNT_ARM_REJECT")), 32'h0, $sformatf("%s: CNT_ARM_REJECT", what));
  endtask

  // Let a refused relock's arm land and release, then copy the bank in the mirror
  task automatic release_edge_arm(input int target, input count_t at);
    if (target < MaxStreams) begin
      wait_drain(target, at);
    end else begin
      time_base.count = at + Drain;
      idle(8);
      if (edge_pending(target)) fail($sformatf("target %0d: arm not released", target));
      release_beam_bank(target - MaxStreams);
    end
    wr(16'(addr_of("STATUS")), 32'h600);
  endtask

  task automatic test_relock_edge();
    int     targets[$];
    count_t t;
    count_t at;
    begin_test("relock_edge");
    ram_ready = 1'b1;
    time_base.locked = 1'b1;
    for (int s = 0; s < NumStreams; s++) begin
      if (stream_sw[s].cur.enable || stream_sw[s].pending) begin
        fail($sformatf("stream %0d running or armed at the start", s));
      end
    end

    // Use a stream arm that keeps the stream stopped, and a beam arm where beams exist
    set_shadow_enable(0, 1'b0);
    targets.push_back(0);
    if (BeamEnable) targets.push_back(MaxStreams + 1);

    t = 64'd4_000_000;
    foreach (targets[i]) begin
      for (int phase = 0; phase < TimePhases; phase += 2) begin
        $display("control_%s: relock edge, target %0d, phase %0d", Config, targets[i], phase);
        for (int side = 0; side < 2; side++) begin
          arm_stream(edge_arm_bit(targets[i]), t, 0, at);
          if (!edge_pending(targets[i])) begin
            fail($sformatf("target %0d: arm at %h not pending", targets[i], at));
          end
          relock_at_edge(targets[i], at, phase, 3 + side, side == 1);
          if (side == 1) release_edge_arm(targets[i], at);
          t = at + Drain + 64'd8192;
        end
      end
    end
    time_base.count = '0;
    check_settings("after the relock edge");
    end_test("relock_edge");
  endtask

  // Beam drops in STATUS.out_drop
  localparam int unsigned StatusOutDrop = 5;
  localparam logic [31:0] StatusAll = 32'hfff;

  task automatic pulse_beam_drop(input logic [NumLinks-1:0] links);
    beam_drop = links;
    @(negedge clk);
    beam_drop = '0;
  endtask

  task automatic write_status(input logic [31:0] data, output int waits);
    logic            [31:0] rdata;
    bit                     err;
    longint unsigned        commit;
    apb(1'b1, 16'(addr_of("STATUS")), data, 4'hf, rdata, err, waits, commit);
    if (err) begin
      fail("PSLVERR on a STATUS write");
    end
  endtask

  task automatic expect_irq(input logic expected, input string what);
    if (irq !== expected) begin
      fail($sformatf("irq %b %s, expected %b", irq, what, expected));
    end
  endtask

  // Check one set STATUS bit against IRQ_MASK and W1C, leaving STATUS and IRQ_MASK clear
  task automatic check_status_bit(input logic [31:0] status_bit, input string what);
    int unsigned status;
    int unsigned mask;
    int          waits;
    status = addr_of("STATUS");
    mask   = addr_of("IRQ_MASK");
    check(16'(status), status_bit, $sformatf("after %s", what));
    expect_irq(1'b0, "with IRQ_MASK clear");

    // Enable every other interrupt, then this one
    wr(16'(mask), StatusAll & ~status_bit);
    idle(3);
    expect_irq(1'b0, "with only the other enables set");
    wr(16'(mask), status_bit);
    idle(3);
    expect_irq(1'b1, "with its enable set");

    // Clear the other bits, then this one
    write_status(StatusAll & ~status_bit, waits);
    check(16'(status), status_bit, "after clearing the other bits");
    expect_irq(1'b1, "after clearing the other bits");
    write_status(status_bit, waits);
    check(16'(status), '0, "after its W1C");
    idle(3);
    expect_irq(1'b0, "after its W1C");
    wr(16'(mask), '0);
  endtask

  task automatic test_status_beam_drop();
    int unsigned        status;
    int unsigned        mask;
    logic        [31:0] drop_bit;
    int                 waits;
    int                 later_waits;
    begin_test("status_beam_drop");
    status   = addr_of("STATUS");
    mask     = addr_of("IRQ_MASK");
    drop_bit = 32'(1) << StatusOutDrop;
    wr(16'(status), StatusAll);
    wr(16'(mask), '0);
    check(16'(status), '0, "before any beam drop");

    for (int l = 0; l < NumLinks; l++) begin
      // Drop one beam packet with every interrupt masked
      $display("control_%s: beam drop on link %0d", Config, l);
      pulse_beam_drop(NumLinks'(1) << l);
      idle(3);
      check_status_bit(drop_bit, $sformatf("a beam drop on link %0d", l));
    end

    // Drop on both links and an antenna packet in one cycle
    $display("control_%s: beam drops on both links with an antenna drop", Config);
    wr(16'(mask), drop_bit);
    beam_drop = '1;
    stream_events[0].out_drop = 1'b1;
    @(negedge clk);
    beam_drop = '0;
    stream_events = '0;
    expect_irq(1'b0, "in the cycle after the drops");
    @(negedge clk);
    expect_irq(1'b1, "two cycles after the drops");
    check(16'(status), drop_bit, "after drops from three sources in one cycle");

    // Drop in the clearing cycle, which keeps the bit
    $display("control_%s: beam drop in the cycle of a W1C", Config);
    write_status(drop_bit, waits);
    check(16'(status), '0, "after W1C of the three drops");
    pulse_beam_drop(NumLinks'(1));
    idle(2);
    fork
      write_status(drop_bit, later_waits);
      begin
        idle(longint'(waits));
        pulse_beam_drop(NumLinks'(1) << (NumLinks - 1));
      end
    join
    if (later_waits != waits) begin
      fail($sformatf("STATUS write took %0d wait cycles, then %0d", waits, later_waits));
    end
    check(16'(status), drop_bit, "after a beam drop in the clearing cycle");

    // Drop one cycle before the clearing cycle, which the write clears
    if (waits >= 1) begin
      fork
        write_status(drop_bit, later_waits);
        begin
          idle(longint'(waits - 1));
          pulse_beam_drop(NumLinks'(1));
        end
      join
    end else begin
      pulse_beam_drop(NumLinks'(1));
      write_status(drop_bit, later_waits);
    end
    check(16'(status), '0, "after a beam drop in the cycle before the clear");
    idle(3);
    expect_irq(1'b0, "after the last clear");
    wr(16'(mask), '0);
    end_test("status_beam_drop");
  endtask

  // Antenna and dump drops of one stream in STATUS.out_drop
  task automatic pulse_stream_drop(input int s, input bit dump);
    stream_events[s].spec_drop = dump;
    stream_events[s].out_drop  = !dump;
    @(negedge clk);
    stream_events = '0;
  endtask

  // Every drop counter but the named one must read 0, and the named one 1
  task automatic check_drop_counters(input string name, input string what);
    for (int s = 0; s < NumStreams; s++) begin
      string counter;
      counter = $sformatf("CNT_OUT_DROP[%0d]", s);
      check(16'(addr_of(counter)), counter == name, $sformatf("%s after %s", counter, what));
      if (SpectrometerEnable) begin
        counter = $sformatf("CNT_SPEC_DROP[%0d]", s);
        check(16'(addr_of(counter)), counter == name, $sformatf("%s after %s", counter, what));
      end
    end
    if (BeamEnable) begin
      for (int l = 0; l < NumLinks; l++) begin
        string counter;
        counter = $sformatf("CNT_LINK_BEAM_OUT_DROP[%0d]", l);
        check(16'(addr_of(counter)), '0, $sformatf("%s after %s", counter, what));
      end
    end
    wr(16'(addr_of(name)), '0);
  endtask

  task automatic test_status_stream_drop();
    int unsigned        status;
    int unsigned        mask;
    logic        [31:0] drop_bit;
    int                 waits;
    int                 later_waits;
    int                 kinds;
    begin_test("status_stream_drop");
    status   = addr_of("STATUS");
    mask     = addr_of("IRQ_MASK");
    drop_bit = 32'(1) << StatusOutDrop;
    kinds    = SpectrometerEnable ? 2 : 1;
    wr(16'(status), StatusAll);
    wr(16'(mask), '0);
    check(16'(status), '0, "before any drop");

    // Clear the drop counters that earlier cases left counting
    for (int s = 0; s < NumStreams; s++) begin
      wr(16'(addr_of($sformatf("CNT_OUT_DROP[%0d]", s))), '0);
      if (SpectrometerEnable) begin
        wr(16'(addr_of($sformatf("CNT_SPEC_DROP[%0d]", s))), '0);
      end
    end
    if (BeamEnable) begin
      for (int l = 0; l < NumLinks; l++) begin
        wr(16'(addr_of($sformatf("CNT_LINK_BEAM_OUT_DROP[%0d]", l))), '0);
      end
    end

    for (int kind = 0; kind < kinds; kind++) begin
      string label;
      string prefix;
      label  = kind == 1 ? "dump" : "antenna";
      prefix = kind == 1 ? "CNT_SPEC_DROP" : "CNT_OUT_DROP";
      for (int s = 0; s < NumStreams; s++) begin
        // Drop one packet of one stream with every interrupt masked
        $display("control_%s: %s drop on stream %0d", Config, label, s);
        pulse_stream_drop(s, kind == 1);
        idle(3);
        check_status_bit(drop_bit, $sformatf("a %s drop on stream %0d", label, s));
        check_drop_counters($sformatf("%s[%0d]", prefix, s), $sformatf("a %s drop on stream %0d",
                                                                        label, s));
      end

      // Interrupt two cycles after the drop, with its enable set beforehand
      $display("control_%s: %s drop with the interrupt enabled", Config, label);
      wr(16'(mask), drop_bit);
      idle(2);
      expect_irq(1'b0, $sformatf("before a %s drop", label));
      pulse_stream_drop(NumStreams - 1, kind == 1);
      expect_irq(1'b0, $sformatf("in the cycle after a %s drop", label));
      @(negedge clk);
      expect_irq(1'b1, $sformatf("two cycles after a %s drop", label));
      check(16'(status), drop_bit, $sformatf("after a %s drop", label));

      // Drop in the clearing cycle, which keeps the bit
      $display("control_%s: %s drop in the cycle of a W1C", Config, label);
      write_status(drop_bit, waits);
      check(16'(status), '0, $sformatf("after W1C of a %s drop", label));
      fork
        write_status(drop_bit, later_waits);
        begin
          idle(longint'(waits));
          pulse_stream_drop(0, kind == 1);
        end
      join
      if (later_waits != waits) begin
        fail($sformatf("STATUS write took %0d wait cycles, then %0d", waits, later_waits));
      end
      check(16'(status), drop_bit, $sformatf("after a %s drop in the clearing cycle", label));

      // Drop one cycle before the clearing cycle, which the write clears
      if (waits >= 1) begin
        fork
          write_status(drop_bit, later_waits);
          begin
            idle(longint'(waits - 1));
            pulse_stream_drop(0, kind == 1);
          end
        join
      end else begin
        pulse_stream_drop(0, kind == 1);
        write_status(drop_bit, later_waits);
      end
      check(16'(status), '0, $sformatf("after a %s drop in the cycle before the clear", label));
      idle(3);
      expect_irq(1'b0, $sformatf("after the last %s clear", label));
      wr(16'(mask), '0);

      // The two drops on stream 0 around the clears and the one on the last stream were counted
      check(16'(addr_of($sformatf("%s[0]", prefix))), NumStreams == 1 ? 3 : 2, $sformatf(
            "after the %s drops around the clears", label));
      wr(16'(addr_of($sformatf("%s[0]", prefix))), '0);
      if (NumStreams > 1) begin
        check(16'(addr_of($sformatf("%s[%0d]", prefix, NumStreams - 1))), 1,
              $sformatf("after one %s drop", label));
        wr(16'(addr_of($sformatf("%s[%0d]", prefix, NumStreams - 1))), '0);
      end
    end
    end_test("status_stream_drop");
  endtask

  // Table time-outs in STATUS.table_timeout
  localparam int unsigned StatusTableTimeout = 11;
  localparam int unsigned TableTimeoutCycles = 64;

  task automatic test_status_table_timeout();
    int unsigned        status;
    int unsigned        mask;
    logic        [31:0] timeout_bit;
    logic        [31:0] rdata;
    begin_test("status_table_timeout");
    status      = addr_of("STATUS");
    mask        = addr_of("IRQ_MASK");
    timeout_bit = 32'(1) << StatusTableTimeout;
    ram_ready   = 1'b1;
    wr(16'(status), StatusAll);
    wr(16'(mask), '0);
    wr(16'(addr_of("TBL_SEL")), 32'h12);
    wr(16'(addr_of("TBL_INDEX")), 32'd400);
    check(16'(status), '0, "before any time-out");

    // Time out a read, which is not a posted write
    $display("control_%s: table read with no answer", Config);
    responder_hold = 1'b1;
    rd(16'(addr_of("TBL_DATA")), rdata, 1'b1);
    if (rdata !== '0) begin
      fail($sformatf("timed-out read returned %h", rdata));
    end
    check(16'(status), '0, "after a read time-out");

    // Time out a posted write with every interrupt masked
    $display("control_%s: posted table write with no answer", Config);
    wr(16'(addr_of("TBL_DATA")), 32'h0004_0000);
    idle(TableTimeoutCycles + 8);
    responder_hold = 1'b0;
    check_status_bit(timeout_bit, "a write time-out");

    // Answer a posted write, which leaves the bit clear
    $display("control_%s: posted table write with an answer", Config);
    wr(16'(addr_of("TBL_DATA")), 32'h0004_0001);
    idle(TableTimeoutCycles + 8);
    check(16'(status), '0, "after an answered write");
    expect_irq(1'b0, "after an answered write");
    wr(16'(addr_of("TBL_SEL")), 32'h10);
    wr(16'(addr_of("TBL_INDEX")), '0);
    end_test("status_table_timeout");
  endtask

  `include "tb_control_races.svh"

  initial begin
    $display("control testbench, config %s: %0d streams, MaxLog2N %0d, beams %0d", Config,
             NumStreams, MaxLog2N, BeamEnable);
    load_table();
    load_known();
    reset_mirror();
    idle(4);
    if (case_on("first_access")) begin
      test_first_access();
    end else begin
      // Release the reset here when a later case runs alone
      rst_n = 1'b0;
      idle(3);
      rst_n = 1'b1;
      idle(2);
    end
    if (case_on("reset_values")) test_reset_values();
    if (case_on("access_types")) test_access_types();
    if (case_on("unmapped")) test_unmapped();
    if (case_on("absent_registers")) test_absent_registers();
    if (case_on("strobe")) test_strobe();
    if (case_on("back_to_back")) test_back_to_back();
    if (case_on("ingest_cfg")) test_ingest_cfg();
    if (case_on("status_irq")) test_status_irq();
    if (case_on("counters")) test_counters();
    if (case_on("ecc")) test_ecc();
    if (case_on("ecc_instance")) test_ecc_instance();
    if (case_on("time_latch")) test_time_latch();
    if (case_on("ram_wait")) test_ram_wait();
    if (case_on("start_stop")) test_start_stop();
    if (case_on("table")) test_table();
    if (case_on("beam_words")) test_beam_words();
    if (case_on("arm_behind_table")) test_arm_behind_table();
    if (case_on("table_full")) test_table_full();
    if (case_on("reset_mid_transfer")) test_reset_mid_transfer();
    if (case_on("relock_edge")) test_relock_edge();
    if (case_on("status_beam_drop")) test_status_beam_drop();
    if (case_on("status_stream_drop")) test_status_stream_drop();
    if (case_on("status_table_timeout")) test_status_table_timeout();
    if (case_on("lock_window")) test_lock_window();
    if (case_on("arm_sees_write")) test_arm_sees_write();
    if (case_on("release_window")) test_release_window();
    if (case_on("release_status")) test_release_status();
    if (case_on("relock_release")) test_relock_release();
    if (case_on("bank_refusals")) test_bank_refusals();
    if (case_on("check_waits")) test_check_waits();
    if (case_on("counter_clear_edge")) test_counter_clear_edge();
    if (case_on("table_wait_release")) test_table_wait_release();
    if (case_on("cancel_window")) test_cancel_window();
    case_check($sformatf("control_%s", Config));
    if (errors == 0) begin
      $display("control_%s: all tests passed in %0d cycles", Config, cycle);
    end else begin
      $display("control_%s: %0d errors, %0d of them in known failures", Config, errors,
               known_errors);
    end
    if (errors != known_errors) begin
      $fatal(1, "control_%s failed", Config);
    end
    $finish;
  end

endmodule
