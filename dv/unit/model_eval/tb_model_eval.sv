// Model evaluator testbench

module tb_model_eval #(
    parameter int unsigned NumStreams = 4
) (
    input logic clk
);

  import ebc_pkg::*;

  localparam int unsigned PublishLead = 112;
  localparam int unsigned StepSamples = 64;
  localparam int unsigned ResetCycles = 5;

  typedef struct {
    count_t     apply;
    int         stream;
    stream_sw_t value;
  } event_t;

  logic                         rst_n;
  timebase_t                    time_base;
  stream_sw_t  [NumStreams-1:0] sw;
  model_step_t [NumStreams-1:0] step;

  ebc_model_eval #(
      .NumStreams(NumStreams)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .time_i(time_base),
      .sw_i  (sw),
      .step_o(step)
  );

  string  stim_path;
  string  out_path;
  int     stim_fd;
  int     out_fd;
  int     streams;
  int     fast;
  int     cycles_per_step;
  longint windows;
  longint sample_every;
  count_t start_count;
  count_t first_check;
  int     event_count;
  event_t events          [$];
  int     next_event;
  longint unstable;
  longint written;
  longint jump_window;
  bit     jumped;

  // Read one settings bank, fields in a fixed order
  function automatic stream_cfg_t read_cfg(int fd);
    stream_cfg_t cfg;
    bit          enable;
    bit          model_load;
    bit          dither;
    int          count;
    diff_t       word;
    cfg = '0;
    cfg.log2n = 4'd13;
    count = $fscanf(fd, " %d %d %d", enable, model_load, dither);
    if (count != 3) $fatal(1, "tb_model_eval: bad bank flags in the stimulus");
    cfg.enable = enable;
    cfg.model_load = model_load;
    cfg.dither = dither;
    for (int i = 0; i < 8; i++) begin
      if ($fscanf(fd, " %h", word) != 1) $fatal(1, "tb_model_eval: bad difference word");
      if (i < 4) begin
        cfg.delay_diff[i] = word;
      end else begin
        cfg.phase_diff[i-4] = word;
      end
    end
    return cfg;
  endfunction

  // Load the header and the switch events
  task automatic read_stimulus();
    int count;
    stim_fd = $fopen(stim_path, "r");
    if (stim_fd == 0) $fatal(1, "tb_model_eval: cannot open %s", stim_path);
    count = $fscanf(
        stim_fd,
        " %d %d %d %h %h %d %d %d",
        streams,
        fast,
        cycles_per_step,
        start_count,
        first_check,
        windows,
        sample_every,
        event_count
    );
    if (count != 8) $fatal(1, "tb_model_eval: bad header in %s", stim_path);
    if (streams != NumStreams) $fatal(1, "tb_model_eval: stimulus for %0d streams", streams);
    for (int i = 0; i < event_count; i++) begin
      event_t item;
      count_t apply;
      int     stream;
      bit     pending;
      count_t at;
      count = $fscanf(stim_fd, " %h %d %d %h", apply, stream, pending, at);
      if (count != 4) $fatal(1, "tb_model_eval: bad event %0d", i);
      item.apply = apply;
      item.stream = stream;
      item.value.pending = pending;
      item.value.at = at;
      item.value.cur = read_cfg(stim_fd);
      item.value.next = read_cfg(stim_fd);
      events.push_back(item);
    end
    $fclose(stim_fd);
    $display("tb_model_eval: %0d events, %0d windows, %s time base", event_count, windows,
             fast != 0 ? "fast" : "real-time");
  endtask

  // Apply every event due at the current count, a negative stream moves the time base
  task automatic apply_events();
    while (next_event < events.size() && events[next_event].apply <= time_base.count) begin
      if (events[next_event].stream < 0) begin
        $display("tb_model_eval: time base jumps from %0d to %0d", time_base.count,
                 events[next_event].value.at);
        time_base.count = events[next_event].value.at;
        jumped = 1'b1;
      end else begin
        sw[events[next_event].stream] = events[next_event].value;
      end
      next_event++;
    end
  endtask

  function automatic count_t shown_start(count_t count);
    return (count - count_t'(PublishLead)) & ~(count_t'(StepSamples) - 1);
  endfunction

  // Write the records of one window
  task automatic write_window(count_t window_start, model_step_t [NumStreams-1:0] records);
    for (int s = 0; s < NumStreams; s++) begin
      $fdisplay(out_fd, "%h %0d %h %h %h %h %h", window_start, s, records[s].start,
                records[s].delay, records[s].delay_inc, records[s].phase, records[s].phase_inc);
    end
    written++;
  endtask

  // Close the output and stop
  task automatic finish_run();
    done = 1'b1;
    $fdisplay(out_fd, "end %0d %0d", written, unstable);
    $fclose(out_fd);
    $display("tb_model_eval: wrote %0d windows, %0d changed inside a window", written, unstable);
    $finish;
  endtask

  model_step_t [NumStreams-1:0] first;
  count_t                       window_start;
  longint                       window_index;
  longint                       progress_every;
  int                           phase;
  int                           held;
  logic                         running;
  logic                         done;
  int                           reset_cycles;
  longint                       cycles;
  longint                       watchdog;

  // Check the shown records, then move the time base between clock edges
  always @(negedge clk) begin
    if (!running) begin
      reset_cycles++;
      watchdog = windows * (fast != 0 ? cycles_per_step : 112) * 2 + 100_000;
      if (reset_cycles == ResetCycles) begin
        rst_n   = 1'b1;
        running = 1'b1;
      end
    end else if (!done) begin
      cycles++;
      if (cycles > watchdog) $fatal(1, "tb_model_eval: watchdog after %0d cycles", cycles);
      if (shown_start(time_base.count) != window_start) begin
        window_start = shown_start(time_base.count);
        first = step;
        if (window_start >= first_check) begin
          window_index++;
          if (window_index % progress_every == 0 && window_index < windows) begin
            $display("tb_model_eval: window %0d of %0d, start %0d", window_index, windows,
                     window_start);
          end
          if (window_index == windows) begin
            finish_run();
          end else if ((window_index % sample_every) == 0) begin
            write_window(window_start, first);
          end
        end
      end else if (step != first && window_index > jump_window + 2) begin
        unstable++;
        if (unstable <= 5)
          $display("tb_model_eval: record changed inside window %0d", window_start);
      end

      // Advance the time base and apply the events due at the new count
      if (fast != 0) begin
        held = held + 1;
        if (held == cycles_per_step) begin
          held = 0;
          time_base.count = time_base.count + count_t'(StepSamples);
        end
      end else begin
        if (time_base.slot) begin
          time_base.count = time_base.count + 1;
        end
        phase = (phase + 1) % 7;
        time_base.slot = (phase % 2) == 0;
      end
      apply_events();
      if (jumped) begin
        jump_window = window_index;
        jumped = 1'b0;
      end
    end
  end

  initial begin
    running = 1'b0;
    done = 1'b0;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "tb_model_eval: +stim= missing");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "tb_model_eval: +out= missing");
    read_stimulus();
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "tb_model_eval: cannot write %s", out_path);

    // Reset with the time base already running
    rst_n = 1'b0;
    sw = '0;
    time_base = '{locked: 1'b1, slot: 1'b1, count: start_count};
    next_event = 0;
    apply_events();
    window_start = shown_start(time_base.count);
    window_index = -1;
    phase = 0;
    held = 0;
    progress_every = (windows + 7) / 8;
    unstable = 0;
    written = 0;
    jump_window = -10;
    jumped = 1'b0;
    first = step;
    reset_cycles = 0;
    cycles = 0;
  end

endmodule
