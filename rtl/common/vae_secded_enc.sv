// Hsiao (39,32) SECDED check-bit generator.
module vae_secded_enc
  import vae_pkg::*;
(
    input  logic [    WORD_W-1:0] i_data,
    output logic [CODEWORD_W-1:0] o_codeword
);

  logic [CHECK_W-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned bit_index = 0; bit_index < WORD_W; bit_index++) begin
      if (i_data[bit_index]) check ^= SECDED_COLUMN[bit_index];
    end
  end

  assign o_codeword = {check, i_data};

  // ASSERTIONS
  // Columns must be distinct, odd and of weight 3 or more, or the decoder would mistake a
  // single error for a double or correct the wrong bit.
  for (genvar column = 0; column < WORD_W; column++) begin : g_column_check
    if ($countones(
            SECDED_COLUMN[column]
        ) % 2 != 1 || $countones(
            SECDED_COLUMN[column]
        ) < 3) begin : g_bad_weight
      $error("SECDED column %0d is not of odd weight 3 or more", column);
    end
    for (genvar other = column + 1; other < WORD_W; other++) begin : g_distinct
      if (SECDED_COLUMN[column] == SECDED_COLUMN[other]) begin : g_equal
        $error("SECDED columns %0d and %0d are equal", column, other);
      end
    end
  end

endmodule
