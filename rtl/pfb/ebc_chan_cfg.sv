// Channelizer bank select

module ebc_chan_cfg #(
    parameter int unsigned PayloadWidth = 32
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  ebc_pkg::timebase_t                     time_i,
    input  ebc_pkg::stream_sw_t                    sw_i,
    input  logic                                   valid_i,
    input  ebc_pkg::index_t                        index_i,
    input  logic                [PayloadWidth-1:0] payload_i,
    output logic                                   valid_o,
    output logic                [PayloadWidth-1:0] payload_o,
    output logic                                   enable_o,
    output ebc_pkg::log2n_t                        log2n_o,
    output logic                [            12:0] scale_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned HalfWidth = CountWidth / 2;

  typedef struct packed {
    logic        enable;
    log2n_t      log2n;
    logic [12:0] scale;
  } bank_t;

  logic                      count_valid_q;
  count_t                    count_q;
  logic   [PayloadWidth-1:0] count_payload_q;
  logic                      cmp_valid_q;
  logic                      cmp_high_greater_q;
  logic                      cmp_high_equal_q;
  logic                      cmp_low_at_least_q;
  logic                      cmp_pending_q;
  bank_t                     cmp_cur_q;
  bank_t                     cmp_next_q;
  logic   [PayloadWidth-1:0] cmp_payload_q;
  logic                      use_next;
  logic                      unused_time;
  bank_t                     chosen;

  // Rebuild the full count of the sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      count_q <= '0;
    end else begin
      count_valid_q <= valid_i;
      if (valid_i) begin
        count_q <= expand_count(time_i.count, index_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      count_payload_q <= payload_i;
    end
  end

  // Compare with the switch count, one half at a time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
      cmp_high_greater_q <= 1'b0;
      cmp_high_equal_q <= 1'b0;
      cmp_low_at_least_q <= 1'b0;
      cmp_pending_q <= 1'b0;
      cmp_cur_q <= '0;
      cmp_next_q <= '0;
    end else begin
      cmp_valid_q <= count_valid_q;
      if (count_valid_q) begin
        cmp_high_greater_q <= count_q[CountWidth-1:HalfWidth] > sw_i.at[CountWidth-1:HalfWidth];
        cmp_high_equal_q <= count_q[CountWidth-1:HalfWidth] == sw_i.at[CountWidth-1:HalfWidth];
        cmp_low_at_least_q <= count_q[HalfWidth-1:0] >= sw_i.at[HalfWidth-1:0];
        cmp_pending_q <= sw_i.pending;
        cmp_cur_q <= '{
            enable: sw_i.cur.enable,
            log2n: sw_i.cur.log2n,
            scale: sw_i.cur.fft_scale
        };
        cmp_next_q <= '{
            enable: sw_i.next.enable,
            log2n: sw_i.next.log2n,
            scale: sw_i.next.fft_scale
        };
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (count_valid_q) begin
      cmp_payload_q <= count_payload_q;
    end
  end

  assign unused_time = time_i.locked ^ time_i.slot;

  // Pick the bank
  assign use_next = cmp_pending_q &&
      (cmp_high_greater_q || (cmp_high_equal_q && cmp_low_at_least_q));
  assign chosen = use_next ? cmp_next_q : cmp_cur_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o  <= 1'b0;
      enable_o <= 1'b0;
      log2n_o  <= log2n_t'(Log2NMin);
      scale_o  <= '0;
    end else begin
      valid_o <= cmp_valid_q;
      if (cmp_valid_q) begin
        enable_o <= chosen.enable;
        log2n_o  <= chosen.log2n;
        scale_o  <= chosen.scale;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmp_valid_q) begin
      payload_o <= cmp_payload_q;
    end
  end

  `EBC_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)
  `EBC_ASSERT(
      log2n_range_a,
      !(valid_o && enable_o) || (log2n_o >= log2n_t'(Log2NMin) && log2n_o <= log2n_t'(Log2NLimit)),
      clk_i, rst_ni)

endmodule
