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

  always_comb begin
    logic        [ CodeWidth-1:0] code;
    logic        [ParityBits-1:0] syndrome;
    logic                         overall;
    int unsigned                  data_index;

    // Compute syndrome and overall parity
    code = code_i;
    syndrome = '0;
    for (int unsigned check = 0; check < ParityBits; check++) begin
      for (int unsigned position = 1; position < CodeWidth; position++) begin
        if (position[check]) begin
          syndrome[check] ^= code[position];
        end
      end
    end
    overall = ^code;

    // Correct a single error, flag anything worse
    sec_o   = 1'b0;
    ded_o   = 1'b0;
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

    // Extract data bits
    data_o = '0;
    data_index = 0;
    for (int unsigned position = 1; position < CodeWidth; position++) begin
      if (!ebc_secded_pkg::is_pow2(position)) begin
        data_o[data_index] = code[position];
        data_index++;
      end
    end
  end

endmodule
