// Scrubbed RAM with its traffic and checker

module tb_scrub_lane #(
    parameter int unsigned DataWidth = 24,
    parameter int unsigned Depth = 48,
    parameter bit Scrub = 1'b1,
    parameter int unsigned Lane = 0,
    localparam int unsigned AddrWidth = $clog2(Depth),
    localparam int unsigned CodeWidth = ebc_secded_pkg::code_width(DataWidth)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic step_i,
    input int unsigned load_i,
    input int unsigned write_i,
    input int unsigned error_i,
    input int unsigned hazard_i,
    input int unsigned bound_i,
    input bit quiet_i,
    input bit inject_hold_i,
    output int unsigned failures_o,
    output int unsigned sec_seen_o,
    output int unsigned ded_seen_o,
    output int unsigned fixed_o,
    output int unsigned hazard_writes_o,
    output int unsigned scrub_reads_o
);

  import ebc_pkg::*;

  typedef struct {
    bit [AddrWidth-1:0] addr;
    bit [DataWidth-1:0] data;
    int unsigned flips;
  } expect_t;

  ecc_inject_t                 inject;
  logic                        init_done;
  logic                        req;
  logic                        we;
  logic        [AddrWidth-1:0] addr;
  logic        [DataWidth-1:0] wdata;
  logic                        rvalid;
  logic        [DataWidth-1:0] rdata;
  ecc_event_t                  err;

  ebc_ram_1p #(
      .DataWidth(DataWidth),
      .Depth    (Depth),
      .Group    (RamGain),
      .Scrub    (Scrub)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inject_i    (inject),
      .init_done_o (init_done),
      .req_i       (req),
      .we_i        (we),
      .addr_i      (addr),
      .wdata_i     (wdata),
      .rvalid_o    (rvalid),
      .rdata_o     (rdata),
      .err_o       (err),
      .scrub_step_i(step_i)
  );

  // Reference contents and the number of bits flipped in each stored word
  bit          [DataWidth-1:0] model_data  [Depth];
  int unsigned                 model_flips [Depth];
  longint                      bad_since   [Depth];
  bit                          reported    [Depth];
  expect_t                     user_reads  [    $];
  expect_t                     scrub_reads [    $];
  int unsigned                 hazard_wait;
  bit          [AddrWidth-1:0] hazard_addr;
  longint                      cycle;
  int unsigned                 last_bound;
  bit          [          2:0] user_pipe;
  bit          [          2:0] scrub_pipe;

  function automatic void fail(string text);
    failures_o++;
    if (failures_o <= 20) begin
      $display("tb_scrub: lane %0d cycle %0d: %s", Lane, cycle, text);
    end
  endfunction

  function automatic void clear_model();
    for (int unsigned a = 0; a < Depth; a++) begin
      model_data[a] = '0;
      model_flips[a] = 0;
      bad_since[a] = -1;
      reported[a] = 1'b0;
    end
    user_reads.delete();
    scrub_reads.delete();
    hazard_wait = 0;
    user_pipe   = '0;
    scrub_pipe  = '0;
  endfunction

  function automatic bit [DataWidth-1:0] random_data();
    bit [63:0] value;
    value = {$urandom(), $urandom()};
    return value[DataWidth-1:0];
  endfunction

  initial begin
    failures_o = 0;
    sec_seen_o = 0;
    ded_seen_o = 0;
    fixed_o = 0;
    hazard_writes_o = 0;
    scrub_reads_o = 0;
    cycle = 0;
    last_bound = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    inject = '0;
    clear_model();
  end

  // Watch the access of each cycle and check the results before the edge
  always @(posedge clk_i) begin
    bit user_active;
    bit scrub_read;
    bit scrub_write;
    expect_t entry;
    bit [AddrWidth-1:0] array_addr;

    cycle++;
    if (!rst_ni) begin
      clear_model();
    end else begin
      user_active = req && init_done;
      array_addr  = u_ram.array_addr;

      // Classify the array access of this cycle
      scrub_read  = !user_active && init_done && u_ram.array_req && !u_ram.array_we;
      scrub_write = !user_active && init_done && u_ram.array_req && u_ram.array_we;
      if (!Scrub && (scrub_read || scrub_write)) begin
        fail("array access without a request on an unscrubbed RAM");
      end

      // Check the write-back against the reference word
      if (scrub_write) begin
        fixed_o++;
        if (model_flips[array_addr] != 1) begin
          fail($sformatf(
               "write-back to word %0d, which holds %0d flipped bits",
               array_addr,
               model_flips[array_addr]
               ));
        end
        if (u_ram.array_data !== model_data[array_addr]) begin
          fail($sformatf(
               "write-back of word %0d: %h, expected %h",
               array_addr,
               u_ram.array_data,
               model_data[array_addr]
               ));
        end
        if (u_ram.code_flip != '0) begin
          fail("injection applied to a write-back");
        end
        model_flips[array_addr] = 0;
        bad_since[array_addr]   = -1;
      end

      // Record reads with the state the word has in this cycle
      if (scrub_read) begin
        scrub_reads_o++;
        scrub_reads.push_back('{addr: array_addr, data: model_data[array_addr],
                              flips: model_flips[array_addr]});
        if (hazard_i != 0 && hazard_wait == 0 && ($urandom % 100) < hazard_i) begin
          hazard_wait = 1 + $urandom % 4;
          hazard_addr = array_addr;
        end
      end
      if (user_active && !we) begin
        user_reads.push_back('{addr: addr, data: model_data[addr], flips: model_flips[addr]});
      end
      if (user_active && we) begin
        model_data[addr] = wdata;
        model_flips[addr] = inject.enable ? (inject.double_bit ? 2 : 1) : 0;
        bad_since[addr] = inject.enable ? cycle : -1;
        reported[addr] = 1'b0;
      end

      // Compare results two cycles after their reads
      user_pipe  = {user_pipe[1:0], user_active && !we};
      scrub_pipe = {scrub_pipe[1:0], scrub_read};
      if (rvalid !== user_pipe[2]) begin
        fail($sformatf("rvalid %b, expected %b", rvalid, user_pipe[2]));
      end
      if (user_pipe[2]) begin
        entry = user_reads.pop_front();
        if (err.sec !== (entry.flips == 1) || err.ded !== (entry.flips == 2)) begin
          fail($sformatf(
               "user read of word %0d: sec %b ded %b with %0d flipped bits",
               entry.addr,
               err.sec,
               err.ded,
               entry.flips
               ));
        end
        if (entry.flips < 2 && rdata !== entry.data) begin
          fail($sformatf("user read of word %0d: %h, expected %h", entry.addr, rdata, entry.data));
        end
        if ((err.sec || err.ded) && err.addr !== 20'(entry.addr)) begin
          fail($sformatf("user read error address %0d, expected %0d", err.addr, entry.addr));
        end
      end else if (scrub_pipe[2]) begin
        entry = scrub_reads.pop_front();
        if (err.sec !== (entry.flips == 1) || err.ded !== (entry.flips == 2)) begin
          fail($sformatf(
               "scrub read of word %0d: sec %b ded %b with %0d flipped bits",
               entry.addr,
               err.sec,
               err.ded,
               entry.flips
               ));
        end
        if ((err.sec || err.ded) && err.addr !== 20'(entry.addr)) begin
          fail($sformatf("scrub error address %0d, expected %0d", err.addr, entry.addr));
        end
        if (err.sec) begin
          sec_seen_o++;
        end
        if (err.ded) begin
          ded_seen_o++;
          if (model_flips[entry.addr] == 2) begin
            reported[entry.addr]  = 1'b1;
            bad_since[entry.addr] = -1;
          end
        end
      end else if (err.sec || err.ded) begin
        fail("error event without a read");
      end

      // Check that every damaged word is fixed or reported in time
      if (bound_i != last_bound) begin
        for (int unsigned a = 0; a < Depth; a++) begin
          if (bad_since[a] >= 0) begin
            bad_since[a] = cycle;
          end
        end
      end
      last_bound = bound_i;
      if (bound_i != 0) begin
        for (int unsigned a = 0; a < Depth; a++) begin
          if (bad_since[a] >= 0 && cycle - bad_since[a] > longint'(bound_i)) begin
            fail($sformatf(
                 "word %0d with %0d flipped bits not handled %0d cycles after its write",
                 a,
                 model_flips[a],
                 bound_i
                 ));
            bad_since[a] = -1;
          end
        end
      end else begin
        for (int unsigned a = 0; a < Depth; a++) begin
          if (bad_since[a] >= 0) begin
            bad_since[a] = cycle;
          end
        end
      end

    end
  end

  // Drive the next request after the edge
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      req = 1'b0;
      we = 1'b0;
      inject = '0;
    end else begin
      req = 1'b0;
      we = 1'b0;
      inject = '0;

      // Hold a single-bit injection on, as software does between two writes
      if (inject_hold_i) begin
        inject.enable = 1'b1;
        inject.group  = RamGain;
        inject.bit_a  = 10'(Lane + 2);
      end
      if (init_done && !quiet_i) begin
        if (hazard_wait != 0) begin
          hazard_wait--;
          if (hazard_wait == 0) begin
            req = 1'b1;
            we = 1'b1;
            addr = hazard_addr;
            wdata = random_data();
            hazard_writes_o++;
          end
        end
        if (!req && ($urandom % 100) < load_i) begin
          req = 1'b1;
          we = ($urandom % 100) < write_i;
          addr = AddrWidth'($urandom % Depth);
          wdata = random_data();
          if (we && ($urandom % 100) < error_i) begin
            inject.enable = 1'b1;
            inject.group = RamGain;
            inject.double_bit = ($urandom % 3) == 0;
            inject.bit_a = 10'($urandom % CodeWidth);
            inject.bit_b = 10'((32'(inject.bit_a) + 1 + $urandom % (CodeWidth - 1)) % CodeWidth);
          end
        end
      end
    end
  end

endmodule
