// Fixed-record rings, threshold buffer, allocator and lane formatter.
module vae_sched
  import vae_pkg::*;
#(
  parameter int unsigned N_MODULES = 3,
  parameter int unsigned N_LANES   = 7
) (
  input  logic                                             i_clk,
  input  logic                                             i_rst_n,
  input  logic                                             i_run,
  input  logic     [  PHASE_W-1:0]                         i_phase,
  input  crossing_t                                        i_crossing,
  input  logic                                             i_flush,
  input  out_cfg_t [N_MODULES-1:0]                         i_out_cfg,
  input  logic     [    LAT_W-1:0]                         i_out_latency,
  input  tag_t                                             i_enc_tag,
  input  werr_t                                            i_enc_werr,
  input  logic     [  LATENTS-1:0][LATENT_W-1:0]           i_latents,
  input  tag_t                                             i_topn_tag,
  input  logic     [FIXED_WORDS_MAX-1:0][LANE_W-1:0]       i_topn_words,
  input  tag_t                                             i_th_tag,
  input  logic     [          4:0]                         i_th_count,
  input  entry_t   [CELLS_PER_CYCLE-1:0]                   i_th_entries,
  input  logic     [    SUM_W-1:0]                         i_th_sum,
  output logic     [  N_LANES-1:0][LANE_W-1:0]             o_lane_data,
  output logic                                             o_lane_strobe,
  output logic     [N_MODULES-1:0][DESC_W:0]               o_trunc,
  output logic     [          2:0]                         o_fixed_discard,
  output logic                                             o_rpt_valid,
  output logic     [N_MODULES-1:0]                         o_rpt_fixed_late,
  output logic     [N_MODULES-1:0]                         o_rpt_fixed_missing,
  output logic     [N_MODULES-1:0]                         o_rpt_th_overdue,
  output logic     [N_MODULES-1:0]                         o_seu,
  output logic                                             o_seu_global
);
endmodule
