// SECDED encoder

module ebc_secded_enc #(
    parameter  int unsigned DataWidth  = 32,
    localparam int unsigned ParityBits = ebc_secded_pkg::parity_bits(DataWidth),
    localparam int unsigned CodeWidth  = DataWidth + ParityBits + 1
) (
    input  logic [DataWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);

  logic [ CodeWidth-1:0] placed;
  logic [ParityBits-1:0] parity;

  // Place data bits at the non-power-of-two positions, one run between each two powers
  assign placed[0] = 1'b0;
  for (genvar k = 0; k < ParityBits; k++) begin : g_run
    localparam int unsigned Low = (1 << k) + 1;
    localparam int unsigned High = (2 << k) - 1 < CodeWidth - 1 ? (2 << k) - 1 : CodeWidth - 1;

    assign placed[1<<k] = 1'b0;
    if (Low <= High) begin : g_data
      assign placed[High:Low] = data_i[High-k-2:Low-k-2];
    end
  end

  // Fill each Hamming check bit from the positions whose index has that bit set
  for (genvar check = 0; check < ParityBits; check++) begin : g_check
    localparam int unsigned Reps = CodeWidth / (2 << check) + 1;
    localparam logic [Reps*(2<<check)-1:0] Pattern = {Reps{{(1 << check){1'b1}}, {(1 << check){1'b0}}}};

    assign parity[check] = ^(placed & Pattern[CodeWidth-1:0]);
  end

  // Insert the check bits and add the overall parity bit
  always_comb begin
    code_o = placed;
    for (int unsigned check = 0; check < ParityBits; check++) begin
      code_o[1<<check] = parity[check];
    end
    code_o[0] = ^{placed, parity};
  end

endmodule
