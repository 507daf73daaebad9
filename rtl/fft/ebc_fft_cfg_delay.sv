// FFT settings delay

module ebc_fft_cfg_delay #(
    parameter int unsigned Width = 8,
    parameter int unsigned Delay = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [Width-1:0] cfg_i,
    output logic [Width-1:0] cfg_o
);

  `include "ebc_assert.svh"

  localparam int unsigned CounterWidth = (Delay > 1) ? $clog2(Delay) : 1;

  logic [       Width-1:0] last_q;
  logic [       Width-1:0] out_q;
  logic [       Width-1:0] next_q;
  logic                    pending_q;
  logic [CounterWidth-1:0] count_q;
  logic                    primed_q;
  logic                    changed;
  logic                    due;

  // Settings change only at frame boundaries, far apart compared with the delay,
  // so one pending change and a countdown replace a delay line.
  assign changed = primed_q && cfg_i != last_q;
  assign due = pending_q && count_q == '0;
  assign cfg_o = due ? next_q : out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q <= 1'b0;
      last_q <= '0;
      out_q <= '0;
      next_q <= '0;
      pending_q <= 1'b0;
      count_q <= '0;
    end else if (valid_i) begin
      primed_q <= 1'b1;
      last_q   <= cfg_i;
      if (!primed_q) begin
        out_q <= cfg_i;
      end
      if (due) begin
        out_q <= next_q;
        pending_q <= 1'b0;
      end else if (pending_q) begin
        count_q <= count_q - 1'b1;
      end
      if (changed) begin
        pending_q <= 1'b1;
        next_q <= cfg_i;
        count_q <= CounterWidth'(Delay - 1);
      end
    end
  end

  `EBC_ASSERT_INIT(delay_positive_a, Delay >= 1)
  `EBC_ASSERT_NEVER(change_overlap_a, valid_i && changed && pending_q && !due, clk_i, rst_ni)

endmodule
