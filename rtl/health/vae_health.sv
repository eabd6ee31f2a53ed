// Error counters, latency watchdog and interrupt.
module vae_health
  import vae_pkg::*;
#(
  parameter int unsigned N_MODULES = 3
) (
  input  logic                                                 i_clk,
  input  logic                                                 i_rst_n,
  // per-module events
  input  logic      [N_MODULES-1:0]                            i_seu,
  input  logic      [N_MODULES-1:0]                            i_crc_err,
  input  logic      [N_MODULES-1:0][DESC_W:0]                  i_trunc,
  input  logic      [N_MODULES-1:0]                            i_bx_mismatch,
  input  logic      [N_MODULES-1:0]                            i_lock_loss,
  input  logic      [N_MODULES-1:0]                            i_misaligned,
  // global events
  input  logic                                                 i_seu_global,
  input  tag_t                                                 i_rec_tag,
  input  werr_t                                                i_rec_werr,
  input  logic                                                 i_scrub_fix,
  input  logic                                                 i_scrub_pass,
  input  logic                                                 i_scrub_dbe,
  input  logic                                                 i_strobe_err,
  input  logic                                                 i_swap_refused,
  input  logic      [          2:0]                            i_fixed_discard,
  // watchdog report from the formatter
  input  logic                                                 i_rpt_valid,
  input  logic      [N_MODULES-1:0]                            i_rpt_fixed_late,
  input  logic      [N_MODULES-1:0]                            i_rpt_fixed_missing,
  input  logic      [N_MODULES-1:0]                            i_rpt_th_overdue,
  // register access
  input  logic                                                 i_clear,
  input  logic      [         31:0]                            i_irq_w1c,
  input  logic      [         31:0]                            i_irq_enable,
  output logic      [N_MODULES-1:0][MOD_COUNTERS-1:0][CTR_W-1:0] o_mod_counters,
  output logic      [GLOB_COUNTERS-1:0][CTR_W-1:0]             o_glob_counters,
  output logic      [         31:0]                            o_irq_status,
  output logic                                                 o_irq,
  output logic                                                 o_seu_global
);
endmodule
