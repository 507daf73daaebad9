// Spectrometer

module ebc_spectrometer #(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned MaxLog2N   = 13
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  ebc_pkg::timebase_t                    time_i,
    input  ebc_pkg::stream_sw_t  [NumStreams-1:0] sw_i,
    input  logic                 [NumStreams-1:0] chan_valid_i,
    input  ebc_pkg::chan_t       [NumStreams-1:0] chan_i,
    input  ebc_pkg::ecc_inject_t                  inject_i,
    output logic                                  init_done_o,
    output ebc_pkg::ecc_event_t                   ecc_o,
    output logic                 [NumStreams-1:0] out_valid_o,
    output ebc_pkg::spec_out_t   [NumStreams-1:0] out_o,
    output logic                 [NumStreams-1:0] dump_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  // The first channel of frame f arrives about InputLatency samples after
  // count fN. The reference sits CountMargin above that, so a frame count is
  // rebuilt from its low 13 bits while the real latency stays within about
  // 4,000 samples of the estimate.
  localparam int unsigned MaxLength = 1 << MaxLog2N;
  localparam int unsigned InputLatency = ResamplerLatency + 2 * MaxLength;
  localparam int unsigned CountMargin = 4096;
  localparam count_t RefOffset = count_t'(CountMargin) - count_t'(InputLatency);

  logic        [NumStreams-1:0] stream_init_done;
  ecc_event_t  [NumStreams-1:0] stream_ecc;
  logic        [          31:0] ref_low_q;
  logic                         ref_carry_q;
  logic        [          31:0] time_high_q;
  count_t                       ref_q;
  ecc_inject_t                  inject_q;

  // Add the offset to T in two halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_low_q <= '0;
      ref_carry_q <= 1'b0;
      time_high_q <= '0;
      ref_q <= '0;
    end else begin
      {ref_carry_q, ref_low_q} <= {1'b0, time_i.count[31:0]} + {1'b0, RefOffset[31:0]};
      time_high_q <= time_i.count[63:32];
      ref_q <= {time_high_q + RefOffset[63:32] + 32'(ref_carry_q), ref_low_q};
    end
  end

  // Register the injection setting
  //
  // The setting reaches the write data of every bank of the four spectrum RAMs, which leaves
  // no room for the input budget. It changes only on a register write, so one cycle of delay
  // is not seen by software.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_q <= '0;
    end else begin
      inject_q <= inject_i;
    end
  end

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    ebc_spectrometer_stream #(
        .MaxLog2N(MaxLog2N)
    ) u_stream (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .ref_i       (ref_q),
        .sw_i        (sw_i[s]),
        .chan_valid_i(chan_valid_i[s]),
        .chan_i      (chan_i[s]),
        .inject_i    (inject_q),
        .init_done_o (stream_init_done[s]),
        .ecc_o       (stream_ecc[s]),
        .out_valid_o (out_valid_o[s]),
        .out_o       (out_o[s]),
        .dump_o      (dump_o[s])
    );
  end

  assign init_done_o = &stream_init_done;

  // Merge the RAM errors, tagged with the stream
  ebc_ecc_merge #(
      .NumSources(NumStreams)
  ) u_ecc_merge (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(stream_ecc),
      .event_o (ecc_o)
  );

  logic unused_time;
  assign unused_time = ^{time_i.locked, time_i.slot};

  `EBC_ASSERT_INIT(streams_in_range_a, NumStreams >= 1 && NumStreams <= MaxStreams)
  `EBC_ASSERT_KNOWN(out_valid_known_a, out_valid_o, clk_i, rst_ni)

endmodule
