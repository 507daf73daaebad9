// Reorder buffer as its consumer sees it

module ebc_fft_reorder_view #(
    parameter int unsigned MaxLog2N = 13
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  ebc_pkg::ecc_inject_t  inject_i,
    output logic                  init_done_o,
    output ebc_pkg::ecc_event_t   err_o,
    input  logic                  valid_i,
    input  ebc_pkg::cplx18_t      data_i,
    input  ebc_pkg::frame_flags_t flags_i,
    input  ebc_pkg::index_t       tag_i,
    input  logic                  enable_i,
    input  ebc_pkg::log2n_t       log2n_i,
    input  logic                  locked_i,
    output ebc_pkg::bin18_t       view_o,
    output logic                  overflow_o
);

  logic            out_valid;
  ebc_pkg::bin18_t reorder_out;

  ebc_fft_reorder #(
      .MaxLog2N(MaxLog2N)
  ) u_reorder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inject_i   (inject_i),
      .init_done_o(init_done_o),
      .err_o      (err_o),
      .valid_i    (valid_i),
      .data_i     (data_i),
      .flags_i    (flags_i),
      .tag_i      (tag_i),
      .enable_i   (enable_i),
      .log2n_i    (log2n_i),
      .locked_i   (locked_i),
      .out_valid_o(out_valid),
      .out_o      (reorder_out),
      .overflow_o (overflow_o)
  );

  // Mask the data while valid is low and mark those cycles with channel 8,191,
  // which no kept channel uses. Valid has no port of its own because eqy would
  // cut the proof at it.
  always_comb begin
    view_o = reorder_out;
    if (!out_valid) begin
      view_o.data = '0;
      view_o.channel = '1;
    end
  end

endmodule
