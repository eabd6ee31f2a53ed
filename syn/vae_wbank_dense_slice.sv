// Dense slice read of the weight banks with the selected codewords registered in front, for layout.
module vae_wbank_dense_slice
  import vae_pkg::*;
(
    input  logic                                          i_clk,
    input  logic  [DENSE_SLICE_WORDS-1:0][CODEWORD_W-1:0] i_codeword,
    output logic  [DENSE_SLICE_WORDS-1:0][    WORD_W-1:0] o_data,
    output werr_t                                         o_err,
    output logic  [DENSE_SLICE_WORDS-1:0]                 o_dbe
);

  // BANK WORDS
  // These registers stand for the word registers of vae_wbank_words, which reach the slice read
  // through the bank and group multiplexer in vae_wbank. Without them every codeword bit would
  // run from a port straight into a flop, and the hold repair would run out of buffers.
  logic [DENSE_SLICE_WORDS-1:0][CODEWORD_W-1:0] words_r;

  always_ff @(posedge i_clk) words_r <= i_codeword;

  // SLICE READ
  vae_wbank_dense u_dense (
      .i_clk     (i_clk),
      .i_codeword(words_r),
      .o_data    (o_data),
      .o_err     (o_err),
      .o_dbe     (o_dbe)
  );

endmodule
