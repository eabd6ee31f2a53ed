// Dense slice read port, one stage to hold the selected codewords and one to decode them.
module vae_wbank_dense
  import vae_pkg::*;
(
    input  logic                                          i_clk,
    input  logic  [DENSE_SLICE_WORDS-1:0][CODEWORD_W-1:0] i_codeword,
    output logic  [DENSE_SLICE_WORDS-1:0][    WORD_W-1:0] o_data,
    output werr_t                                         o_err,
    output logic  [DENSE_SLICE_WORDS-1:0]                 o_dbe
);

  logic [DENSE_SLICE_WORDS-1:0][CODEWORD_W-1:0] codeword_r;
  logic [DENSE_SLICE_WORDS-1:0][WORD_W-1:0] data;
  logic [DENSE_SLICE_WORDS-1:0] sbe;
  logic [DENSE_SLICE_WORDS-1:0] dbe;

  always_ff @(posedge i_clk) codeword_r <= i_codeword;

  // DECODERS
  for (genvar i = 0; i < DENSE_SLICE_WORDS; i++) begin : g_dec
    vae_secded_dec u_dec (
        .i_codeword(codeword_r[i]),
        .o_data    (data[i]),
        .o_sbe     (sbe[i]),
        .o_dbe     (dbe[i])
    );
  end

  always_ff @(posedge i_clk) begin
    o_data <= data;
    o_err.sbe <= |sbe;
    o_err.dbe <= |dbe;
    o_dbe <= dbe;
  end

  // ASSERTIONS
  a_dbe_flag :
  assert property (@(posedge i_clk) ##1 o_err.dbe == |o_dbe);

endmodule
