// ============================================================================
// utm_first_set.sv
// Index of the lowest set bit
// ============================================================================

module utm_first_set #(
    parameter int unsigned WIDTH = 2
) (
    input  logic [        WIDTH-1:0] bits,
    output logic [$clog2(WIDTH)-1:0] index
);

  // zero when no bit is set
  always_comb begin
    index = '0;
    for (int bit_index = WIDTH - 1; bit_index >= 0; bit_index--) begin
      if (bits[bit_index]) begin
        index = $clog2(WIDTH)'(bit_index);
      end
    end
  end

endmodule
