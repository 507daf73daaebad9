// Resampler coefficient table

module ebc_resampler_coef #(
    parameter  int unsigned Stream     = 0,
    parameter  int unsigned CoefWidth  = 16,
    localparam int unsigned PhaseWidth = $clog2(ebc_pkg::ResamplerPhases)
) (
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  ebc_pkg::ecc_inject_t                                             inject_i,
    output logic                                                             init_done_o,
    input  logic                                                             rd_valid_i,
    input  logic                 [            PhaseWidth-1:0]                rd_phase_i,
    output logic                 [ebc_pkg::ResamplerTaps-1:0][CoefWidth-1:0] coef_o,
    output logic                                                             coef_ded_o,
    input  ebc_pkg::tbl_req_t                                                tbl_req_i,
    output ebc_pkg::tbl_rsp_t                                                tbl_rsp_o,
    output ebc_pkg::ecc_event_t                                              ecc_o,
    input  logic                                                             scrub_step_i = 1'b0
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned WordWidth = ResamplerTaps * CoefWidth;
  localparam int unsigned TapWidth = $clog2(ResamplerTaps);
  localparam int unsigned Entries = ResamplerPhases * ResamplerTaps;
  localparam int unsigned GroupShift = 3;
  localparam int unsigned GroupWidth = PhaseWidth + 2;

  // Reciprocal of 3 in 13 fraction bits, exact for every 12-bit group
  localparam int unsigned ThirdScale = 2731;
  localparam int unsigned ThirdShift = 13;

  typedef logic [ResamplerTaps-1:0][CoefWidth-1:0] word_t;

  typedef enum logic [2:0] {
    TblIdle  = 3'd0,
    TblIssue = 3'd1,
    TblWait  = 3'd2,
    TblData  = 3'd3,
    TblWrite = 3'd4,
    TblDone  = 3'd5
  } tbl_state_e;

  tbl_state_e                    tbl_state_q;
  logic                          tbl_hit;
  logic                          tbl_in_range;
  logic       [  GroupWidth-1:0] tbl_group;
  logic       [2*GroupWidth-1:0] tbl_product;
  logic       [  PhaseWidth-1:0] tbl_phase_q;
  logic       [            15:0] tbl_tap_wide;
  logic       [    TapWidth-1:0] tbl_tap_q;
  logic                          tbl_write_q;
  logic                          tbl_in_range_q;
  logic       [   CoefWidth-1:0] tbl_wdata_q;
  word_t                         merge_q;
  logic                          tbl_read;
  logic                          tbl_store;

  logic                          rd_valid_q;
  logic       [  PhaseWidth-1:0] rd_phase_q;
  logic                          rd_pending_q;
  logic                          rd_returned_q;
  logic                          ram_init_done;
  logic                          ram_req;
  logic                          ram_we;
  logic       [  PhaseWidth-1:0] ram_addr;
  logic                          ram_rvalid;
  word_t                         ram_rdata;
  ecc_event_t                    ram_err;

  assign tbl_hit = tbl_req_i.req && tbl_req_i.table_id == TblResamplerCoef &&
      tbl_req_i.streams[Stream] && ram_init_done;
  assign tbl_in_range = 32'(tbl_req_i.index) < Entries;

  // Split the index into phase and tap without a divider, as index / 8 / 3
  assign tbl_group = GroupWidth'(tbl_req_i.index >> GroupShift);
  assign tbl_product = (2 * GroupWidth)'(tbl_group) * (2 * GroupWidth)'(ThirdScale);
  assign tbl_tap_wide = tbl_req_i.index - 16'(ResamplerTaps * 32'(tbl_phase_q));

  // Register the datapath read as it arrives, a cycle before the RAM sees it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_phase_q <= '0;
    end else begin
      rd_valid_q <= rd_valid_i;
      rd_phase_q <= rd_phase_i;
    end
  end

  // Serve the datapath first, the table in the cycles it leaves free
  assign tbl_read = tbl_state_q == TblIssue && tbl_in_range_q && !rd_valid_q;
  assign tbl_store = tbl_state_q == TblWrite && !rd_valid_q;
  assign ram_req = rd_valid_q || tbl_read || tbl_store;
  assign ram_we = !rd_valid_q && tbl_store;
  assign ram_addr = rd_valid_q ? rd_phase_q : tbl_phase_q;

  ebc_ram_1p #(
      .DataWidth(WordWidth),
      .Depth    (ResamplerPhases),
      .Group    (RamResCoef),
      .Scrub    (1'b1)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inject_i    (inject_i),
      .init_done_o (ram_init_done),
      .req_i       (ram_req),
      .we_i        (ram_we),
      .addr_i      (ram_addr),
      .wdata_i     (merge_q),
      .rvalid_o    (ram_rvalid),
      .rdata_o     (ram_rdata),
      .err_o       (ram_err),
      .scrub_step_i(scrub_step_i)
  );

  assign init_done_o = ram_init_done;
  assign ecc_o = ram_err;

  // Track the datapath reads to mark their errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q  <= 1'b0;
      rd_returned_q <= 1'b0;
    end else begin
      rd_pending_q  <= rd_valid_q;
      rd_returned_q <= rd_pending_q;
    end
  end

  assign coef_ded_o = rd_returned_q && ram_err.ded;

  // Zero a word lost to a double-bit error, so that its output sums to zero
  assign coef_o = coef_ded_o ? '0 : ram_rdata;

  // Read a word, then answer or merge the new tap and write it back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_state_q <= TblIdle;
      tbl_phase_q <= '0;
      tbl_tap_q <= '0;
      tbl_write_q <= 1'b0;
      tbl_in_range_q <= 1'b0;
      tbl_wdata_q <= '0;
      tbl_rsp_o <= '0;
    end else begin
      // Clear the whole answer between acks, because the stream ORs the answers
      // of its three tables into one
      tbl_rsp_o <= '0;
      unique case (tbl_state_q)
        TblIdle: begin
          if (tbl_hit) begin
            tbl_state_q <= TblIssue;
            tbl_phase_q <= PhaseWidth'(tbl_product >> ThirdShift);
            tbl_write_q <= tbl_req_i.write;
            tbl_in_range_q <= tbl_in_range;
            tbl_wdata_q <= tbl_req_i.wdata[CoefWidth-1:0];
          end
        end
        TblIssue: begin
          tbl_tap_q <= TapWidth'(tbl_tap_wide);
          if (!tbl_in_range_q) begin
            tbl_state_q <= TblDone;
            tbl_rsp_o.ack <= 1'b1;
            tbl_rsp_o.ded <= 1'b0;
            tbl_rsp_o.rdata <= '0;
          end else if (tbl_read) begin
            tbl_state_q <= TblWait;
          end
        end
        TblWait: begin
          tbl_state_q <= TblData;
        end
        TblData: begin
          if (tbl_write_q) begin
            tbl_state_q <= TblWrite;
          end else begin
            tbl_state_q <= TblDone;
            tbl_rsp_o.ack <= 1'b1;
            tbl_rsp_o.ded <= ram_err.ded;
            tbl_rsp_o.rdata <= 32'($signed(ram_rdata[tbl_tap_q]));
          end
        end
        TblWrite: begin
          if (tbl_store) begin
            tbl_state_q <= TblDone;
            tbl_rsp_o.ack <= 1'b1;
            tbl_rsp_o.ded <= 1'b0;
            tbl_rsp_o.rdata <= '0;
          end
        end
        TblDone: begin
          tbl_state_q <= TblIdle;
        end
        default: begin
          tbl_state_q <= TblIdle;
        end
      endcase
    end
  end

  // Keep the word read for a write, with the new tap in place. A word with a
  // double-bit error is written back as decoded, so reload its whole phase.
  always_ff @(posedge clk_i) begin
    if (tbl_state_q == TblData) begin
      for (int unsigned tap = 0; tap < ResamplerTaps; tap++) begin
        merge_q[tap] <= (TapWidth'(tap) == tbl_tap_q) ? tbl_wdata_q : ram_rdata[tap];
      end
    end
  end

  logic unused_request;
  assign unused_request = ^{tbl_req_i.bank, tbl_req_i.wdata[31:CoefWidth], tbl_tap_wide[15:TapWidth],
                            tbl_product[PhaseWidth+ThirdShift+:2*GroupWidth-PhaseWidth-ThirdShift],
                            tbl_product[ThirdShift-1:0]};

  `EBC_ASSERT_INIT(stream_range_a, Stream < MaxStreams)
  `EBC_ASSERT_INIT(tap_split_a, ResamplerTaps == 3 << GroupShift)
  `EBC_ASSERT_KNOWN(tbl_req_known_a, tbl_req_i.req, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(rd_valid_known_a, rd_valid_i, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(read_before_init_a, rd_valid_q && !ram_init_done, clk_i, rst_ni)
  `EBC_ASSERT(
      index_split_a,
      tbl_state_q == TblData |-> 32'(tbl_phase_q) * ResamplerTaps + 32'(tbl_tap_q) == 32'(tbl_req_i.index),
      clk_i, rst_ni)
  `EBC_ASSERT(table_returns_a, tbl_state_q == TblData |-> ram_rvalid, clk_i, rst_ni)
  `EBC_ASSERT_HANDSHAKE(tbl_handshake_a, tbl_hit, tbl_rsp_o.ack, tbl_req_i, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(tbl_ack_idle_a, tbl_rsp_o.ack && tbl_state_q != TblDone, clk_i, rst_ni)
  `EBC_COVER(table_write_c, tbl_store, clk_i, rst_ni)
  `EBC_COVER(table_wait_c, tbl_state_q == TblIssue && rd_valid_q, clk_i, rst_ni)

endmodule
