// Dense slice read of the weight banks behind one group of bank words, for layout.
module vae_wbank_dense_slice
  import vae_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_write,
    input  logic  [      BANK_ADDR_W-1:0]             i_write_word,
    input  logic  [       CODEWORD_W-1:0]             i_write_codeword,
    output logic  [DENSE_SLICE_WORDS-1:0][WORD_W-1:0] o_data,
    output werr_t                                     o_err,
    output logic  [DENSE_SLICE_WORDS-1:0]             o_dbe
);

  logic [DENSE_SLICE_WORDS-1:0][CODEWORD_W-1:0] words;

  // BANK WORDS
  // One group stands for the word registers of the banks, and the bank and group multiplexer of
  // vae_wbank is left out. The codewords then start at flops on the same clock tree as the read,
  // and only the narrow write path meets the ports. Scrub writeback and word reads are tied off.
  /* verilator lint_off PINCONNECTEMPTY */
  vae_wbank_words #(
      .BASE (0),
      .WORDS(DENSE_SLICE_WORDS)
  ) u_words (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_write         (i_write),
      .i_write_word    (i_write_word),
      .i_write_codeword(i_write_codeword),
      .i_scrub_write   (1'b0),
      .i_scrub_word    ('0),
      .i_scrub_codeword('0),
      .i_setup_word    ('0),
      .o_setup_codeword(),
      .o_scrub_codeword(),
      .o_words         (words)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // SLICE READ
  vae_wbank_dense u_dense (
      .i_clk     (i_clk),
      .i_codeword(words),
      .o_data    (o_data),
      .o_err     (o_err),
      .o_dbe     (o_dbe)
  );

  // ASSERTIONS
  // A write past the group would be dropped here, while the design sends it to another group.
  a_write_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write |-> i_write_word < BANK_ADDR_W'(DENSE_SLICE_WORDS));

endmodule
