// SECDED decoder stand-in for the proofs, with free outputs.
module vae_secded_dec
  import vae_pkg::*;
(
    input  logic [CODEWORD_W-1:0] i_codeword,
    output logic [    WORD_W-1:0] o_data,
    output logic                  o_sbe,
    output logic                  o_dbe
);

  // The proof script turns these undriven nets into free inputs. A word is never flagged as
  // both corrected and uncorrectable, as in the real decoder.
  logic [WORD_W-1:0] free_data;
  logic free_sbe;
  logic free_dbe;

  assign o_data = free_data;
  assign o_sbe  = free_sbe;
  assign o_dbe  = free_dbe && !free_sbe;

endmodule
