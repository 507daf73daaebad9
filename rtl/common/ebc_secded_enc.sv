// SECDED encoder

module ebc_secded_enc #(
    parameter  int unsigned DataWidth  = 32,
    localparam int unsigned ParityBits = ebc_secded_pkg::parity_bits(DataWidth),
    localparam int unsigned CodeWidth  = DataWidth + ParityBits + 1
) (
    input  logic [DataWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);

  always_comb begin
    logic        [CodeWidth-1:0] code;
    int unsigned                 data_index;
    logic                        parity;

    // Place data bits at the non-power-of-two positions
    code = '0;
    data_index = 0;
    for (int unsigned position = 1; position < CodeWidth; position++) begin
      if (!ebc_secded_pkg::is_pow2(position)) begin
        code[position] = data_i[data_index];
        data_index++;
      end
    end

    // Fill the Hamming check bits
    for (int unsigned check = 0; check < ParityBits; check++) begin
      parity = 1'b0;
      for (int unsigned position = 1; position < CodeWidth; position++) begin
        if (position[check]) begin
          parity ^= code[position];
        end
      end
      code[1<<check] = parity;
    end

    // Add the overall parity bit
    code[0] = ^code[CodeWidth-1:1];
    code_o  = code;
  end

endmodule
