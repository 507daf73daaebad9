// Channel-order assertion precondition

module ebc_spectrometer_order_check (
    input logic rst_ni,
    input logic synced_i,
    input logic prev_valid_i,
    input logic valid_i,
    input logic start_i
);

  // Require the previous-channel flag in every cycle that the order assertion checks
  always_comb begin
    if (rst_ni) begin
      assert (!synced_i || prev_valid_i || (valid_i && start_i));
    end
  end

endmodule

bind ebc_spectrometer_stream ebc_spectrometer_order_check u_order_check (
    .rst_ni      (rst_ni),
    .synced_i    (synced_q),
    .prev_valid_i(prev_valid_q),
    .valid_i     (lane_q[8].valid),
    .start_i     (lane_q[8].start)
);
