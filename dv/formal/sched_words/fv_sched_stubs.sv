// Empty stand-ins for the fixed-record rings and the lane formatter, which the word account never reads.
module vae_ring
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input  logic                                                              i_clk,
    input  logic                                                              i_rst_n,
    input  logic                                                              i_flush,
    input  tag_t                                                              i_enc_tag,
    input  werr_t                                                             i_enc_werr,
    input  logic       [        LATENTS-1:0][       LATENT_W-1:0]             i_latents,
    input  tag_t                                                              i_topn_tag,
    input  logic       [FIXED_WORDS_MAX-1:0][         LANE_W-1:0]             i_topn_words,
    input  crossing_t                                                         i_read_crossing,
    input  logic       [          LAT_W-1:0]                                  i_read_latency,
    input  logic                                                              i_commit,
    output logic                                                              o_bound,
    output bx_t                                                               o_bound_bx,
    output logic       [      N_MODULES-1:0]                                  o_present,
    output ring_ctrl_t [      N_MODULES-1:0]                                  o_entry,
    output logic       [      N_MODULES-1:0][FIXED_WORDS_MAX-1:0][LANE_W-1:0] o_words,
    output logic       [                2:0]                                  o_fixed_discard,
    output logic       [      N_MODULES-1:0]                                  o_seu,
    output logic                                                              o_seu_global
);
  assign o_bound = 1'b0;
  assign o_bound_bx = '0;
  assign o_present = '0;
  assign o_entry = '0;
  assign o_words = '0;
  assign o_fixed_discard = '0;
  assign o_seu = '0;
  assign o_seu_global = 1'b0;
endmodule

module vae_format
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned N_LANES   = 7
) (
    input  logic                                                             i_clk,
    input  logic                                                             i_rst_n,
    input  logic                                                             i_run,
    input  logic                                                             i_flush,
    input  logic       [   PHASE_W-1:0]                                      i_phase,
    input  crossing_t                                                        i_crossing,
    input  out_cfg_t   [ N_MODULES-1:0]                                      i_out_cfg,
    input  logic       [     LAT_W-1:0]                                      i_out_latency,
    input  logic                                                             i_bound,
    input  bx_t                                                              i_bound_bx,
    input  logic       [ N_MODULES-1:0]                                      i_present,
    input  ring_ctrl_t [ N_MODULES-1:0]                                      i_entry,
    input  logic       [ N_MODULES-1:0][FIXED_WORDS_MAX-1:0][    LANE_W-1:0] i_fixed_words,
    input  logic       [ N_MODULES-1:0][         POOL_W-1:0]                 i_granted,
    input  logic       [ N_MODULES-1:0]                                      i_truncated,
    input  logic       [ N_MODULES-1:0]                                      i_cut,
    input  th_word_t   [ N_MODULES-1:0][       POOL_MAX-1:0]                 i_words,
    input  th_desc_t   [ N_MODULES-1:0][     CANDIDATES-1:0]                 i_record,
    input  logic       [ N_MODULES-1:0][     CANDIDATES-1:0][     SUM_W-1:0] i_record_sum,
    input  logic       [ N_MODULES-1:0][     CANDIDATES-1:0][READ_SRC_W-1:0] i_source,
    input  entry_t     [TBUF_BANKS-1:0]                                      i_read_data,
    output logic       [   N_LANES-1:0][         LANE_W-1:0]                 o_lane_data,
    output logic                                                             o_lane_strobe,
    output logic                                                             o_rpt_valid,
    output logic       [ N_MODULES-1:0]                                      o_rpt_fixed_late,
    output logic       [ N_MODULES-1:0]                                      o_rpt_fixed_missing,
    output logic       [ N_MODULES-1:0]                                      o_rpt_th_overdue,
    output logic                                                             o_seu_global
);
  assign o_lane_data = '0;
  assign o_lane_strobe = 1'b0;
  assign o_rpt_valid = 1'b0;
  assign o_rpt_fixed_late = '0;
  assign o_rpt_fixed_missing = '0;
  assign o_rpt_th_overdue = '0;
  assign o_seu_global = 1'b0;
endmodule
