// Packet events of one stream

module ebc_packetizer_decide #(
    parameter int unsigned CountWidth = 9
) (
    input  logic                  valid_i,
    input  logic                  first_i,
    input  logic                  last_i,
    input  logic                  enable_i,
    input  logic                  ready_i,
    input  logic                  slot_i,
    input  logic                  open_i,
    input  logic                  granted_i,
    input  logic [CountWidth-1:0] count_i,
    input  logic [CountWidth-1:0] expected_i,
    input  logic                  aged_i,
    input  logic                  refused_i,
    output logic                  start_o,
    output logic                  take_o,
    output logic                  close_o,
    output logic                  abort_o,
    output logic                  cancel_o
);

  `include "ebc_assert.svh"

  // Close a broken packet as void when the next one starts, when it
  // overruns or when it outlives the age limit
  assign abort_o = open_i && granted_i &&
      ((valid_i && (first_i || count_i == expected_i)) || (slot_i && aged_i));

  // Drop a packet whose space is not yet granted when the next one starts
  assign cancel_o = valid_i && first_i && open_i && !granted_i;

  assign take_o = valid_i && open_i && !abort_o && !cancel_o && !refused_i;
  assign close_o = take_o && granted_i && last_i;
  assign start_o = valid_i && first_i && enable_i && ready_i && (!open_i || abort_o || cancel_o);

  `EBC_ASSERT_INIT(count_width_a, CountWidth >= 2)

endmodule
