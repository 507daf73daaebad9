// Beam datapath unit test

module tb_beam;

  import ebc_pkg::*;

  localparam int unsigned NumStreams = 4;
  localparam int unsigned MaxLog2N = 13;
  localparam int unsigned SkewRows = 1024;
  localparam int unsigned WrapSamples = RowSamples * SkewRows;
  localparam longint FeedLatency = longint'(ResamplerLatency) + 2 * (longint'(1) << MaxLog2N) + 23;
  localparam longint Limit18 = (longint'(1) << (BeamWidth - 1)) - 1;
  localparam int unsigned SettleCycles = 16;

  // Reference arithmetic, written from the beam and link equations
  class beam_model;
    int table_q[1024];

    function new();
      real pi;
      pi = 3.14159265358979323846;
      for (int index = 0; index < 1024; index++) begin
        table_q[index] = int'($floor(131071.0 * $sin(2.0 * pi * (real'(index) + 0.5) / 4096.0)
                                     + 0.5));
      end
    endfunction

    // Kept channel of lane i in row r
    function longint channel(int log2n, int chunk, int row, int lane);
      if (log2n == 8) begin
        return 14 * (row % 16) + lane;
      end
      return 448 * chunk + 14 * row + lane;
    endfunction

    function longint sat(longint value, int width);
      longint limit;
      limit = (longint'(1) << (width - 1)) - 1;
      if (value > limit) return limit;
      if (value < -limit) return -limit;
      return value;
    endfunction

    function longint rnd(longint value, int shift);
      return (value + (longint'(1) << (shift - 1))) >>> shift;
    endfunction

    // Weight, product, rounding and sum of one row
    function void row(input lane_in_t in, output beam_row_t sum, output bit saturated);
      longint step_n;
      saturated = 1'b0;
      step_n = (longint'(in.step) << (13 - int'(in.log2n))) & 64'hffff_ffff;
      for (int lane = 0; lane < BeamLanes; lane++) begin
        longint theta;
        int     address;
        int     quadrant;
        int     index;
        longint sine;
        longint cosine;
        longint xr;
        longint xi;
        longint up_re;
        longint up_im;
        longint full_re;
        longint full_im;
        theta = (longint'(in.phase) + channel(int'(in.log2n), int'(in.chunk), int'(in.row), lane)
                 * step_n) & 64'hffff_ffff;
        address = int'(theta >> 20);
        quadrant = address >> 10;
        index = address & 1023;
        case (quadrant)
          0: begin
            sine = table_q[index];
            cosine = table_q[1023-index];
          end
          1: begin
            sine = table_q[1023-index];
            cosine = -table_q[index];
          end
          2: begin
            sine = -table_q[index];
            cosine = -table_q[1023-index];
          end
          default: begin
            sine = -table_q[1023-index];
            cosine = table_q[index];
          end
        endcase
        xr = longint'(in.local_row[lane].re);
        xi = longint'(in.local_row[lane].im);
        up_re = in.up_valid ? longint'(in.up_row[lane].re) : 0;
        up_im = in.up_valid ? longint'(in.up_row[lane].im) : 0;
        if (!in.local_ok) begin
          sum[lane].re = 18'(up_re);
          sum[lane].im = 18'(up_im);
          continue;
        end
        full_re = up_re + rnd(xr * cosine - xi * sine, BeamShift);
        full_im = up_im + rnd(xr * sine + xi * cosine, BeamShift);
        if (full_re != sat(full_re, BeamWidth) || full_im != sat(full_im, BeamWidth)) begin
          saturated = 1'b1;
        end
        sum[lane].re = 18'(sat(full_re, BeamWidth));
        sum[lane].im = 18'(sat(full_im, BeamWidth));
      end
    endfunction

    // IEEE 802.3 CRC-32, one bit at a time from bit 0
    function logic [31:0] crc_bits(logic [31:0] state, logic [511:0] data, int bits);
      for (int position = 0; position < bits; position++) begin
        if (state[0] ^ data[position]) begin
          state = (state >> 1) ^ 32'hedb8_8320;
        end else begin
          state = state >> 1;
        end
      end
      return state;
    endfunction
  endclass

  logic                                        clk;
  logic                                        rst_n;
  longint                                      cycle;
  int                                          errors;
  int                                          case_errors;
  beam_model                                   model;

  // Lanes
  logic                                        lanes_valid;
  logic                                        lanes_first;
  lane_in_t                                    lanes_in;
  logic                                        lanes_out_valid;
  beam_row_t                                   lanes_sum;
  logic                                        lanes_sat;

  // Skew buffer
  timebase_t                                   time_base;
  count_t                                      count;
  int                                          phase;
  logic           [          NumStreams-1:0]   chan_valid;
  chan_t          [          NumStreams-1:0]   chan;
  ecc_inject_t                                 inject;
  logic                                        skew_init_done;
  skew_stat_req_t [            NumLinks-1:0]   stat_req;
  logic           [            NumLinks-1:0]   stat_valid;
  skew_stat_rsp_t [            NumLinks-1:0]   stat_rsp;
  skew_rd_req_t   [            NumLinks-1:0]   rd_req;
  skew_rd_rsp_t   [            NumLinks-1:0]   rd_rsp;
  ecc_event_t                                  skew_ecc;

  // Transmit queue
  logic                                        tx_init_done;
  ring_flit_t                                  tx_wr;
  ring_flit_t                                  tx_link;
  logic                                        tx_flit;
  ecc_event_t                                  tx_ecc;

  initial clk = 1'b0;
  always #8 clk = ~clk;

  ebc_beam_lanes u_lanes (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(lanes_valid),
      .first_i(lanes_first),
      .in_i   (lanes_in),
      .valid_o(lanes_out_valid),
      .sum_o  (lanes_sum),
      .sat_o  (lanes_sat)
  );

  ebc_skew_buffer #(
      .NumStreams(NumStreams),
      .MaxLog2N  (MaxLog2N),
      .SkewRows  (SkewRows)
  ) u_skew (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .time_i      (time_base),
      .chan_valid_i(chan_valid),
      .chan_i      (chan),
      .inject_i    (inject),
      .init_done_o (skew_init_done),
      .stat_req_i  (stat_req),
      .stat_valid_i(stat_valid),
      .stat_rsp_o  (stat_rsp),
      .rd_req_i    (rd_req),
      .rd_rsp_o    (rd_rsp),
      .ecc_o       (skew_ecc)
  );

  ebc_ring_tx u_tx (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .inject_i   (inject),
      .init_done_o(tx_init_done),
      .wr_i       (tx_wr),
      .link_o     (tx_link),
      .tx_flit_o  (tx_flit),
      .ecc_o      (tx_ecc)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic begin_case(string name);
    $display("case %s", name);
    case_errors = 0;
  endtask

  task automatic end_case(string name, bit extra_ok = 1'b1);
    if (!extra_ok) begin
      case_errors++;
    end
    if (case_errors == 0) begin
      $display("TEST beam_%s PASS", name);
    end else begin
      $display("TEST beam_%s FAIL (%0d errors)", name, case_errors);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------- lanes

  typedef struct {
    longint    due;
    beam_row_t sum;
    bit        saturated;
  } lane_expect_t;

  lane_expect_t lane_expected[$];
  int           lane_rows_checked;
  int           lane_sat_rows;

  always @(posedge clk) begin
    if (rst_n) begin
      if (lane_expected.size() > 0 && lane_expected[0].due == cycle) begin
        lane_expect_t want;
        want = lane_expected.pop_front();
        lane_rows_checked++;
        if (!lanes_out_valid) begin
          $display("  lanes: no output at cycle %0d", cycle);
          case_errors++;
        end else if (lanes_sum !== want.sum || lanes_sat !== want.saturated) begin
          if (case_errors < 5) begin
            $display("  lanes: row differs at cycle %0d, sat %0b want %0b", cycle, lanes_sat,
                     want.saturated);
            for (int lane = 0; lane < BeamLanes; lane++) begin
              logic signed [17:0] got_re;
              logic signed [17:0] want_re;
              got_re  = lanes_sum[lane].re;
              want_re = want.sum[lane].re;
              $display("    lane %0d re %0d want %0d", lane, got_re, want_re);
            end
          end
          case_errors++;
        end
        lane_sat_rows += int'(want.saturated);
      end else if (lanes_out_valid) begin
        $display("  lanes: unexpected output at cycle %0d", cycle);
        case_errors++;
      end
    end
  end

  // Drive one unit of 32 rows with optional idle cycles between them
  task automatic lane_unit(int log2n, int chunk, logic [31:0] phase_in, logic [31:0] step,
                           int idle_percent, int up_mode, int local_mode);
    for (int row = 0; row < ChunkRows; row++) begin
      lane_in_t     in;
      lane_expect_t want;
      while ($urandom_range(99, 0) < idle_percent) begin
        @(posedge clk);
        lanes_valid <= 1'b0;
        lanes_first <= 1'b0;
        lanes_in    <= lane_in_t'({$urandom, $urandom, $urandom, $urandom});
      end
      in = '0;
      in.stream = 2'($urandom_range(3, 0));
      in.log2n = log2n_t'(log2n);
      in.chunk = 8'(chunk);
      in.row = 5'(row);
      in.phase = phase_in;
      in.step = step;
      in.local_ok = local_mode == 2 ? 1'($urandom_range(1, 0)) : 1'(local_mode);
      for (int lane = 0; lane < BeamLanes; lane++) begin
        in.local_row[lane] = cplx8_t'($urandom);
        if (up_mode == 2) begin
          in.up_row[lane].re = $urandom_range(1, 0) ? 18'sd131071 - 18'($urandom_range(300, 0)) :
              -18'sd131072 + 18'($urandom_range(300, 0));
          in.up_row[lane].im = $urandom_range(1, 0) ? 18'sd131071 - 18'($urandom_range(300, 0)) :
              -18'sd131072 + 18'($urandom_range(300, 0));
        end else begin
          in.up_row[lane] = cplx18_t'({$urandom, $urandom});
        end
      end
      in.up_valid = up_mode == 0 ? 1'b0 : (up_mode == 3 ? 1'($urandom_range(1, 0)) : 1'b1);
      @(posedge clk);
      lanes_valid <= 1'b1;
      lanes_first <= row == 0;
      lanes_in <= in;
      model.row(in, want.sum, want.saturated);
      want.due = cycle + 1 + BeamLaneLatency;
      lane_expected.push_back(want);
    end
    @(posedge clk);
    lanes_valid <= 1'b0;
    lanes_first <= 1'b0;
  endtask

  task automatic lane_drain();
    repeat (BeamLaneLatency + 4) @(posedge clk);
    if (lane_expected.size() != 0) begin
      $display("  lanes: %0d rows never came out", lane_expected.size());
      case_errors++;
      lane_expected.delete();
    end
  endtask

  task automatic case_lanes_random();
    begin_case("lanes_random");
    lane_rows_checked = 0;
    for (int unit_index = 0; unit_index < 60; unit_index++) begin
      int log2n;
      log2n = 8 + unit_index % 6;
      lane_unit(log2n, log2n <= 9 ? 0 : $urandom_range((1 << (log2n - 9)) - 1, 0), $urandom,
                $urandom, unit_index % 3 == 0 ? 40 : 0, 3, 2);
    end
    lane_drain();
    $display("  %0d rows checked, lengths 256 to 8192", lane_rows_checked);
    end_case("lanes_random", lane_rows_checked == 60 * ChunkRows);
  endtask

  // Every chunk of every length with a step that wraps the phase many times
  task automatic case_lanes_lengths();
    begin_case("lanes_lengths");
    lane_rows_checked = 0;
    for (int log2n = 8; log2n <= 13; log2n++) begin
      int chunks;
      chunks = log2n <= 9 ? 1 : 1 << (log2n - 9);
      for (int chunk = 0; chunk < chunks; chunk++) begin
        lane_unit(log2n, chunk, 32'h9e37_79b9, 32'hf123_4567 + 32'(log2n), 0, 1, 1);
      end
    end
    lane_drain();
    $display("  %0d rows checked", lane_rows_checked);
    end_case("lanes_lengths", lane_rows_checked == 32 * ChunkRows);
  endtask

  task automatic case_lanes_saturation();
    begin_case("lanes_saturation");
    lane_rows_checked = 0;
    lane_sat_rows = 0;
    for (int unit_index = 0; unit_index < 12; unit_index++) begin
      lane_unit(13 - unit_index % 6, 0, $urandom, $urandom, 10, unit_index % 2 == 0 ? 2 : 1, 1);
    end
    lane_drain();
    $display("  %0d of %0d rows saturated", lane_sat_rows, lane_rows_checked);
    end_case("lanes_saturation", lane_sat_rows > 0 && lane_sat_rows < lane_rows_checked);
  endtask

  // Blank rows pass the upstream sum, the full-scale negative value included
  task automatic case_lanes_blank();
    begin_case("lanes_blank");
    lane_rows_checked = 0;
    lane_sat_rows = 0;
    for (int unit_index = 0; unit_index < 6; unit_index++) begin
      lane_unit(8 + unit_index, 0, $urandom, $urandom, 20, 2, 0);
    end
    lane_drain();
    end_case("lanes_blank", lane_sat_rows == 0 && lane_rows_checked == 6 * ChunkRows);
  endtask

  // ---------------------------------------------------------- skew buffer

  typedef struct {
    longint     count;
    longint     done_cycle;
    local_row_t row;
    logic [4:0] flags;
    bit         ded;
    bit         known;
  } skew_entry_t;

  skew_entry_t  skew_model            [NumStreams] [SkewRows];
  bit           feeding;
  bit           inject_rows;
  int           broken_stream;
  longint       broken_chunk;
  int           broken_after;
  local_row_t   feed_row              [NumStreams];
  logic   [4:0] feed_flags            [NumStreams];

  // Advance the time base in cycles 0, 2, 4 and 6 of every seven
  always @(posedge clk) begin
    phase <= phase == 6 ? 0 : phase + 1;
    if (phase % 2 == 0) begin
      count <= count + 1;
    end
  end

  assign time_base = '{locked: 1'b1, slot: phase % 2 == 0, count: count};

  // Feed the streams in lockstep, seven of every eight slots
  always @(posedge clk) begin
    longint offset;
    longint timestamp;
    int     position;
    chan_valid <= '0;
    if (time_base.slot && feeding) begin
      offset = (longint'(time_base.count) - FeedLatency) % ChunkSamples;
      timestamp = longint'(time_base.count) - FeedLatency - offset;
      if (offset % 16 == 8) begin
        inject.enable <= inject_rows;
        inject.group <= RamSkew;
        inject.double_bit <= 1'b1;
        inject.bit_a <= 10'd7;
        inject.bit_b <= 10'd200;
      end
      if (offset % 8 != 7) begin
        position = 7 * int'(offset / 8) + int'(offset % 8);
        for (int s = 0; s < NumStreams; s++) begin
          chan_t channel;
          int    lane;
          int    row;
          if (s == broken_stream && timestamp == broken_chunk && position > broken_after) begin
            continue;
          end
          lane = position % RowChannels;
          row = position / RowChannels;
          channel = '0;
          channel.chunk_index = index_t'(timestamp % 8192);
          channel.log2n = log2n_t'(MaxLog2N);
          channel.chunk_first = position == 0;
          channel.chunk_last = position == ChunkChannels - 1;
          channel.channel = 13'(position);
          channel.flags = $urandom_range(15, 0) == 0 ? frame_flags_t'($urandom_range(31, 1)) : '0;
          channel.c8 = cplx8_t'($urandom);
          channel.c4 = cplx4_t'($urandom);
          chan_valid[s] <= 1'b1;
          chan[s] <= channel;
          if (lane == 0) begin
            feed_flags[s] = '0;
          end
          feed_row[s][lane] = channel.c8;
          feed_flags[s] |= 5'(channel.flags);
          if (lane == RowChannels - 1) begin
            longint row_count;
            int     address;
            bit     broken;
            row_count = timestamp + RowSamples * row;
            address = int'((row_count / RowSamples) % SkewRows);
            broken = s == broken_stream && timestamp == broken_chunk &&
                position + RowChannels > broken_after;
            skew_model[s][address] = '{
                count: row_count,
                done_cycle: cycle,
                row: feed_row[s],
                flags: feed_flags[s],
                ded: inject.enable,
                known: !broken
            };
          end
        end
      end
    end
  end

  // Expected answer of a row read, or skip when the row is in flux
  function automatic bit skew_expect(int stream, longint row_count, output bit ok, output bit ded,
                                     output bit miss, output local_row_t row);
    skew_entry_t entry;
    entry = skew_model[stream][int'((row_count / RowSamples) % SkewRows)];
    ok = 1'b0;
    ded = 1'b0;
    miss = 1'b0;
    row = '0;
    if (entry.done_cycle != 0 && (!entry.known || entry.done_cycle > cycle - SettleCycles)) begin
      return 1'b0;
    end
    if (entry.done_cycle != 0 && entry.ded) begin
      ded = 1'b1;
    end else if (entry.done_cycle != 0 && entry.count == row_count) begin
      ok  = 1'b1;
      row = entry.row;
    end else begin
      miss = 1'b1;
    end
    return 1'b1;
  endfunction

  function automatic bit stat_expect(int stream, longint timestamp, output bit complete,
                                     output logic [4:0] flags);
    complete = 1'b1;
    flags = '0;
    for (int row = 0; row < ChunkRows; row++) begin
      skew_entry_t entry;
      longint      row_count;
      row_count = timestamp + RowSamples * row;
      entry = skew_model[stream][int'((row_count / RowSamples) % SkewRows)];
      if (entry.done_cycle != 0 && entry.done_cycle > cycle - SettleCycles) begin
        return 1'b0;
      end
      if (entry.done_cycle != 0 && !entry.known && entry.count == row_count) begin
        complete = 1'b0;
      end
      if (entry.done_cycle == 0 || entry.count != row_count) begin
        complete = 1'b0;
      end
      flags |= entry.flags;
    end
    return 1'b1;
  endfunction

  typedef struct {
    longint     due;
    int         engine;
    bit         ok;
    bit         ded;
    bit         miss;
    local_row_t row;
  } read_expect_t;

  typedef struct {
    longint     due;
    int         engine;
    bit         complete;
    logic [4:0] flags;
  } stat_expect_t;

  read_expect_t read_expected[$];
  stat_expect_t stat_expected[$];
  int           reads_ok;
  int           reads_ded;
  int           reads_miss;
  int           stats_complete;
  int           stats_incomplete;
  int           ecc_ded_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      ecc_ded_seen += int'(skew_ecc.ded);
      for (int engine = 0; engine < NumLinks; engine++) begin
        bit seen;
        seen = 1'b0;
        foreach (read_expected[index]) begin
          if (read_expected[index].due == cycle && read_expected[index].engine == engine) begin
            read_expect_t want;
            want = read_expected[index];
            read_expected.delete(index);
            seen = 1'b1;
            if (!rd_rsp[engine].valid || rd_rsp[engine].ok !== want.ok ||
                rd_rsp[engine].ded !== want.ded || rd_rsp[engine].tag_miss !== want.miss ||
                (want.ok && rd_rsp[engine].row !== want.row)) begin
              if (case_errors < 5) begin
                $display("  skew read engine %0d: valid %0b ok %0b ded %0b miss %0b, want ok %0b ded %0b miss %0b",
                         engine, rd_rsp[engine].valid, rd_rsp[engine].ok, rd_rsp[engine].ded,
                         rd_rsp[engine].tag_miss, want.ok, want.ded, want.miss);
              end
              case_errors++;
            end
            reads_ok += int'(want.ok);
            reads_ded += int'(want.ded);
            reads_miss += int'(want.miss);
            break;
          end
        end
        if (!seen && rd_rsp[engine].valid) begin
          $display("  skew read engine %0d: response without a request", engine);
          case_errors++;
        end
        foreach (stat_expected[index]) begin
          if (stat_expected[index].due == cycle && stat_expected[index].engine == engine) begin
            stat_expect_t want;
            want = stat_expected[index];
            stat_expected.delete(index);
            if (stat_rsp[engine].complete !== want.complete ||
                (want.complete && stat_rsp[engine].flags !== frame_flags_t'(want.flags))) begin
              if (case_errors < 5) begin
                $display("  skew stat engine %0d: complete %0b flags %b, want %0b %b", engine,
                         stat_rsp[engine].complete, stat_rsp[engine].flags, want.complete,
                         want.flags);
              end
              case_errors++;
            end
            stats_complete += int'(want.complete);
            stats_incomplete += int'(!want.complete);
            break;
          end
        end
      end
    end
  end

  // Random reads and chunk lookups from both engines, old and new rows alike
  task automatic skew_requests(int cycles, int history);
    for (int step = 0; step < cycles; step++) begin
      @(posedge clk);
      for (int engine = 0; engine < NumLinks; engine++) begin
        longint       newest;
        longint       row_count;
        longint       timestamp;
        int           stream;
        read_expect_t want_read;
        stat_expect_t want_stat;
        newest = longint'(count) - FeedLatency - 64;
        stream = $urandom_range(NumStreams - 1, 0);
        row_count = (newest - longint'($urandom_range(history, 0))) / RowSamples * RowSamples;
        rd_req[engine] <= '{valid: 1'b0, stream: 2'(stream), count: count_t'(row_count)};
        if ($urandom_range(3, 0) != 0 &&
            skew_expect(stream, row_count, want_read.ok, want_read.ded, want_read.miss,
                        want_read.row)) begin
          rd_req[engine].valid <= 1'b1;
          want_read.due = cycle + 1 + SkewReadLatency;
          want_read.engine = engine;
          read_expected.push_back(want_read);
        end
        timestamp = (newest - longint'($urandom_range(history, 0))) / ChunkSamples * ChunkSamples;
        stat_req[engine] <= '{stream: 2'(stream), timestamp: count_t'(timestamp)};
        stat_valid[engine] <= 1'b0;
        if ($urandom_range(3, 0) == 0 &&
            stat_expect(stream, timestamp, want_stat.complete, want_stat.flags)) begin
          stat_valid[engine] <= 1'b1;
          want_stat.due = cycle + 1 + SkewStatLatency;
          want_stat.engine = engine;
          stat_expected.push_back(want_stat);
        end
      end
    end
    @(posedge clk);
    rd_req <= '0;
    stat_valid <= '0;
    repeat (SkewReadLatency + 4) @(posedge clk);
    if (read_expected.size() != 0 || stat_expected.size() != 0) begin
      $display("  skew: %0d reads and %0d lookups never answered", read_expected.size(),
               stat_expected.size());
      case_errors++;
      read_expected.delete();
      stat_expected.delete();
    end
  endtask

  task automatic skew_counts_clear();
    reads_ok = 0;
    reads_ded = 0;
    reads_miss = 0;
    stats_complete = 0;
    stats_incomplete = 0;
    ecc_ded_seen = 0;
  endtask

  // Rows inside the buffer, rows overwritten a wrap later and chunks not yet written
  task automatic case_skew_rows();
    begin_case("skew_rows");
    skew_counts_clear();
    skew_requests(40000, 2 * WrapSamples);
    $display("  reads: %0d ok, %0d tag misses; lookups: %0d complete, %0d not", reads_ok,
             reads_miss, stats_complete, stats_incomplete);
    end_case("skew_rows", reads_ok > 1000 && reads_miss > 1000 && stats_complete > 100 &&
             stats_incomplete > 100);
  endtask

  // Double-bit errors injected into the rows of several chunks
  task automatic case_skew_ded();
    begin_case("skew_ded");
    skew_counts_clear();
    inject_rows = 1'b1;
    repeat (3 * ChunkSamples * 7 / 4) @(posedge clk);
    inject_rows = 1'b0;
    skew_requests(6000, 4 * ChunkSamples);
    $display("  reads: %0d ok, %0d double-bit, %0d tag misses, %0d errors reported", reads_ok,
             reads_ded, reads_miss, ecc_ded_seen);
    end_case("skew_ded", reads_ded > 100 && reads_ok > 100 && ecc_ded_seen > 0);
  endtask

  // A chunk that loses its channels after channel 200 is never complete
  task automatic case_skew_broken();
    longint chunk_count;
    bit     complete;
    logic [4:0] flags;
    begin_case("skew_broken");
    skew_counts_clear();
    chunk_count = (longint'(count) - FeedLatency) / ChunkSamples * ChunkSamples + 2 * ChunkSamples;
    broken_after = 200;
    broken_chunk = chunk_count;
    broken_stream = 1;
    repeat (4 * ChunkSamples * 7 / 4) @(posedge clk);
    @(posedge clk);
    if (!stat_expect(1, chunk_count, complete, flags) || complete) begin
      $display("  model does not see the broken chunk");
      case_errors++;
    end
    stat_req[0] <= '{stream: 2'd1, timestamp: count_t'(chunk_count)};
    stat_valid[0] <= 1'b1;
    @(posedge clk);
    stat_valid[0] <= 1'b0;
    repeat (SkewStatLatency) @(posedge clk);
    if (stat_rsp[0].complete !== 1'b0) begin
      $display("  broken chunk reported complete");
      case_errors++;
    end
    stat_req[0] <= '{stream: 2'd0, timestamp: count_t'(chunk_count)};
    stat_valid[0] <= 1'b1;
    @(posedge clk);
    stat_valid[0] <= 1'b0;
    repeat (SkewStatLatency) @(posedge clk);
    if (stat_rsp[0].complete !== 1'b1) begin
      $display("  whole chunk of another stream reported incomplete");
      case_errors++;
    end
    skew_requests(3000, 6 * ChunkSamples);
    broken_stream = -1;
    end_case("skew_broken");
  endtask

  // ------------------------------------------------------ transmit queue

  typedef struct {
    logic [511:0] flits[$];
    longint       complete_cycle;
  } tx_packet_t;

  tx_packet_t tx_expected[$];
  tx_packet_t tx_building;
  int         tx_flit_index;
  int         tx_packets_seen;
  longint     tx_first_cycle;
  int         tx_gap_errors;

  // Check each packet on the link against the queued ones
  always @(posedge clk) begin
    if (!rst_n) begin
      if (cycle > 2 && (tx_link.valid || tx_link.sop || tx_link.data != '0)) begin
        $display("  tx: link not idle in reset");
        case_errors++;
      end
    end else begin
      if (tx_flit_index > 0 && !tx_link.valid) begin
        tx_gap_errors++;
      end
      if (tx_link.valid) begin
        if (tx_flit_index == 0) begin
          if (!tx_link.sop || tx_expected.size() == 0) begin
            $display("  tx: packet start without sop or without a packet");
            case_errors++;
          end else if (tx_expected[0].complete_cycle >= cycle) begin
            $display("  tx: packet sent before it was complete");
            case_errors++;
          end
        end else if (tx_link.sop) begin
          $display("  tx: sop inside a packet");
          case_errors++;
        end
        if (tx_expected.size() > 0) begin
          if (tx_link.data !== tx_expected[0].flits[tx_flit_index]) begin
            if (case_errors < 5) begin
              $display("  tx: flit %0d differs, crc %h want %h", tx_flit_index,
                       tx_link.data[511:480], tx_expected[0].flits[tx_flit_index][511:480]);
            end
            case_errors++;
          end
          tx_flit_index++;
          if (tx_flit_index == tx_expected[0].flits.size()) begin
            void'(tx_expected.pop_front());
            tx_flit_index = 0;
            tx_packets_seen++;
          end
        end
      end
    end
  end

  // Write one packet, with idle cycles between flits at the given rate
  task automatic tx_packet(bit skip, int idle_percent);
    ring_hdr_t    header;
    logic [511:0] flit;
    logic [ 31:0] crc;
    tx_packet_t   packet;
    header = ring_hdr_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    header.kind = skip ? 8'd1 : 8'd0;
    header.reserved = '0;
    header.crc = '0;
    crc = model.crc_bits(32'hffff_ffff, 512'(header), 480);
    packet.flits.push_back(512'(header));
    @(posedge clk);
    tx_wr <= '{valid: 1'b1, sop: 1'b1, data: 512'(header)};
    if (!skip) begin
      for (int row = 0; row < RingPayloadFlits; row++) begin
        for (int word = 0; word < 16; word++) begin
          flit[32*word+:32] = $urandom;
        end
        crc = model.crc_bits(crc, flit, 512);
        packet.flits.push_back(flit);
        while ($urandom_range(99, 0) < idle_percent) begin
          @(posedge clk);
          tx_wr <= '{valid: 1'b0, sop: 1'b0, data: flit};
        end
        @(posedge clk);
        tx_wr <= '{valid: 1'b1, sop: 1'b0, data: flit};
      end
    end
    packet.flits[0][511:480] = ~crc;
    packet.complete_cycle = cycle;
    tx_expected.push_back(packet);
  endtask

  task automatic tx_idle(int cycles);
    @(posedge clk);
    tx_wr <= '0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic tx_drain();
    tx_idle(100);
    if (tx_expected.size() != 0 || tx_flit_index != 0) begin
      $display("  tx: %0d packets never sent", tx_expected.size());
      case_errors++;
      tx_expected.delete();
      tx_flit_index = 0;
    end
  endtask

  task automatic case_tx_back_to_back();
    begin_case("tx_back_to_back");
    tx_packets_seen = 0;
    tx_gap_errors = 0;
    for (int packet = 0; packet < 40; packet++) begin
      tx_packet(1'b0, 0);
    end
    tx_drain();
    $display("  %0d packets, %0d gaps inside packets", tx_packets_seen, tx_gap_errors);
    end_case("tx_back_to_back", tx_packets_seen == 40 && tx_gap_errors == 0);
  endtask

  task automatic case_tx_skip();
    begin_case("tx_skip");
    tx_packets_seen = 0;
    tx_gap_errors = 0;
    for (int packet = 0; packet < 120; packet++) begin
      int kind;
      kind = $urandom_range(9, 0);
      if (kind < 5) begin
        tx_packet(1'b1, 0);
      end else if (kind < 8) begin
        tx_packet(1'b0, kind == 7 ? 30 : 0);
      end else begin
        tx_idle($urandom_range(40, 1));
      end
    end
    tx_drain();
    $display("  %0d packets, %0d gaps inside packets", tx_packets_seen, tx_gap_errors);
    end_case("tx_skip", tx_packets_seen > 80 && tx_gap_errors == 0);
  endtask

  task automatic case_tx_reset();
    begin_case("tx_reset");
    tx_packets_seen = 0;
    tx_gap_errors = 0;
    fork
      begin
        for (int packet = 0; packet < 6; packet++) begin
          tx_packet(1'b0, 10);
        end
        tx_idle(2);
      end
      begin
        repeat (120) @(posedge clk);
        rst_n <= 1'b0;
      end
    join
    repeat (5) @(posedge clk);
    tx_expected.delete();
    tx_flit_index = 0;
    tx_packets_seen = 0;
    rst_n <= 1'b1;
    wait (tx_init_done && skew_init_done);
    @(posedge clk);
    for (int packet = 0; packet < 4; packet++) begin
      tx_packet(packet % 2 == 1, 0);
    end
    tx_drain();
    end_case("tx_reset", tx_packets_seen == 4 && tx_gap_errors == 0);
  endtask

  // ---------------------------------------------------------------- main

  `include "tb_case.svh"

  initial begin
    logic [511:0] check_data;
    errors = 0;
    cycle = 0;
    phase = 0;
    count = 64'h0000_07a1_2000_0000 + 64'($urandom_range(1 << 20, 0));
    lanes_valid = 1'b0;
    lanes_first = 1'b0;
    lanes_in = '0;
    chan_valid = '0;
    chan = '0;
    inject = '0;
    stat_req = '0;
    stat_valid = '0;
    rd_req = '0;
    tx_wr = '0;
    feeding = 1'b0;
    inject_rows = 1'b0;
    broken_stream = -1;
    broken_chunk = 0;
    broken_after = 0;
    tx_flit_index = 0;
    model = new();

    // Check the model's CRC loop on the standard check string
    check_data = '0;
    check_data[71:0] = 72'h39_3837_3635_3433_3231;
    if (~model.crc_bits(32'hffff_ffff, check_data, 72) != 32'hcbf4_3926) begin
      $display("  model CRC-32 of the check string is wrong");
      errors++;
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (skew_init_done && tx_init_done);
    @(posedge clk);
    $display("RAMs cleared, %0d streams, %0d skew rows", NumStreams, SkewRows);

    if (case_on("lanes_random")) case_lanes_random();
    if (case_on("lanes_lengths")) case_lanes_lengths();
    if (case_on("lanes_saturation")) case_lanes_saturation();
    if (case_on("lanes_blank")) case_lanes_blank();
    if (case_on("tx_back_to_back")) case_tx_back_to_back();
    if (case_on("tx_skip")) case_tx_skip();

    // Fill the skew buffer for more than one wrap before reading it
    feeding = 1'b1;
    $display("feeding the skew buffer");
    repeat (int'((WrapSamples + 4 * ChunkSamples) * 7 / 4)) @(posedge clk);
    if (case_on("skew_rows")) case_skew_rows();
    if (case_on("skew_ded")) case_skew_ded();
    if (case_on("skew_broken")) case_skew_broken();
    feeding = 1'b0;

    if (case_on("tx_reset")) case_tx_reset();

    case_check("beam");
    if (errors != 0) begin
      $fatal(1, "beam: %0d cases failed", errors);
    end
    $display("beam: all cases passed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (400_000) @(posedge clk);
    $display("TEST beam_watchdog FAIL");
    $fatal(1, "beam: cycle watchdog expired");
  end

endmodule
