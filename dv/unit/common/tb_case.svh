// Named case selection

// Cases picked by +case=NAME, every case without it
int cases_picked = 0;

function automatic bit case_on(string name);
  string only;
  if (!$value$plusargs("case=%s", only)) return 1'b1;
  if (only != name) return 1'b0;
  cases_picked++;
  return 1'b1;
endfunction

// Fail a run whose +case names no case of this testbench, so that a wrong name never passes
function automatic void case_check(string unit);
  string only;
  if ($value$plusargs("case=%s", only) && cases_picked == 0) begin
    $display("TEST %s_case_%s FAIL (no such case)", unit, only);
    $fatal(1, "%s: no case named %s", unit, only);
  end
endfunction
