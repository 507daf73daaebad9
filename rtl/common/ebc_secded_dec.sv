// SECDED decoder

module ebc_secded_dec #(
    parameter  int unsigned DataWidth  = 32,
    localparam int unsigned ParityBits = ebc_secded_pkg::parity_bits(DataWidth),
    localparam int unsigned CodeWidth  = DataWidth + ParityBits + 1
) (
    input  logic [CodeWidth-1:0] code_i,
    output logic [DataWidth-1:0] data_o,
    output logic                 sec_o,
    output logic                 ded_o
);

  logic [ParityBits-1:0] syndrome;
  logic                  overall;
  logic [ CodeWidth-1:0] code;

  // Compute syndrome and overall parity
  for (genvar check = 0; check < ParityBits; check++) begin : g_check
    localparam int unsigned Reps = CodeWidth / (2 << check) + 1;
    localparam logic [Reps*(2<<check)-1:0] Pattern = {Reps{{(1 << check){1'b1}}, {(1 << check){1'b0}}}};

    assign syndrome[check] = ^(code_i & Pattern[CodeWidth-1:0]);
  end
  assign overall = ^code_i;

  // Correct a single error, flag anything worse
  always_comb begin
    code  = code_i;
    sec_o = 1'b0;
    ded_o = 1'b0;
    if (overall) begin
      if (32'(syndrome) < CodeWidth) begin
        sec_o = 1'b1;
        code[syndrome] = ~code[syndrome];
      end else begin
        ded_o = 1'b1;
      end
    end else if (syndrome != '0) begin
      ded_o = 1'b1;
    end
  end

  // Extract data bits, one run between each two powers of two
  for (genvar k = 0; k < ParityBits; k++) begin : g_run
    localparam int unsigned Low = (1 << k) + 1;
    localparam int unsigned High = (2 << k) - 1 < CodeWidth - 1 ? (2 << k) - 1 : CodeWidth - 1;

    if (Low <= High) begin : g_data
      assign data_o[High-k-2:Low-k-2] = code[High:Low];
    end
  end

endmodule
