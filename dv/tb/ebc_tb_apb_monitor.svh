// APB port monitor

class ebc_tb_apb_transfer;
  bit write;
  bit [15:0] address;
  bit [31:0] write_data;
  bit [3:0] strobe;
  bit [31:0] read_data;
  bit error;

  // Core cycles, numbered by the rising edge that starts them
  longint unsigned setup_cycle;
  longint unsigned ready_cycle;
  int unsigned access_cycles;
  longint unsigned idle_before;

  function longint unsigned commit_cycle();
    return ready_cycle - 1;
  endfunction
endclass

class ebc_tb_apb_monitor;
  virtual ebc_tb_apb_if vif;
  virtual ebc_tb_node_if nif;
  string name;

  // Check every transfer against the wait rules of the interface specification
  bit check_waits = 1'b0;

  // Clear until the test has read LOCK.ram_ready after the last core reset
  bit rams_ready = 1'b0;

  // Transfers kept for the test, when keep is set
  bit keep = 1'b0;
  ebc_tb_apb_transfer done[$];

  int unsigned exact_checks = 0;
  int unsigned bounded_checks = 0;
  int unsigned wait_errors = 0;

  // Control block timing of the interface specification (Transfers, Banks and arms)
  localparam int unsigned CheckCycles = 5;
  localparam int unsigned FirstAccessLimit = 5;

  // A posted table write ends within 64 cycles per stream, so four writes to
  // four streams are answered within this many cycles of the last one
  localparam int unsigned PostedDrainCycles = 4 * 4 * 66;

  local ebc_tb_apb_transfer open;
  local longint unsigned last_ready = 0;
  local bit any_transfer = 1'b0;
  local longint unsigned arm_commit = 0;
  local bit arm_seen = 1'b0;
  local longint unsigned table_write_commit = 0;
  local bit table_write_seen = 1'b0;
  longint unsigned reset_rise = 0;
  local bit reset_seen = 1'b0;
  local bit reset_low = 1'b0;

  function new(string name, virtual ebc_tb_apb_if vif, virtual ebc_tb_node_if nif);
    this.name = name;
    this.vif = vif;
    this.nif = nif;
  endfunction

  // Rising edges of the core clock fall at 16 k + 8, so cycle k starts at one
  // and its falling edge is at 16 k + 16
  static function longint unsigned edge_cycle();
    return ($time - 8) / 16;
  endfunction

  static function longint unsigned middle_cycle();
    return ($time - 16) / 16;
  endfunction

  // Sample the port in the middle of every core cycle
  task run();
    forever begin
      @(negedge vif.clk);
      sample(middle_cycle());
    end
  endtask

  local function void sample(longint unsigned cycle);
    if (nif.rst_core_n !== 1'b1) begin
      reset_low = 1'b1;
      open = null;
      return;
    end
    if (reset_low) begin
      reset_low  = 1'b0;
      reset_seen = 1'b1;
      reset_rise = cycle;
      rams_ready = 1'b0;
      arm_seen = 1'b0;
      table_write_seen = 1'b0;
    end
    if (vif.psel !== 1'b1) begin
      open = null;
      return;
    end

    // Open a transfer at its setup phase
    if (vif.penable !== 1'b1) begin
      open = new();
      open.write = vif.pwrite;
      open.address = vif.paddr;
      open.write_data = vif.pwdata;
      open.strobe = vif.pstrb;
      open.setup_cycle = cycle;
      open.idle_before = any_transfer ? cycle - last_ready - 1 : '1;
      return;
    end
    if (open == null) return;
    open.access_cycles++;
    if (vif.pready !== 1'b1) return;

    // Close it in the cycle with PREADY high
    open.ready_cycle = cycle;
    open.read_data = vif.prdata;
    open.error = vif.pslverr === 1'b1;
    last_ready = cycle;
    any_transfer = 1'b1;
    if (check_waits) check(open);
    if (open.write && open.address == RegArmCmd && !open.error &&
        open.write_data[1:0] inside {2'b01, 2'b10}) begin
      arm_commit = open.commit_cycle();
      arm_seen   = 1'b1;
    end
    if (open.write && open.address == RegTblData && !open.error) begin
      table_write_commit = open.commit_cycle();
      table_write_seen   = 1'b1;
    end
    if (keep) done.push_back(open);
    open = null;
  endfunction

  local function void wait_error(ebc_tb_apb_transfer item, string rule);
    wait_errors++;
    ebc_tb_log::error($sformatf(
                      "%s: %s of 0x%04h set up in cycle %0d had PREADY high in access cycle %0d, %s",
                      name, item.write ? "write" : "read", item.address, item.setup_cycle,
                      item.access_cycles, rule));
  endfunction

  // Compare the access cycles with the rule that applies to the transfer
  local function void check(ebc_tb_apb_transfer item);
    longint unsigned first_access;
    longint unsigned expected;
    bit table_data;
    bit check_wait;
    first_access = item.setup_cycle + 1;

    // Every transfer has at least its one wait state
    if (item.access_cycles < 2) begin
      wait_error(item, "PREADY must be low in the first access cycle");
      return;
    end

    // A setup phase in the two synchronizer cycles is taken up when the block leaves reset
    if (reset_seen && item.setup_cycle < reset_rise + 2) begin
      bounded_checks++;
      if (item.setup_cycle == reset_rise && item.ready_cycle > reset_rise + FirstAccessLimit - 1)
        wait_error(item, $sformatf("the first access after the core reset must have PREADY high by the fifth cycle (%0d)",
                                   reset_rise + FirstAccessLimit - 1));
      return;
    end

    table_data = item.address == RegTblData;
    check_wait = (item.write && item.address inside {RegArmCmd, RegRelock}) ||
        (!item.write && item.address == RegArmResult);

    // Table transfers wait for room or for answers, which the ports do not show
    if (table_data) begin
      bounded_checks++;
      return;
    end

    // ARM_CMD, RELOCK and ARM_RESULT wait for a running check and commit in
    // its fifth cycle at the earliest
    if (check_wait) begin
      if (item.write && item.address == RegArmCmd &&
          (!rams_ready || (table_write_seen && first_access < table_write_commit + PostedDrainCycles))) begin
        bounded_checks++;
        if (arm_seen && item.commit_cycle() < arm_commit + CheckCycles)
          wait_error(item, $sformatf("it must not commit before cycle %0d", arm_commit + CheckCycles));
        return;
      end
      expected = first_access;
      if (arm_seen && arm_commit + CheckCycles > expected) expected = arm_commit + CheckCycles;
      exact_checks++;
      if (item.commit_cycle() != expected)
        wait_error(item, $sformatf("it must commit in cycle %0d (%0d cycles after the ARM_CMD commit in %0d)",
                                   expected, expected - arm_commit, arm_commit));
      return;
    end

    // Every other register transfer has exactly one wait state
    exact_checks++;
    if (item.access_cycles != 2) wait_error(item, "a register transfer has exactly one wait state");
  endfunction
endclass
