// Hsiao (39,32) SECDED decoder with single-bit correction.
module vae_secded_dec
  import vae_pkg::*;
(
  input  logic [CODEWORD_W-1:0] i_codeword,
  output logic [    WORD_W-1:0] o_data,
  output logic                  o_sbe,
  output logic                  o_dbe
);
endmodule
