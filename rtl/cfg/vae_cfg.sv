// APB register file, triplicated settings, SECDED weight banks, scrubber and swap control.
module vae_cfg
  import vae_pkg::*;
#(
  parameter int unsigned N_MODULES = 3,
  parameter int unsigned N_LANES   = 7
) (
  input  logic                                                 i_clk,
  input  logic                                                 i_rst_n,
  // APB
  input  logic                                                 i_psel,
  input  logic                                                 i_penable,
  input  logic                                                 i_pwrite,
  input  logic        [             11:0]                      i_paddr,
  input  logic        [             31:0]                      i_pwdata,
  output logic        [             31:0]                      o_prdata,
  output logic                                                 o_pready,
  output logic                                                 o_pslverr,
  // timer
  input  logic                                                 i_run,
  input  logic        [          PHASE_W-1:0]                  i_phase,
  input  crossing_t                                            i_crossing,
  // input-active settings
  output mod_cfg_t    [        N_MODULES-1:0]                  o_mod_cfg,
  output logic        [        N_MODULES-1:0][CELLS-1:0][CAL_W-1:0] o_cal,
  output glob_cfg_t                                            o_glob,
  output logic                                                 o_bank,
  // output-active settings
  output out_cfg_t    [        N_MODULES-1:0]                  o_out_cfg,
  output logic        [            LAT_W-1:0]                  o_out_latency,
  // commands
  output logic        [        N_MODULES-1:0]                  o_realign,
  output logic                                                 o_clear,
  output logic        [             31:0]                      o_irq_w1c,
  output logic        [             31:0]                      o_irq_enable,
  // weights
  output conv_wt_t    [                  1:0]                  o_conv_wt,
  output werr_t       [                  1:0]                  o_conv_err,
  input  logic                                                 i_dense_req,
  input  logic                                                 i_dense_req_bank,
  input  logic        [                  1:0]                  i_dense_req_slice,
  output logic        [DENSE_SLICE_WEIGHTS-1:0][WEIGHT_W-1:0]  o_dense_slice,
  output werr_t                                                o_dense_slice_err,
  output dense_bias_t [                  1:0]                  o_dense_bias,
  output werr_t       [                  1:0]                  o_dense_bias_err,
  // status and counters for read-back
  input  logic        [        N_MODULES-1:0]                  i_locked,
  input  logic        [        N_MODULES-1:0]                  i_masked,
  input  logic        [        N_MODULES-1:0]                  i_misaligned,
  input  logic        [        N_MODULES-1:0][MOD_COUNTERS-1:0][CTR_W-1:0] i_mod_counters,
  input  logic        [     GLOB_COUNTERS-1:0][CTR_W-1:0]      i_glob_counters,
  input  logic        [             31:0]                      i_irq_status,
  // events
  output logic                                                 o_scrub_fix,
  output logic                                                 o_scrub_pass,
  output logic                                                 o_scrub_dbe,
  output logic                                                 o_swap_refused,
  output logic        [        N_MODULES-1:0]                  o_seu,
  output logic                                                 o_seu_global
);
endmodule
