// Background scrubber

module ebc_scrub #(
    parameter int unsigned NumStreams = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [           3:0] rate_i,
    input  logic                  ready_i,
    output logic [NumStreams-1:0] step_o
);

  `include "ebc_assert.svh"

  localparam int unsigned StreamWidth = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam logic [StreamWidth-1:0] LastStream = StreamWidth'(NumStreams - 1);

  logic                   enable_q;
  logic [           14:0] mask_q;
  logic [           14:0] count_q;
  logic [StreamWidth-1:0] stream_q;
  logic                   tick;

  // Register the interval mask, 2^rate - 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      mask_q   <= '0;
    end else begin
      enable_q <= rate_i != '0 && ready_i;
      mask_q   <= 15'((16'd1 << rate_i) - 16'd1);
    end
  end

  // Count cycles, one step at the end of every interval
  assign tick = enable_q && &(count_q | ~mask_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (!enable_q) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  // Hand the steps to the streams in turn
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= '0;
      step_o   <= '0;
    end else begin
      step_o <= '0;
      if (tick) begin
        step_o[stream_q] <= 1'b1;
        stream_q <= (stream_q == LastStream) ? '0 : stream_q + 1'b1;
      end
    end
  end

  `EBC_ASSERT_INIT(streams_a, NumStreams >= 1)
  `EBC_ASSERT_KNOWN(rate_known_a, rate_i, clk_i, rst_ni)
  `EBC_ASSERT(one_step_a, $onehot0(step_o), clk_i, rst_ni)
  `EBC_ASSERT(stream_range_a, 32'(stream_q) < NumStreams, clk_i, rst_ni)
  `EBC_COVER(step_c, |step_o, clk_i, rst_ni)

endmodule
