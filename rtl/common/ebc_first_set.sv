// Lowest set bit

module ebc_first_set #(
    parameter  int unsigned Width      = 4,
    localparam int unsigned IndexWidth = Width > 1 ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] bits_i,
    output logic                  any_o,
    output logic [IndexWidth-1:0] index_o
);

  `include "ebc_assert.svh"

  always_comb begin
    any_o   = 1'b0;
    index_o = '0;
    for (int bit_index = Width - 1; bit_index >= 0; bit_index--) begin
      if (bits_i[bit_index]) begin
        any_o   = 1'b1;
        index_o = IndexWidth'(bit_index);
      end
    end
  end

  `EBC_ASSERT_INIT(index_fits_a, Width <= (1 << IndexWidth))

endmodule
