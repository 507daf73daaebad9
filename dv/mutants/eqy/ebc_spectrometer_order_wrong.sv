// Channel-order assertion precondition, deliberately too strong

module ebc_spectrometer_order_check (
    input logic rst_ni,
    input logic synced_i,
    input logic prev_valid_i,
    input logic valid_i,
    input logic start_i
);

  // Leave out the frame start that sets the flag, so that the proof must fail
  always_comb begin
    if (rst_ni) begin
      assert (!synced_i || prev_valid_i);
    end
  end

  logic unused_inputs;
  assign unused_inputs = valid_i ^ start_i;

endmodule

bind ebc_spectrometer_stream ebc_spectrometer_order_check u_order_check (
    .rst_ni      (rst_ni),
    .synced_i    (synced_q),
    .prev_valid_i(prev_valid_q),
    .valid_i     (lane_q[8].valid),
    .start_i     (lane_q[8].start)
);
