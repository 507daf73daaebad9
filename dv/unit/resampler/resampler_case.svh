
// Resampler test case

// Inputs and delay profile of one test case
class resampler_case;
  string   name;
  longint  first_count;
  longint  start;
  int      slots;
  longint  seg_start[$];
  longint  seg_delay[$];
  longint  seg_inc[$];
  byte     sample_re[];
  byte     sample_im[];
  bit      filled[];
  bit      corrupt[];
  longint  inject_first;
  longint  inject_last;
  bit      inject_double;
  bit      inject_used;
  int      reset_after;
  longint  enable_after;
  longint  restart_gap;
  longint  restart_start;
  int      restart_slots;
  int unsigned seed;

  // Coefficient table as loaded, and the state of each phase word
  int      coef[ebc_pkg::ResamplerPhases * ebc_pkg::ResamplerTaps];
  bit      coef_ded[ebc_pkg::ResamplerPhases];
  bit      coef_unknown[ebc_pkg::ResamplerPhases];
  bit      load_with_slots;
  bit      load_all;
  bit      phase_used[ebc_pkg::ResamplerPhases];

  function new(string case_name, longint first, int slot_count, int unsigned seed_value,
               int span = 0);
    name = case_name;
    first_count = first;
    slots = slot_count;
    seed = seed_value;
    start = ((first_count + 556) & ~longint'(511)) + 512;
    inject_used = 0;
    reset_after = 0;
    enable_after = 200;
    load_with_slots = 0;
    load_all = 0;
    sample_re = new[slots + span + 8192];
    sample_im = new[slots + span + 8192];
    filled = new[slots + span + 8192];
    corrupt = new[slots + span + 8192];
    foreach (sample_re[i]) begin
      sample_re[i] = byte'(next_random());
      sample_im[i] = byte'(next_random());
    end
  endfunction

  // Keep the test data independent of the simulator's random generator
  function int unsigned next_random();
    seed = seed ^ (seed << 13);
    seed = seed ^ (seed >> 17);
    seed = seed ^ (seed << 5);
    return seed;
  endfunction

  function int random_below(int limit);
    return int'(next_random() % unsigned'(limit));
  endfunction

  // Coefficients from -limit to +limit, with one in 256 anywhere in 16 bits
  function void random_coefficients(int limit);
    foreach (coef[i]) begin
      if (random_below(256) == 0) coef[i] = random_below(65536) - 32768;
      else coef[i] = random_below(2 * limit + 1) - limit;
    end
  endfunction

  // Take the default table from its generated file
  function bit default_coefficients(string path);
    logic [15:0] words[ebc_pkg::ResamplerPhases * ebc_pkg::ResamplerTaps];
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("  cannot open %s", path);
      return 0;
    end
    $fclose(fd);
    foreach (words[i]) words[i] = 16'hxxxx;
    $readmemh(path, words);
    foreach (words[i]) begin
      if ($isunknown(words[i])) begin
        $display("  %s has no word %0d", path, i);
        return 0;
      end
      coef[i] = int'($signed(words[i]));
    end
    return 1;
  endfunction

  // Mark the phases that the outputs of the run read, and clear the others,
  // which stay cleared in the RAM as well
  function void select_phases(longint last_output);
    longint delay;
    longint inc;
    longint step;
    if (load_all) begin
      foreach (phase_used[p]) phase_used[p] = 1;
      return;
    end
    foreach (phase_used[p]) phase_used[p] = 0;
    for (longint n = start; n <= last_output; n++) begin
      step = n & ~longint'(63);
      record(step, delay, inc);
      phase_used[phase_of(wrap56(delay + (n - step) * inc))] = 1;
    end
    foreach (phase_used[p]) begin
      if (!phase_used[p]) begin
        for (int tap = 0; tap < 24; tap++) coef[p*24+tap] = 0;
      end
    end
  endfunction

  // Phase word that a delay reads, also when its integer part is clamped
  function int phase_of(longint d);
    return int'((d >>> 30) & 1023);
  endfunction

  function void add_segment(longint at, real delay, real inc);
    seg_start.push_back(at);
    seg_delay.push_back(longint'(delay * 2.0 ** 40));
    seg_inc.push_back(longint'(inc * 2.0 ** 40));
  endfunction

  // Continue the running delay from a count with a new increment
  function void bend(longint at, real inc);
    seg_delay.push_back(delay_at(at));
    seg_start.push_back(at);
    seg_inc.push_back(longint'(inc * 2.0 ** 40));
  endfunction

  function longint wrap56(longint value);
    return (value <<< 8) >>> 8;
  endfunction

  function longint delay_at(longint at);
    int k;
    k = seg_start.size() - 1;
    while (k > 0 && seg_start[k] > at) k--;
    return wrap56(seg_delay[k] + (at - seg_start[k]) * seg_inc[k]);
  endfunction

  // Step record of the evaluator, zero while the stream is stopped
  function void record(longint step_start, output longint delay, output longint inc);
    int k;
    delay = 0;
    inc = 0;
    if (step_start < start || seg_start.size() == 0) return;
    k = seg_start.size() - 1;
    while (k > 0 && seg_start[k] > step_start) k--;
    delay = wrap56(seg_delay[k] + (step_start - seg_start[k]) * seg_inc[k]);
    inc = seg_inc[k];
  endfunction

  function void fill_range(longint first, longint last);
    for (longint t = first; t <= last; t++) begin
      filled[t-first_count] = 1;
      sample_re[t-first_count] = 0;
      sample_im[t-first_count] = 0;
    end
  endfunction
endclass
