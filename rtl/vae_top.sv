// Veronica-AE trigger concentrator top level.
module vae_top
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned N_LANES   = 7
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_bx_strobe,
    input  logic                             i_bcr,
    input  logic [N_MODULES-1:0]             i_mod_valid,
    input  logic [N_MODULES-1:0][LINK_W-1:0] i_mod_data,
    input  logic                             i_psel,
    input  logic                             i_penable,
    input  logic                             i_pwrite,
    input  logic [         11:0]             i_paddr,
    input  logic [         31:0]             i_pwdata,
    output logic [         31:0]             o_prdata,
    output logic                             o_pready,
    output logic                             o_pslverr,
    output logic [  N_LANES-1:0][LANE_W-1:0] o_lane_data,
    output logic                             o_lane_strobe,
    output logic                             o_irq
);

  // PORT REGISTERS
  logic strobe_q;
  logic bcr_q;
  logic port_seu;

  // TIMER
  logic run;
  logic [PHASE_W-1:0] phase;
  crossing_t crossing;
  bx_t bx;
  logic flush;
  logic strobe_err;
  logic timer_seu;

  // SETTINGS
  mod_cfg_t [N_MODULES-1:0] mod_cfg;
  logic [N_MODULES-1:0][CELLS-1:0][CAL_W-1:0] cal;
  glob_cfg_t glob;
  logic bank;
  out_cfg_t [N_MODULES-1:0] out_cfg;
  logic [LAT_W-1:0] out_latency;
  logic [N_MODULES-1:0] realign;
  logic clear;
  logic [31:0] irq_w1c;
  logic [31:0] irq_enable;

  // WEIGHTS
  conv_wt_t [1:0] conv_wt;
  werr_t [1:0] conv_err;
  logic dense_req;
  logic dense_req_bank;
  logic [1:0] dense_req_slice;
  logic [DENSE_SLICE_WEIGHTS-1:0][WEIGHT_W-1:0] dense_slice;
  werr_t dense_slice_err;
  dense_bias_t [1:0] dense_bias;
  werr_t [1:0] dense_bias_err;

  // STREAMS
  tag_t cell_tag;
  logic [CELLS_PER_CYCLE-1:0][CELL_W-1:0] cells;
  tag_t act_tag;
  werr_t act_werr;
  logic [CELLS_PER_CYCLE-1:0][CELL_W-1:0] act;
  tag_t rec_tag;
  werr_t rec_werr;
  logic [LATENTS-1:0][LATENT_W-1:0] latents;
  tag_t topn_tag;
  logic [FIXED_WORDS_MAX-1:0][LANE_W-1:0] topn_words;
  tag_t th_tag;
  logic [4:0] th_count;
  entry_t [CELLS_PER_CYCLE-1:0] th_entries;
  logic [SUM_W-1:0] th_sum;

  // STATUS AND EVENTS
  logic [N_MODULES-1:0] locked;
  logic [N_MODULES-1:0] masked;
  logic [N_MODULES-1:0] misaligned;
  logic [N_MODULES-1:0] crc_err;
  logic [N_MODULES-1:0] lock_loss;
  logic [N_MODULES-1:0] bx_mismatch;
  logic [N_MODULES-1:0][DESC_W:0] trunc;
  logic [2:0] fixed_discard;
  logic rpt_valid;
  logic [N_MODULES-1:0] rpt_fixed_late;
  logic [N_MODULES-1:0] rpt_fixed_missing;
  logic [N_MODULES-1:0] rpt_th_overdue;
  logic scrub_fix;
  logic scrub_pass;
  logic scrub_dbe;
  logic swap_refused;
  logic [N_MODULES-1:0][MOD_COUNTERS-1:0][CTR_W-1:0] mod_counters;
  logic [GLOB_COUNTERS-1:0][CTR_W-1:0] glob_counters;
  logic [31:0] irq_status;

  // SEU GROUPS
  logic [N_MODULES-1:0] input_seu;
  logic input_seu_global;
  logic conv_seu;
  logic dense_seu;
  logic select_seu;
  logic [N_MODULES-1:0] sched_seu;
  logic sched_seu_global;
  logic [N_MODULES-1:0] cfg_seu;
  logic cfg_seu_global;
  logic health_seu;
  logic [N_MODULES-1:0] seu_module;
  logic seu_global;

  assign seu_module = input_seu | sched_seu | cfg_seu;
  assign seu_global = timer_seu | input_seu_global | conv_seu | dense_seu | select_seu
      | sched_seu_global | cfg_seu_global | health_seu | port_seu;

  // The timer acts on the sampled strobe and BCR, so no input pin reaches its outputs.
  vae_tmr_reg #(
      .WIDTH(2)
  ) u_port (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       ({i_bx_strobe, i_bcr}),
      .o_q       ({strobe_q, bcr_q}),
      .o_mismatch(port_seu)
  );

  vae_timer u_timer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bx_strobe (strobe_q),
      .i_bcr       (bcr_q),
      .i_bcr_delay (glob.bcr_delay),
      .o_run       (run),
      .o_phase     (phase),
      .o_crossing  (crossing),
      .o_bx        (bx),
      .o_flush     (flush),
      .o_strobe_err(strobe_err),
      .o_seu       (timer_seu)
  );

  vae_input #(
      .N_MODULES(N_MODULES)
  ) u_input (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mod_valid  (i_mod_valid),
      .i_mod_data   (i_mod_data),
      .i_run        (run),
      .i_phase      (phase),
      .i_crossing   (crossing),
      .i_bx         (bx),
      .i_flush      (flush),
      .i_mod_cfg    (mod_cfg),
      .i_cal        (cal),
      .i_glob       (glob),
      .i_bank       (bank),
      .i_realign    (realign),
      .o_tag        (cell_tag),
      .o_cells      (cells),
      .o_locked     (locked),
      .o_masked     (masked),
      .o_misaligned (misaligned),
      .o_crc_err    (crc_err),
      .o_lock_loss  (lock_loss),
      .o_bx_mismatch(bx_mismatch),
      .o_seu        (input_seu),
      .o_seu_global (input_seu_global)
  );

  vae_conv u_conv (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (flush),
      .i_tag       (cell_tag),
      .i_cells     (cells),
      .i_wt        (conv_wt),
      .i_wt_err    (conv_err),
      .o_tag       (act_tag),
      .o_werr      (act_werr),
      .o_act       (act),
      .o_seu_global(conv_seu)
  );

  vae_dense u_dense (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (flush),
      .i_tag         (act_tag),
      .i_werr        (act_werr),
      .i_act         (act),
      .o_wt_req      (dense_req),
      .o_wt_req_bank (dense_req_bank),
      .o_wt_req_slice(dense_req_slice),
      .i_wt_slice    (dense_slice),
      .i_wt_slice_err(dense_slice_err),
      .i_bias        (dense_bias),
      .i_bias_err    (dense_bias_err),
      .o_rec_tag     (rec_tag),
      .o_rec_werr    (rec_werr),
      .o_latents     (latents),
      .o_seu_global  (dense_seu)
  );

  vae_select u_select (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (flush),
      .i_tag       (cell_tag),
      .i_cells     (cells),
      .o_topn_tag  (topn_tag),
      .o_topn_words(topn_words),
      .o_th_tag    (th_tag),
      .o_th_count  (th_count),
      .o_th_entries(th_entries),
      .o_th_sum    (th_sum),
      .o_seu_global(select_seu)
  );

  vae_sched #(
      .N_MODULES(N_MODULES),
      .N_LANES  (N_LANES)
  ) u_sched (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (run),
      .i_phase            (phase),
      .i_crossing         (crossing),
      .i_flush            (flush),
      .i_out_cfg          (out_cfg),
      .i_out_latency      (out_latency),
      .i_enc_tag          (rec_tag),
      .i_enc_werr         (rec_werr),
      .i_latents          (latents),
      .i_topn_tag         (topn_tag),
      .i_topn_words       (topn_words),
      .i_th_tag           (th_tag),
      .i_th_count         (th_count),
      .i_th_entries       (th_entries),
      .i_th_sum           (th_sum),
      .o_lane_data        (o_lane_data),
      .o_lane_strobe      (o_lane_strobe),
      .o_trunc            (trunc),
      .o_fixed_discard    (fixed_discard),
      .o_rpt_valid        (rpt_valid),
      .o_rpt_fixed_late   (rpt_fixed_late),
      .o_rpt_fixed_missing(rpt_fixed_missing),
      .o_rpt_th_overdue   (rpt_th_overdue),
      .o_seu              (sched_seu),
      .o_seu_global       (sched_seu_global)
  );

  vae_cfg #(
      .N_MODULES(N_MODULES),
      .N_LANES  (N_LANES)
  ) u_cfg (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .i_run            (run),
      .i_phase          (phase),
      .i_crossing       (crossing),
      .o_mod_cfg        (mod_cfg),
      .o_cal            (cal),
      .o_glob           (glob),
      .o_bank           (bank),
      .o_out_cfg        (out_cfg),
      .o_out_latency    (out_latency),
      .o_realign        (realign),
      .o_clear          (clear),
      .o_irq_w1c        (irq_w1c),
      .o_irq_enable     (irq_enable),
      .o_conv_wt        (conv_wt),
      .o_conv_err       (conv_err),
      .i_dense_req      (dense_req),
      .i_dense_req_bank (dense_req_bank),
      .i_dense_req_slice(dense_req_slice),
      .o_dense_slice    (dense_slice),
      .o_dense_slice_err(dense_slice_err),
      .o_dense_bias     (dense_bias),
      .o_dense_bias_err (dense_bias_err),
      .i_locked         (locked),
      .i_masked         (masked),
      .i_misaligned     (misaligned),
      .i_mod_counters   (mod_counters),
      .i_glob_counters  (glob_counters),
      .i_irq_status     (irq_status),
      .o_scrub_fix      (scrub_fix),
      .o_scrub_pass     (scrub_pass),
      .o_scrub_dbe      (scrub_dbe),
      .o_swap_refused   (swap_refused),
      .o_seu            (cfg_seu),
      .o_seu_global     (cfg_seu_global)
  );

  vae_health #(
      .N_MODULES(N_MODULES)
  ) u_health (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_seu              (seu_module),
      .i_crc_err          (crc_err),
      .i_trunc            (trunc),
      .i_bx_mismatch      (bx_mismatch),
      .i_lock_loss        (lock_loss),
      .i_misaligned       (misaligned),
      .i_seu_global       (seu_global),
      .i_rec_tag          (rec_tag),
      .i_rec_werr         (rec_werr),
      .i_scrub_fix        (scrub_fix),
      .i_scrub_pass       (scrub_pass),
      .i_scrub_dbe        (scrub_dbe),
      .i_strobe_err       (strobe_err),
      .i_swap_refused     (swap_refused),
      .i_fixed_discard    (fixed_discard),
      .i_rpt_valid        (rpt_valid),
      .i_rpt_fixed_late   (rpt_fixed_late),
      .i_rpt_fixed_missing(rpt_fixed_missing),
      .i_rpt_th_overdue   (rpt_th_overdue),
      .i_clear            (clear),
      .i_irq_w1c          (irq_w1c),
      .i_irq_enable       (irq_enable),
      .o_mod_counters     (mod_counters),
      .o_glob_counters    (glob_counters),
      .o_irq_status       (irq_status),
      .o_irq              (o_irq),
      .o_seu_global       (health_seu)
  );

endmodule
