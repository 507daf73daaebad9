// Synchronizer that resolves late

// Stands in for ebc_sync_bit in the FIFO proof. Each edge the first stage
// takes either the input or, when late is set, the input of the previous
// edge, so each crossing may take one edge more. The proof harness drives
// late from a free input.
module ebc_sync_bit #(
    parameter int unsigned Width = 1,
    parameter int unsigned Stages = 2,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Stages-1:0][Width-1:0] stage_q;
  logic [ Width-1:0]            held_q;
  logic                         late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {Stages{ResetValue}};
      held_q  <= ResetValue;
    end else begin
      stage_q <= {stage_q[Stages-2:0], late ? held_q : d_i};
      held_q  <= d_i;
    end
  end

  assign q_o = stage_q[Stages-1];

endmodule
