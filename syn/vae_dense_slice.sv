// One latent column of the dense layer with the shared tag and activation pipeline, for layout.
module vae_dense_slice
  import vae_pkg::*;
#(
    parameter int unsigned COLUMN = 0
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_flush,
    input  tag_t                                      i_tag,
    input  werr_t                                     i_werr,
    input  logic  [CELLS_PER_CYCLE-1:0][  CELL_W-1:0] i_act,
    output logic                                      o_wt_req,
    output logic                                      o_wt_req_bank,
    output logic  [                1:0]               o_wt_req_slice,
    input  logic  [CELLS_PER_CYCLE-1:0][WEIGHT_W-1:0] i_wt_column,
    input  werr_t                                     i_wt_slice_err,
    input  logic  [                1:0][  BIAS_W-1:0] i_bias,
    input  logic  [                1:0][ SHIFT_W-1:0] i_shift,
    input  werr_t [                1:0]               i_bias_err,
    output tag_t                                      o_rec_tag,
    output werr_t                                     o_rec_werr,
    output logic  [       LATENT_W-1:0]               o_latent,
    output logic                                      o_seu_global
);

  // OTHER COLUMNS
  // Their weights and biases are tied to zero and their latents left open, so synthesis removes
  // their multipliers, sums and accumulators and keeps the column under test whole.
  logic [DENSE_SLICE_WEIGHTS-1:0][WEIGHT_W-1:0] wt_slice;
  dense_bias_t [1:0] bias;
  logic [LATENTS-1:0][LATENT_W-1:0] latents;

  always_comb begin
    wt_slice = '0;
    wt_slice[CELLS_PER_CYCLE*COLUMN+:CELLS_PER_CYCLE] = i_wt_column;
    bias = '0;
    for (int b = 0; b < 2; b++) begin
      bias[b].bias[COLUMN] = i_bias[b];
      bias[b].shift = i_shift[b];
    end
  end

  assign o_latent = latents[COLUMN];

  vae_dense u_dense (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_tag         (i_tag),
      .i_werr        (i_werr),
      .i_act         (i_act),
      .o_wt_req      (o_wt_req),
      .o_wt_req_bank (o_wt_req_bank),
      .o_wt_req_slice(o_wt_req_slice),
      .i_wt_slice    (wt_slice),
      .i_wt_slice_err(i_wt_slice_err),
      .i_bias        (bias),
      .i_bias_err    (i_bias_err),
      .o_rec_tag     (o_rec_tag),
      .o_rec_werr    (o_rec_werr),
      .o_latents     (latents),
      .o_seu_global  (o_seu_global)
  );

  // ASSERTIONS
  if (COLUMN >= LATENTS) begin : g_column_check
    $error("vae_dense_slice: column %0d is not below LATENTS", COLUMN);
  end

endmodule
