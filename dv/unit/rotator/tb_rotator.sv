// Phase rotator testbench

module tb_rotator;

  import ebc_pkg::*;

  localparam int unsigned Stream = 1;
  localparam int unsigned ResetCycles = 5;
  localparam int unsigned DrainCycles = 32;
  localparam longint WatchdogCycles = 2_000_000;

  logic        clk;
  logic        rst_n;
  timebase_t   time_base;
  stream_sw_t  sw;
  model_step_t step;
  logic        in_valid;
  smp16_t      in_sample;
  logic        out_valid;
  smp16_t      out_sample;

  ebc_rotator #(
      .Stream(Stream)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .time_i     (time_base),
      .sw_i       (sw),
      .step_i     (step),
      .in_valid_i (in_valid),
      .in_i       (in_sample),
      .out_valid_o(out_valid),
      .out_o      (out_sample)
  );

  initial begin
    clk = 1'b0;
    forever #8 clk = ~clk;
  end

  string  stim_path;
  string  out_path;
  int     stim_fd;
  int     out_fd;
  longint inputs;
  longint outputs;
  longint cycles;

  // Dump every output sample
  always @(negedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) $fatal(1, "tb_rotator: watchdog after %0d cycles", cycles);
    if (rst_n && out_valid) begin
      $fdisplay(out_fd, "%h %h %h %h", out_sample.index, out_sample.flags, out_sample.data.re,
                out_sample.data.im);
      outputs++;
    end
  end

  // Drive one core cycle
  task automatic drive_cycle(logic slot, logic valid);
    time_base.slot = slot;
    in_valid = valid;
    @(negedge clk);
  endtask

  initial begin
    string         kind;
    int            phase;
    int            count;
    bit            pending;
    bit            cur_enable;
    bit            cur_dither;
    bit            next_enable;
    bit            next_dither;
    count_t        at;
    count_t        start;
    logic   [31:0] record_phase;
    logic   [31:0] record_inc;
    count_t        slot_count;
    bit            valid;
    index_t        index;
    logic   [ 1:0] flags;
    logic   [15:0] re;
    logic   [15:0] im;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "tb_rotator: +stim= missing");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "tb_rotator: +out= missing");
    stim_fd = $fopen(stim_path, "r");
    if (stim_fd == 0) $fatal(1, "tb_rotator: cannot open %s", stim_path);
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "tb_rotator: cannot write %s", out_path);

    // Hold reset with idle inputs
    rst_n = 1'b0;
    sw = '0;
    step = '0;
    in_valid = 1'b0;
    in_sample = '0;
    time_base = '0;
    time_base.locked = 1'b1;
    inputs = 0;
    outputs = 0;
    cycles = 0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;

    // Follow the stimulus, one slot per sample line, in cycles 0, 2, 4 and 6 of seven
    phase = 0;
    while ($fscanf(
        stim_fd, " %s", kind
    ) == 1) begin
      if (kind == "s") begin
        count = $fscanf(
            stim_fd,
            " %d %h %d %d %d %d",
            pending,
            at,
            cur_enable,
            cur_dither,
            next_enable,
            next_dither
        );
        if (count != 6) $fatal(1, "tb_rotator: bad switch line");
        sw.pending = pending;
        sw.at = at;
        sw.cur.enable = cur_enable;
        sw.cur.dither = cur_dither;
        sw.next.enable = next_enable;
        sw.next.dither = next_dither;
      end else if (kind == "r") begin
        count = $fscanf(stim_fd, " %h %h %h", start, record_phase, record_inc);
        if (count != 3) $fatal(1, "tb_rotator: bad record line");
        step.start = start;
        step.phase = record_phase;
        step.phase_inc = record_inc;
      end else if (kind == "x") begin
        count = $fscanf(stim_fd, " %h %d %h %h %h %h", slot_count, valid, index, flags, re, im);
        if (count != 6) $fatal(1, "tb_rotator: bad sample line");
        time_base.count   = slot_count;
        in_sample.index   = index;
        in_sample.flags   = flags;
        in_sample.data.re = re;
        in_sample.data.im = im;
        if (valid) inputs++;
        drive_cycle(1'b1, valid);
        if (phase != 3) begin
          time_base.count = slot_count + 1;
          drive_cycle(1'b0, 1'b0);
        end
        phase = (phase + 1) % 4;
        if (inputs % 16384 == 0 && valid) $display("tb_rotator: %0d samples in", inputs);
      end else begin
        $fatal(1, "tb_rotator: unknown line kind %s", kind);
      end
    end
    $fclose(stim_fd);

    // Drain the pipeline
    repeat (DrainCycles) drive_cycle(1'b0, 1'b0);
    $fclose(out_fd);
    $display("tb_rotator: %0d samples in, %0d out", inputs, outputs);
    if (inputs != outputs) $fatal(1, "tb_rotator: %0d samples lost", inputs - outputs);
    $finish;
  end

endmodule
