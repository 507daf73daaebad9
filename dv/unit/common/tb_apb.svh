// APB4 master of the control unit testbenches

// The including module declares clk, cycle, the APB signals psel to pslverr, Config, UnitName,
// current_test, fail() and register_written(), which is called after every write that
// returns no PSLVERR.

localparam int unsigned ApbWaitLimit = 100_000;

// Drive one transfer from a falling edge, with random PWDATA on reads, and give its wait
// cycles and its commit cycle
task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                   input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                   output int waits, output longint unsigned commit);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  pwdata = write ? data : $urandom();
  pstrb = write ? strb : 4'h0;
  @(negedge clk);
  penable = 1'b1;
  waits   = 0;
  while (!pready) begin
    @(negedge clk);
    waits++;
    if (waits > ApbWaitLimit) begin
      $display("TEST %s_%s.%s FAIL (transfer to %h never completed)", UnitName, Config,
               current_test, addr);
      $fatal(1, "transfer time-out");
    end
  end
  commit = 64'(cycle) - 1;
  rdata  = prdata;
  err    = pslverr;
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
endtask

task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 1'b0);
  logic [31:0] rdata;
  bit err;
  int waits;
  longint unsigned commit;
  apb(1'b1, addr, data, 4'hf, rdata, err, waits, commit);
  if (err != expect_err) begin
    fail($sformatf("write %h to %h: PSLVERR %0d, expected %0d", data, addr, err, expect_err));
  end
  if (!err) begin
    register_written(addr, data);
  end
endtask

task automatic rd(input logic [15:0] addr, output logic [31:0] data, input bit expect_err = 1'b0);
  bit err;
  int waits;
  longint unsigned commit;
  apb(1'b0, addr, '0, 4'h0, data, err, waits, commit);
  if (err != expect_err) begin
    fail($sformatf("read %h: PSLVERR %0d, expected %0d", addr, err, expect_err));
  end
endtask

task automatic check(input logic [15:0] addr, input logic [31:0] expected, input string what = "");
  logic [31:0] data;
  rd(addr, data);
  if (data !== expected) begin
    fail($sformatf("read %h %s: %h, expected %h", addr, what, data, expected));
  end
endtask

task automatic idle(input longint unsigned cycles);
  repeat (cycles) @(negedge clk);
endtask
