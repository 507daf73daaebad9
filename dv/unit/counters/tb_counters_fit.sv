// Counter address layout check

module tb_counters_fit #(
    parameter int unsigned NumStreams = 9
);

  logic clk = 1'b0;

  ebc_counters #(
      .NumStreams(NumStreams)
  ) u_counters (
      .clk_i           (clk),
      .rst_ni          (1'b0),
      .addr_i          ('0),
      .clear_i         (1'b0),
      .time_i          ('0),
      .stream_pending_i('0),
      .stream_at_i     ('0),
      .enable_cur_i    ('0),
      .enable_next_i   ('0),
      .arm_reject_i    (1'b0),
      .ingest_status_i ('0),
      .stream_events_i ('0),
      .ecc_i           ('0),
      .link_events_i   ('0),
      .beam_events_i   ('0),
      .beam_drop_i     ('0),
      .hit_o           (),
      .rdata_o         ()
  );

  // Reach this only if every elaboration check of the counters held
  initial begin
    #10;
    $display("tb_counters_fit: %0d streams accepted", NumStreams);
    $finish;
  end

endmodule
