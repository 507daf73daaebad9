// Channelizer testbench

module tb_channelizer;

  import ebc_pkg::*;

  parameter int unsigned MaxLog2N = 10;

  localparam int unsigned Nmax = 1 << MaxLog2N;
  localparam int unsigned TableWords = PfbTaps * Nmax;
  localparam longint unsigned WatchdogCycles = 64'd4_000_000;

  // One run of settings, armed when the input reaches arm_count
  typedef struct {
    longint      arm_count;
    longint      at;
    stream_cfg_t cfg;
  } segment_t;

  logic              clk;
  logic              rst_n;
  timebase_t         time_base;
  stream_sw_t        sw;
  logic              in_valid;
  smp16_t            in_smp;
  tbl_req_t          tbl_req;
  tbl_rsp_t          tbl_rsp;
  ecc_inject_t       inject;
  logic              pfb_init_done;
  logic              fft_init_done;
  ecc_event_t  [1:0] pfb_ecc;
  ecc_event_t  [1:0] fft_ecc;
  logic              pfb_valid;
  smp18_t            pfb_out;
  logic              fft_valid;
  bin18_t            fft_out;
  logic              fft_overflow;
  logic              chan_init_done;
  ecc_event_t        chan_ecc;
  logic              chan_valid;
  chan_t             chan_out;
  logic              chan_sat;
  tbl_rsp_t          pfb_tbl_rsp;
  tbl_rsp_t          chan_tbl_rsp;

  string             folder;
  int                out_file;
  longint            cycle;
  longint            first_count;
  int                sample_count;
  int                lead;
  int                readbacks;
  longint            inject_first;
  longint            inject_last;
  int                inject_bit_a;
  int                inject_bit_b;
  int                inject_group;
  int                inject_double;
  int                segment_count;
  int                gain_count;
  segment_t          segments      [];
  int                next_segment;
  int                proto         [];
  int                sample_re     [];
  int                sample_im     [];
  int                sample_flags  [];
  int                pfb_events;
  int                fft_events;
  int                chan_events;
  logic              running;
  int                next_sample;
  int                phase;
  int                table_accesses;

  ebc_pfb #(
      .Stream  (0),
      .MaxLog2N(MaxLog2N)
  ) u_pfb (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .time_i     (time_base),
      .sw_i       (sw),
      .in_valid_i (in_valid),
      .in_i       (in_smp),
      .tbl_req_i  (tbl_req),
      .tbl_rsp_o  (pfb_tbl_rsp),
      .inject_i   (inject),
      .init_done_o(pfb_init_done),
      .ecc_o      (pfb_ecc),
      .out_valid_o(pfb_valid),
      .out_o      (pfb_out)
  );

  ebc_fft #(
      .Stream  (0),
      .MaxLog2N(MaxLog2N)
  ) u_fft (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .time_i     (time_base),
      .sw_i       (sw),
      .in_valid_i (pfb_valid),
      .in_i       (pfb_out),
      .inject_i   (inject),
      .init_done_o(fft_init_done),
      .ecc_o      (fft_ecc),
      .out_valid_o(fft_valid),
      .out_o      (fft_out),
      .overflow_o (fft_overflow)
  );

  ebc_channel #(
      .Stream  (0),
      .MaxLog2N(MaxLog2N)
  ) u_channel (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .time_i       (time_base),
      .sw_i         (sw),
      .in_valid_i   (fft_valid),
      .in_i         (fft_out),
      .tbl_req_i    (tbl_req),
      .tbl_rsp_o    (chan_tbl_rsp),
      .inject_i     (inject),
      .init_done_o  (chan_init_done),
      .ecc_o        (chan_ecc),
      .out_valid_o  (chan_valid),
      .out_o        (chan_out),
      .requant_sat_o(chan_sat)
  );

  assign tbl_rsp = pfb_tbl_rsp | chan_tbl_rsp;

  // Power up the flop delay lines with a chosen word. The lines have no reset,
  // so any word is a legal power-up state.
  localparam int unsigned LineWordBits = $bits(frame_flags_t) + $bits(cplx18_t);

  for (genvar link = 0; link < MaxLog2N; link++) begin : gen_powerup
    localparam int unsigned Span = 1 << (MaxLog2N - 1 - link);

    if (Span * LineWordBits <= 4096) begin : gen_line
      initial begin
        int word;
        if ($value$plusargs("powerup_word=%d", word)) begin
          for (int position = 0; position < Span; position++) begin
            u_fft.gen_stage[link].u_stage.gen_flop.line_q[position].data.re = FftWidth'(word);
            u_fft.gen_stage[link].u_stage.gen_flop.line_q[position].data.im = FftWidth'(word);
          end
          $display("tb_channelizer: stage %0d delay line powers up at %0d",
                   Log2NLimit + 1 - MaxLog2N + link, word);
        end
      end
    end
  end

  // Core clock, 16 time units
  initial begin
    clk = 1'b0;
    forever #8 clk = !clk;
  end

  // Read the stimulus written by chan_test.py
  task automatic load_stimulus();
    int handle;
    int status;
    int index;
    if (!$value$plusargs("dir=%s", folder)) begin
      $fatal(1, "tb_channelizer: +dir= is missing");
    end
    handle = $fopen({folder, "/cfg.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_channelizer: cannot open cfg.txt");
    status = $fscanf(
        handle,
        "%d %d %d %d %d %d %d %d %d %d %d %d",
        first_count,
        sample_count,
        lead,
        readbacks,
        inject_first,
        inject_last,
        inject_bit_a,
        inject_bit_b,
        segment_count,
        gain_count,
        inject_group,
        inject_double
    );
    if (status != 12) $fatal(1, "tb_channelizer: cfg.txt has %0d fields", status);
    $fclose(handle);

    proto  = new[TableWords];
    handle = $fopen({folder, "/proto.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_channelizer: cannot open proto.txt");
    for (index = 0; index < TableWords; index++) begin
      if ($fscanf(handle, "%d", proto[index]) != 1) $fatal(1, "tb_channelizer: proto.txt is short");
    end
    $fclose(handle);

    sample_re = new[sample_count];
    sample_im = new[sample_count];
    sample_flags = new[sample_count];
    handle = $fopen({folder, "/samples.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_channelizer: cannot open samples.txt");
    for (index = 0; index < sample_count; index++) begin
      status = $fscanf(handle, "%d %d %d", sample_re[index], sample_im[index], sample_flags[index]);
      if (status != 3) $fatal(1, "tb_channelizer: samples.txt is short");
    end
    $fclose(handle);

    segments = new[segment_count];
    handle   = $fopen({folder, "/segments.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_channelizer: cannot open segments.txt");
    for (index = 0; index < segment_count; index++) begin
      int log2n;
      int scale;
      int fmt;
      int bank;
      int epoch;
      status = $fscanf(
          handle,
          "%d %d %d %d %d %d %d",
          segments[index].arm_count,
          segments[index].at,
          log2n,
          scale,
          fmt,
          bank,
          epoch
      );
      if (status != 7) $fatal(1, "tb_channelizer: segments.txt is short");
      segments[index].cfg = '0;
      segments[index].cfg.enable = 1'b1;
      segments[index].cfg.log2n = log2n_t'(log2n);
      segments[index].cfg.fft_scale = 13'(scale);
      segments[index].cfg.out_fmt = out_fmt_e'(fmt);
      segments[index].cfg.gain_bank = 1'(bank);
      segments[index].cfg.epoch = 16'(epoch);
      $display("tb_channelizer: segment %0d, N = %0d from count %0d, schedule %h, armed at %0d",
               index, 1 << log2n, segments[index].at, scale, segments[index].arm_count);
    end
    $fclose(handle);
    $display("tb_channelizer: %0d samples", sample_count);
  endtask

  // Hold one table request until it is acknowledged
  task automatic table_access(input table_e table_id, input logic bank, input logic write,
                              input logic [15:0] index, input int data, output int rdata,
                              output logic ded);
    tbl_req <= '{
        req: 1'b1,
        write: write,
        table_id: table_id,
        streams: 4'b0001,
        bank: bank,
        index: index,
        wdata: 32'(data)
    };
    do begin
      @(posedge clk);
    end while (!tbl_rsp.ack);
    rdata = int'(tbl_rsp.rdata);
    ded   = tbl_rsp.ded;
    // Leave the request low for a cycle after every other access, and start
    // the next one in the cycle after the ack otherwise
    table_accesses++;
    if (table_accesses % 2 == 0) begin
      table_release();
    end
  endtask

  // End the last request
  task automatic table_release();
    tbl_req <= '0;
    @(posedge clk);
  endtask

  // Load the prototype and read some of it back
  task automatic load_table();
    int   handle;
    int   index;
    int   rdata;
    logic ded;
    for (index = 0; index < TableWords; index++) begin
      table_access(TblPrototype, 1'b0, 1'b1, 16'(index), proto[index], rdata, ded);
      if (index % 8192 == 8191) begin
        $display("tb_channelizer: %0d of %0d coefficients written", index + 1, TableWords);
      end
    end
    handle = $fopen({folder, "/readback.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_channelizer: cannot open readback.txt");
    repeat (readbacks) begin
      if ($fscanf(handle, "%d", index) != 1) $fatal(1, "tb_channelizer: readback.txt is short");
      table_access(TblPrototype, 1'b0, 1'b0, 16'(index), 0, rdata, ded);
      $fwrite(out_file, "R %0d %0d %0d\n", index, rdata, ded);
    end
    $fclose(handle);
  endtask

  // Load the gain words of the banks that the segments use
  task automatic load_gains();
    int handle;
    int bank;
    int index;
    int value;
    int rdata;
    logic ded;
    handle = $fopen({folder, "/gains.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_channelizer: cannot open gains.txt");
    for (int word = 0; word < gain_count; word++) begin
      if ($fscanf(handle, "%d %d %d", bank, index, value) != 3) begin
        $fatal(1, "tb_channelizer: gains.txt is short");
      end
      table_access(TblGain, 1'(bank), 1'b1, 16'(index), value, rdata, ded);
    end
    $fclose(handle);
    $display("tb_channelizer: %0d gain words written", gain_count);
  endtask

  // Present one sample per slot, four slots in seven cycles
  always @(posedge clk) begin
    if (running) begin
      phase <= (phase == 6) ? 0 : phase + 1;
      if (phase % 2 == 0 && next_sample < sample_count) begin
        in_valid <= 1'b1;
        in_smp.index <= index_t'(first_count + longint'(next_sample));
        in_smp.flags <= smp_flags_t'(sample_flags[next_sample]);
        in_smp.data.re <= 16'(sample_re[next_sample]);
        in_smp.data.im <= 16'(sample_im[next_sample]);
        time_base.slot <= 1'b1;
        time_base.count <= count_t'(first_count + longint'(next_sample) + longint'(lead));
        next_sample <= next_sample + 1;
        inject <= '0;

        // Land the last switch and arm the next one, as the control block would
        if (next_segment < segment_count &&
            first_count + longint'(next_sample) == segments[next_segment].arm_count) begin
          sw.cur <= sw.next;
          sw.at <= count_t'(segments[next_segment].at);
          sw.next <= segments[next_segment].cfg;
          next_segment <= next_segment + 1;
        end

        if (first_count + longint'(next_sample) >= inject_first &&
            first_count + longint'(next_sample) < inject_last) begin
          inject <= '{
              enable: 1'b1,
              group: inject_group == 2 ? RamReorder : inject_group == 1 ? RamFftDelay : RamHistory,
              double_bit: inject_double != 0,
              bit_a: 10'(inject_bit_a),
              bit_b: 10'(inject_bit_b)
          };
        end
      end else begin
        in_valid <= 1'b0;
        time_base.slot <= 1'b0;
      end
    end
  end

  function automatic int part_value(logic [FftWidth-1:0] part);
    return int'($signed(part));
  endfunction

  // Log what leaves the FFT
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (in_valid && in_smp.index == index_t'(first_count) && next_sample == 1) begin
        $fwrite(out_file, "I %0d\n", cycle);
      end
      if (fft_valid) begin
        $fwrite(out_file, "B %0d %0d %0d %0d %0d %0d\n", cycle, fft_out.frame_index,
                fft_out.channel, fft_out.flags, part_value(fft_out.data.re), part_value(
                fft_out.data.im));
      end
      if (fft_overflow) begin
        $fwrite(out_file, "V %0d\n", cycle);
      end
      if (chan_valid) begin
        $fwrite(out_file, "C %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle,
                chan_out.chunk_index, chan_out.log2n, chan_out.fmt, chan_out.epoch,
                chan_out.chunk_first, chan_out.chunk_last, chan_out.channel, chan_out.flags,
                chan_out.saturated, int'(chan_out.c8.re), int'(chan_out.c8.im), int'(chan_out.c4.re),
                int'(chan_out.c4.im), chan_sat);
      end
      if (chan_ecc.sec || chan_ecc.ded) begin
        chan_events <= chan_events + 1;
      end
      if (pfb_ecc[0].sec || pfb_ecc[0].ded || pfb_ecc[1].sec || pfb_ecc[1].ded) begin
        pfb_events <= pfb_events + 1;
      end
      if (fft_ecc[0].sec || fft_ecc[0].ded || fft_ecc[1].sec || fft_ecc[1].ded) begin
        fft_events <= fft_events + 1;
      end
    end
    if (cycle > longint'(WatchdogCycles)) begin
      $display("tb_channelizer: watchdog expired after %0d cycles", cycle);
      $fwrite(out_file, "W %0d\n", cycle);
      $fclose(out_file);
      $fatal(1, "tb_channelizer: watchdog");
    end
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    running = 1'b0;
    next_sample = 0;
    phase = 0;
    table_accesses = 0;
    pfb_events = 0;
    fft_events = 0;
    chan_events = 0;
    next_segment = 1;
    in_valid = 1'b0;
    in_smp = '0;
    time_base = '0;
    tbl_req = '0;
    inject = '0;
    load_stimulus();
    out_file = $fopen({folder, "/out.txt"}, "w");
    if (out_file == 0) $fatal(1, "tb_channelizer: cannot write out.txt");

    // Start the stream at the first segment
    sw = '0;
    sw.pending = 1'b1;
    sw.at = count_t'(segments[0].at);
    sw.cur.log2n = segments[0].cfg.log2n;
    sw.next = segments[0].cfg;
    time_base.locked = 1'b1;

    // Reset and wait for the RAMs to clear
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_channelizer: reset released");
    do begin
      @(posedge clk);
    end while (!(pfb_init_done && fft_init_done && chan_init_done));
    $display("tb_channelizer: RAMs cleared after %0d cycles", cycle);

    load_table();
    load_gains();
    table_release();
    $display("tb_channelizer: table loaded and read back at cycle %0d", cycle);

    running <= 1'b1;
    do begin
      @(posedge clk);
    end while (next_sample < sample_count);
    repeat (64) @(posedge clk);
    $display("tb_channelizer: %0d samples sent, ended at cycle %0d", sample_count, cycle);
    $fwrite(out_file, "E %0d %0d %0d\n", pfb_events, fft_events, chan_events);
    $fclose(out_file);
    $finish;
  end

endmodule
