// Register table and test reports of the control unit testbenches

// The including module declares clk, Config, UnitName and WatchdogCycles.

typedef struct {
  int unsigned   addr;
  string access;
  logic [31:0]   reset;
  logic [31:0]   mask;
  bit            directed;
  string         name;
} reg_entry_t;

localparam int unsigned ErrorsShown = 20;

reg_entry_t regs[$];

int errors = 0;
int test_errors = 0;
string current_test = "setup";
longint cycle = 0;

// Stop a test that hangs
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > WatchdogCycles) begin
    $display("TEST %s_%s.%s FAIL (cycle watchdog at %0d cycles)", UnitName, Config, current_test,
             cycle);
    $fatal(1, "watchdog");
  end
end

// Count an error, printing the first few of each test
function automatic void fail(string text);
  errors++;
  if (errors - test_errors <= ErrorsShown) begin
    $display("  error at cycle %0d: %s", cycle, text);
  end
endfunction

task automatic begin_test(input string name);
  test_errors  = errors;
  current_test = name;
  $display("%s_%s: running %s", UnitName, Config, name);
endtask

// Cases listed in the known failures file given by +known=, whose errors do not fail the run
bit known_cases[string];
int known_errors = 0;

task automatic load_known();
  string path;
  string line;
  string name;
  int    fd;
  if (!$value$plusargs("known=%s", path)) return;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    $fatal(1, "cannot open %s", path);
  end
  while ($fgets(line, fd) != 0) begin
    if (line.len() == 0 || line[0] == "#" || $sscanf(line, "%s", name) != 1) continue;
    known_cases[name] = 1'b1;
  end
  $fclose(fd);
endtask

task automatic end_test(input string name);
  if (errors != test_errors && known_cases.exists($sformatf("%s_%s.%s", UnitName, Config, name)))
  begin
    known_errors += errors - test_errors;
    $display("%s_%s.%s is a known failure", UnitName, Config, name);
  end
  if (errors == test_errors) begin
    $display("TEST %s_%s.%s PASS", UnitName, Config, name);
  end else begin
    $display("TEST %s_%s.%s FAIL (%0d errors)", UnitName, Config, name, errors - test_errors);
  end
endtask

// Read a table that scripts/gen_regs.py writes, named by the plusarg given
task automatic read_table(input string plusarg, output reg_entry_t entries[$]);
  string path;
  int    fd;
  string line;
  entries.delete();
  if (!$value$plusargs({plusarg, "=%s"}, path)) begin
    $fatal(1, "no +%s= table given", plusarg);
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    $fatal(1, "cannot open %s", path);
  end
  while ($fgets(
      line, fd
  ) != 0) begin
    reg_entry_t entry;
    int         directed;
    if (line.len() == 0 || line[0] == "#") begin
      continue;
    end
    if ($sscanf(
            line,
            "%h %s %h %h %d %s",
            entry.addr,
            entry.access,
            entry.reset,
            entry.mask,
            directed,
            entry.name
        ) != 6) begin
      $fatal(1, "unparsed table line: %s", line);
    end
    entry.directed = directed != 0;
    entries.push_back(entry);
  end
  $fclose(fd);
  if (entries.size() == 0) begin
    $fatal(1, "empty register table");
  end
  $display("  loaded %0d registers from %s", entries.size(), path);
endtask

// Read the table of this build
task automatic load_regs();
  read_table("regs", regs);
endtask
