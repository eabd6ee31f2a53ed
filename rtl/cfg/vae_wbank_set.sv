// Conv, bias and shift words of one weight bank with their always-active decoders.
module vae_wbank_set
  import vae_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // writes, already qualified by bank
    input  logic                          i_write,
    input  logic        [BANK_ADDR_W-1:0] i_write_word,
    input  logic        [ CODEWORD_W-1:0] i_write_codeword,
    input  logic                          i_scrub_write,
    input  logic        [BANK_ADDR_W-1:0] i_scrub_word,
    input  logic        [ CODEWORD_W-1:0] i_scrub_codeword,
    // APB and scrubber reads
    input  logic        [BANK_ADDR_W-1:0] i_setup_word,
    output logic        [ CODEWORD_W-1:0] o_setup_codeword,
    output logic        [ CODEWORD_W-1:0] o_scrub_codeword,
    // decoded settings
    output conv_wt_t                      o_conv_wt,
    output werr_t                         o_conv_err,
    output dense_bias_t                   o_dense_bias,
    output werr_t                         o_dense_bias_err,
    output logic                          o_dbe_any,
    output logic        [BANK_ADDR_W-1:0] o_dbe_word
);

  localparam int unsigned SET_WORDS = WORD_SHIFTS - WORD_CONV_BASE + 1;

  logic [SET_WORDS-1:0][CODEWORD_W-1:0] codeword;
  logic [SET_WORDS-1:0][WORD_W-1:0] data;
  logic [SET_WORDS-1:0] sbe;
  logic [SET_WORDS-1:0] dbe;
  conv_wt_t conv_wt_nxt;
  dense_bias_t dense_bias_nxt;
  werr_t conv_err_nxt;
  werr_t dense_bias_err_nxt;
  logic [BANK_ADDR_W-1:0] dbe_word_nxt;

  // STORAGE
  vae_wbank_words #(
      .BASE (WORD_CONV_BASE),
      .WORDS(SET_WORDS)
  ) u_words (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_write         (i_write),
      .i_write_word    (i_write_word),
      .i_write_codeword(i_write_codeword),
      .i_scrub_write   (i_scrub_write),
      .i_scrub_word    (i_scrub_word),
      .i_scrub_codeword(i_scrub_codeword),
      .i_setup_word    (i_setup_word),
      .o_setup_codeword(o_setup_codeword),
      .o_scrub_codeword(o_scrub_codeword),
      .o_words         (codeword)
  );

  // DECODERS
  for (genvar w = 0; w < SET_WORDS; w++) begin : g_word
    vae_secded_dec u_dec (
        .i_codeword(codeword[w]),
        .o_data    (data[w]),
        .o_sbe     (sbe[w]),
        .o_dbe     (dbe[w])
    );
  end

  // FIELDS AND FLAGS
  always_comb begin
    for (int n = 0; n < CONV_WEIGHTS; n++) begin
      conv_wt_nxt.weight[n/9][n%9] =
          data[n/CONV_WEIGHTS_PER_WORD][WEIGHT_W*(n%CONV_WEIGHTS_PER_WORD)+:WEIGHT_W];
    end
    for (int f = 0; f < FILTERS; f++) begin
      conv_wt_nxt.bias[f] = data[WORD_CONV_BIAS-WORD_CONV_BASE+f/2][BIAS_W*(f%2)+:BIAS_W];
    end
    conv_wt_nxt.shift = data[WORD_SHIFTS-WORD_CONV_BASE][3:0];
    for (int o = 0; o < LATENTS; o++) begin
      dense_bias_nxt.bias[o] = data[WORD_DENSE_BIAS-WORD_CONV_BASE+o/2][BIAS_W*(o%2)+:BIAS_W];
    end
    dense_bias_nxt.shift = data[WORD_SHIFTS-WORD_CONV_BASE][7:4];

    conv_err_nxt = '0;
    dense_bias_err_nxt = '0;
    for (int w = 0; w < SET_WORDS; w++) begin
      if (w + WORD_CONV_BASE < WORD_DENSE_BIAS || w + WORD_CONV_BASE == WORD_SHIFTS) begin
        conv_err_nxt.sbe |= sbe[w];
        conv_err_nxt.dbe |= dbe[w];
      end
      if (w + WORD_CONV_BASE >= WORD_DENSE_BIAS) begin
        dense_bias_err_nxt.sbe |= sbe[w];
        dense_bias_err_nxt.dbe |= dbe[w];
      end
    end

    dbe_word_nxt = '0;
    for (int w = SET_WORDS - 1; w >= 0; w--) begin
      if (dbe[w]) dbe_word_nxt = BANK_ADDR_W'(WORD_CONV_BASE + w);
    end
  end

  always_ff @(posedge i_clk) begin
    o_conv_wt <= conv_wt_nxt;
    o_conv_err <= conv_err_nxt;
    o_dense_bias <= dense_bias_nxt;
    o_dense_bias_err <= dense_bias_err_nxt;
    o_dbe_word <= dbe_word_nxt;
    o_dbe_any <= |dbe;
  end

  // ASSERTIONS
  a_dbe_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dbe_any |-> o_dbe_word >= BANK_ADDR_W'(WORD_CONV_BASE)
      && o_dbe_word <= BANK_ADDR_W'(WORD_SHIFTS));
  a_dbe_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dbe_any == (o_conv_err.dbe || o_dense_bias_err.dbe));

endmodule
