// Dense layer over three activation rows, latent rounding and saturation.
module vae_dense
  import vae_pkg::*;
(
  input  logic                                                  i_clk,
  input  logic                                                  i_rst_n,
  input  logic                                                  i_flush,
  input  tag_t                                                  i_tag,
  input  werr_t                                                 i_werr,
  input  logic        [CELLS_PER_CYCLE-1:0][CELL_W-1:0]         i_act,
  output logic                                                  o_wt_req,
  output logic                                                  o_wt_req_bank,
  output logic        [                1:0]                     o_wt_req_slice,
  input  logic        [DENSE_SLICE_WEIGHTS-1:0][WEIGHT_W-1:0]   i_wt_slice,
  input  werr_t                                                 i_wt_slice_err,
  input  dense_bias_t [                1:0]                     i_bias,
  input  werr_t       [                1:0]                     i_bias_err,
  output tag_t                                                  o_rec_tag,
  output werr_t                                                 o_rec_werr,
  output logic        [LATENTS-1:0][LATENT_W-1:0]               o_latents,
  output logic                                                  o_seu_global
);
endmodule
