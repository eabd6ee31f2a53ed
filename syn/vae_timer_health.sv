// Timer and health counters side by side, as one block for layout.
module vae_timer_health
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    // timer
    input  logic                                                       i_bx_strobe,
    input  logic                                                       i_bcr,
    input  logic      [      COUNT_W-1:0]                              i_bcr_delay,
    output logic                                                       o_run,
    output logic      [      PHASE_W-1:0]                              o_phase,
    output crossing_t                                                  o_crossing,
    output bx_t                                                        o_bx,
    output logic                                                       o_flush,
    output logic                                                       o_strobe_err,
    output logic                                                       o_seu,
    // health
    input  logic      [    N_MODULES-1:0]                              i_seu,
    input  logic      [    N_MODULES-1:0]                              i_crc_err,
    input  logic      [    N_MODULES-1:0][        DESC_W:0]            i_trunc,
    input  logic      [    N_MODULES-1:0]                              i_bx_mismatch,
    input  logic      [    N_MODULES-1:0]                              i_lock_loss,
    input  logic      [    N_MODULES-1:0]                              i_misaligned,
    input  logic                                                       i_seu_global,
    input  tag_t                                                       i_rec_tag,
    input  werr_t                                                      i_rec_werr,
    input  logic                                                       i_scrub_fix,
    input  logic                                                       i_scrub_pass,
    input  logic                                                       i_scrub_dbe,
    input  logic                                                       i_swap_refused,
    input  logic      [              2:0]                              i_fixed_discard,
    input  logic                                                       i_rpt_valid,
    input  logic      [    N_MODULES-1:0]                              i_rpt_fixed_late,
    input  logic      [    N_MODULES-1:0]                              i_rpt_fixed_missing,
    input  logic      [    N_MODULES-1:0]                              i_rpt_th_overdue,
    input  logic                                                       i_clear,
    input  logic      [             31:0]                              i_irq_w1c,
    input  logic      [             31:0]                              i_irq_enable,
    output logic      [    N_MODULES-1:0][MOD_COUNTERS-1:0][CTR_W-1:0] o_mod_counters,
    output logic      [GLOB_COUNTERS-1:0][       CTR_W-1:0]            o_glob_counters,
    output logic      [             31:0]                              o_irq_status,
    output logic                                                       o_irq,
    output logic                                                       o_seu_global
);

  // The health block counts strobe errors from its own timer, as in vae_top.
  vae_timer u_timer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bx_strobe (i_bx_strobe),
      .i_bcr       (i_bcr),
      .i_bcr_delay (i_bcr_delay),
      .o_run       (o_run),
      .o_phase     (o_phase),
      .o_crossing  (o_crossing),
      .o_bx        (o_bx),
      .o_flush     (o_flush),
      .o_strobe_err(o_strobe_err),
      .o_seu       (o_seu)
  );

  vae_health #(
      .N_MODULES(N_MODULES)
  ) u_health (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_seu              (i_seu),
      .i_crc_err          (i_crc_err),
      .i_trunc            (i_trunc),
      .i_bx_mismatch      (i_bx_mismatch),
      .i_lock_loss        (i_lock_loss),
      .i_misaligned       (i_misaligned),
      .i_seu_global       (i_seu_global),
      .i_rec_tag          (i_rec_tag),
      .i_rec_werr         (i_rec_werr),
      .i_scrub_fix        (i_scrub_fix),
      .i_scrub_pass       (i_scrub_pass),
      .i_scrub_dbe        (i_scrub_dbe),
      .i_strobe_err       (o_strobe_err),
      .i_swap_refused     (i_swap_refused),
      .i_fixed_discard    (i_fixed_discard),
      .i_rpt_valid        (i_rpt_valid),
      .i_rpt_fixed_late   (i_rpt_fixed_late),
      .i_rpt_fixed_missing(i_rpt_fixed_missing),
      .i_rpt_th_overdue   (i_rpt_th_overdue),
      .i_clear            (i_clear),
      .i_irq_w1c          (i_irq_w1c),
      .i_irq_enable       (i_irq_enable),
      .o_mod_counters     (o_mod_counters),
      .o_glob_counters    (o_glob_counters),
      .o_irq_status       (o_irq_status),
      .o_irq              (o_irq),
      .o_seu_global       (o_seu_global)
  );

endmodule
