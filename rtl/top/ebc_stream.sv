// Stream datapath

module ebc_stream #(
    parameter int unsigned Stream   = 0,
    parameter int unsigned MaxLog2N = 13
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  ebc_pkg::timebase_t   time_i,
    input  ebc_pkg::cplx8_t      sample_i,
    input  logic                 fill_i,
    input  ebc_pkg::stream_sw_t  sw_i,
    input  ebc_pkg::model_step_t step_i,
    input  ebc_pkg::tbl_req_t    tbl_req_i,
    output ebc_pkg::tbl_rsp_t    tbl_rsp_o,
    input  ebc_pkg::ecc_inject_t inject_i,
    input  logic                 scrub_step_i,
    output logic                 init_done_o,
    output ebc_pkg::ecc_event_t  ecc_window_o,
    output ebc_pkg::ecc_event_t  ecc_res_coef_o,
    output ebc_pkg::ecc_event_t  ecc_history_o,
    output ebc_pkg::ecc_event_t  ecc_prototype_o,
    output ebc_pkg::ecc_event_t  ecc_fft_delay_o,
    output ebc_pkg::ecc_event_t  ecc_reorder_o,
    output ebc_pkg::ecc_event_t  ecc_gain_o,
    output logic                 chan_valid_o,
    output ebc_pkg::chan_t       chan_o,
    output logic                 clamp_o,
    output logic                 jump_o,
    output logic                 overflow_o,
    output logic                 requant_sat_o
);

  `include "ebc_assert.svh"

  logic                      resampler_init_done;
  logic                      pfb_init_done;
  logic                      fft_init_done;
  logic                      channel_init_done;
  logic                      resampler_valid;
  ebc_pkg::smp16_t           resampler_out;
  logic                      rotator_valid;
  ebc_pkg::smp16_t           rotator_out;
  logic                      pfb_valid;
  ebc_pkg::smp18_t           pfb_out;
  logic                      fft_valid;
  ebc_pkg::bin18_t           fft_out;
  ebc_pkg::ecc_event_t [1:0] pfb_ecc;
  ebc_pkg::ecc_event_t [1:0] fft_ecc;
  ebc_pkg::tbl_rsp_t         resampler_tbl_rsp;
  ebc_pkg::tbl_rsp_t         pfb_tbl_rsp;
  ebc_pkg::tbl_rsp_t         channel_tbl_rsp;

  ebc_resampler #(
      .Stream(Stream)
  ) u_resampler (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .time_i      (time_i),
      .sample_i    (sample_i),
      .fill_i      (fill_i),
      .sw_i        (sw_i),
      .step_i      (step_i),
      .inject_i    (inject_i),
      .tbl_req_i   (tbl_req_i),
      .tbl_rsp_o   (resampler_tbl_rsp),
      .init_done_o (resampler_init_done),
      .out_valid_o (resampler_valid),
      .out_o       (resampler_out),
      .clamp_o     (clamp_o),
      .jump_o      (jump_o),
      .ecc_o       (ecc_window_o),
      .ecc_coef_o  (ecc_res_coef_o),
      .scrub_step_i(scrub_step_i)
  );

  ebc_rotator #(
      .Stream(Stream)
  ) u_rotator (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .time_i     (time_i),
      .sw_i       (sw_i),
      .step_i     (step_i),
      .in_valid_i (resampler_valid),
      .in_i       (resampler_out),
      .out_valid_o(rotator_valid),
      .out_o      (rotator_out)
  );

  ebc_pfb #(
      .Stream  (Stream),
      .MaxLog2N(MaxLog2N)
  ) u_pfb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .time_i      (time_i),
      .sw_i        (sw_i),
      .in_valid_i  (rotator_valid),
      .in_i        (rotator_out),
      .tbl_req_i   (tbl_req_i),
      .tbl_rsp_o   (pfb_tbl_rsp),
      .inject_i    (inject_i),
      .init_done_o (pfb_init_done),
      .ecc_o       (pfb_ecc),
      .out_valid_o (pfb_valid),
      .out_o       (pfb_out),
      .scrub_step_i(scrub_step_i)
  );

  ebc_fft #(
      .Stream  (Stream),
      .MaxLog2N(MaxLog2N)
  ) u_fft (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .time_i     (time_i),
      .sw_i       (sw_i),
      .in_valid_i (pfb_valid),
      .in_i       (pfb_out),
      .inject_i   (inject_i),
      .init_done_o(fft_init_done),
      .ecc_o      (fft_ecc),
      .out_valid_o(fft_valid),
      .out_o      (fft_out),
      .overflow_o (overflow_o)
  );

  ebc_channel #(
      .Stream  (Stream),
      .MaxLog2N(MaxLog2N)
  ) u_channel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .time_i       (time_i),
      .sw_i         (sw_i),
      .in_valid_i   (fft_valid),
      .in_i         (fft_out),
      .tbl_req_i    (tbl_req_i),
      .tbl_rsp_o    (channel_tbl_rsp),
      .inject_i     (inject_i),
      .init_done_o  (channel_init_done),
      .ecc_o        (ecc_gain_o),
      .out_valid_o  (chan_valid_o),
      .out_o        (chan_o),
      .requant_sat_o(requant_sat_o),
      .scrub_step_i (scrub_step_i)
  );

  // Merge table responses, at most one unit answers
  assign tbl_rsp_o = resampler_tbl_rsp | pfb_tbl_rsp | channel_tbl_rsp;

  assign ecc_history_o = pfb_ecc[0];
  assign ecc_prototype_o = pfb_ecc[1];
  assign ecc_fft_delay_o = fft_ecc[0];
  assign ecc_reorder_o = fft_ecc[1];

  assign init_done_o = resampler_init_done && pfb_init_done && fft_init_done && channel_init_done;

  `EBC_ASSERT(one_table_answer_a, $onehot0({resampler_tbl_rsp.ack, pfb_tbl_rsp.ack,
                                            channel_tbl_rsp.ack}), clk_i, rst_ni)
  `EBC_ASSERT_NEVER(resampler_idle_answer_a, !resampler_tbl_rsp.ack && resampler_tbl_rsp != '0,
                    clk_i, rst_ni)
  `EBC_ASSERT_NEVER(pfb_idle_answer_a, !pfb_tbl_rsp.ack && pfb_tbl_rsp != '0, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(channel_idle_answer_a, !channel_tbl_rsp.ack && channel_tbl_rsp != '0, clk_i,
                    rst_ni)

endmodule
