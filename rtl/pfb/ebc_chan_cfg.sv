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

  typedef struct packed {
    logic        enable;
    log2n_t      log2n;
    logic [12:0] scale;
  } bank_t;

  // Both banks ride with the sample through the compare
  typedef struct packed {
    bank_t                   cur;
    bank_t                   next;
    logic [PayloadWidth-1:0] data;
  } carry_t;

  logic count_valid_q;
  count_t count_q;
  carry_t count_carry;
  logic [PayloadWidth-1:0] count_payload_q;
  carry_t chosen_carry;
  logic use_next;
  logic unused_time;
  bank_t chosen;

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

  // Compare with the switch count. The parent registers the chosen bank
  // straight at this module's outputs, which are a partition boundary in the
  // polyphase front end.
  assign count_carry = '{
          cur: '{enable: sw_i.cur.enable, log2n: sw_i.cur.log2n, scale: sw_i.cur.fft_scale},
          next: '{enable: sw_i.next.enable, log2n: sw_i.next.log2n, scale: sw_i.next.fft_scale},
          data: count_payload_q
      };

  ebc_count_cmp #(
      .PayloadWidth  ($bits(carry_t)),
      .RegisterResult(1'b0)
  ) u_cmp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (count_valid_q),
      .count_i   (count_q),
      .pending_i (sw_i.pending),
      .at_i      (sw_i.at),
      .payload_i (count_carry),
      .valid_o   (valid_o),
      .use_next_o(use_next),
      .payload_o (chosen_carry)
  );

  assign unused_time = time_i.locked ^ time_i.slot;

  // Pick the bank
  assign chosen = use_next ? chosen_carry.next : chosen_carry.cur;
  assign enable_o = chosen.enable;
  assign log2n_o = chosen.log2n;
  assign scale_o = chosen.scale;
  assign payload_o = chosen_carry.data;

  `EBC_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)
  `EBC_ASSERT(
      log2n_range_a,
      !(valid_o && enable_o) || (log2n_o >= log2n_t'(Log2NMin) && log2n_o <= log2n_t'(Log2NLimit)),
      clk_i, rst_ni)

endmodule
