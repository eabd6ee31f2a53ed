// Stride-2 3x3 convolution, ReLU and requantization, one output row per cycle.
module vae_conv
  import vae_pkg::*;
(
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,
  input  logic                                         i_flush,
  input  tag_t                                         i_tag,
  input  logic     [CELLS_PER_CYCLE-1:0][CELL_W-1:0]   i_cells,
  input  conv_wt_t [                1:0]               i_wt,
  input  werr_t    [                1:0]               i_wt_err,
  output tag_t                                         o_tag,
  output werr_t                                        o_werr,
  output logic     [CELLS_PER_CYCLE-1:0][CELL_W-1:0]   o_act,
  output logic                                         o_seu_global
);
endmodule
