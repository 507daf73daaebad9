// ASAP7 flop models for Verilator

// The flow's models build these flops from UDP tables, which Verilator 5.052
// evaluates in the same time step as the flop that drives D, so a flop fed
// straight from another flop's output takes the new value. The top-level
// netlist test uses these instead. Icarus runs the flow's own models.
module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) begin
    Q <= D;
  end

endmodule

// Set wins over reset when both are low, as in the flow's table
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);

  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= !D;
    end
  end

endmodule
