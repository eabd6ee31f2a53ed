// Hsiao (39,32) SECDED check-bit generator.
module vae_secded_enc
  import vae_pkg::*;
(
  input  logic [    WORD_W-1:0] i_data,
  output logic [CODEWORD_W-1:0] o_codeword
);
endmodule
