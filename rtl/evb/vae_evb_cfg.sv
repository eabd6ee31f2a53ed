// APB registers, settings, counters and interrupt of the event buffer.
module vae_evb_cfg
  import vae_pkg::*;
  import vae_evb_pkg::*;
  import vae_evb_cfg_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned EVENTS = 32
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_psel,
    input  logic                                i_penable,
    input  logic                                i_pwrite,
    input  logic            [             11:0] i_paddr,
    input  logic            [       WORD_W-1:0] i_pwdata,
    output logic            [       WORD_W-1:0] o_prdata,
    output logic                                o_pready,
    output logic                                o_pslverr,
    input  logic                                i_run,
    input  logic            [      PHASE_W-1:0] i_phase,
    output evb_glob_cfg_t                       o_glob_cfg,      // active
    output evb_mod_cfg_t    [    N_MODULES-1:0] o_mod_cfg,
    output evb_thresholds_t [    N_MODULES-1:0] o_threshold,
    output logic            [    N_MODULES-1:0] o_realign,
    input  logic            [    N_MODULES-1:0] i_locked,
    input  logic            [  OCCUPANCY_W-1:0] i_occupancy,
    input  logic                                i_busy,
    input  logic            [      EVENT_W-1:0] i_event_count,
    input  logic                                i_strobe_err,
    input  logic                                i_l1a,
    input  logic                                i_miss,
    input  logic                                i_l1a_err,
    input  logic            [ RING_COUNT_W-1:0] i_ring_corr,
    input  logic            [ RING_COUNT_W-1:0] i_ring_uncorr,
    input  logic            [STORE_COUNT_W-1:0] i_store_corr,
    input  logic            [STORE_COUNT_W-1:0] i_store_uncorr,
    input  logic                                i_relock_cut,
    input  logic            [    N_MODULES-1:0] i_bx_mismatch,
    input  logic            [    N_MODULES-1:0] i_crc_err,
    input  logic            [    N_MODULES-1:0] i_lock_loss,
    input  logic            [    N_MODULES-1:0] i_mod_seu,       // aligner upsets
    input  logic                                i_glob_seu,      // upsets outside this unit
    output logic                                o_irq
);

  evb_glob_cfg_t shadow_glob;
  evb_mod_cfg_t [N_MODULES-1:0] shadow_mod;
  evb_thresholds_t [N_MODULES-1:0] shadow_threshold;

  logic apply;
  logic load;
  logic pending;
  logic stall;
  logic write_l1_latency;
  logic write_bcr;
  logic write_link;
  logic write_busy;
  logic [N_MODULES-1:0] write_mode;
  logic [N_MODULES-1:0] write_threshold;
  logic [INDEX_W-1:0] threshold_index;
  logic [WORD_W-1:0] wdata;

  logic clear;
  logic [WORD_W-1:0] irq_w1c;
  logic irq_enable_write;
  logic [WORD_W-1:0] irq_status;
  logic [WORD_W-1:0] irq_enable;
  logic [N_MODULES-1:0][EVB_MOD_COUNTERS-1:0][CTR_W-1:0] mod_counters;
  logic [EVB_GLOB_COUNTERS-1:0][CTR_W-1:0] glob_counters;

  logic apb_seu;
  logic settings_seu;
  logic [N_MODULES-1:0] mod_settings_seu;
  logic [N_MODULES-1:0] mod_seu;
  logic glob_seu;

  // APB COMPLETER
  vae_evb_apb #(
      .N_MODULES(N_MODULES),
      .EVENTS   (EVENTS)
  ) u_apb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .i_pending         (pending),
      .i_stall           (stall),
      .o_apply           (apply),
      .i_shadow_glob     (shadow_glob),
      .i_active_glob     (o_glob_cfg),
      .i_shadow_mod      (shadow_mod),
      .i_active_mod      (o_mod_cfg),
      .i_shadow_threshold(shadow_threshold),
      .i_active_threshold(o_threshold),
      .i_run             (i_run),
      .i_locked          (i_locked),
      .i_occupancy       (i_occupancy),
      .i_busy            (i_busy),
      .i_event_count     (i_event_count),
      .i_mod_counters    (mod_counters),
      .i_glob_counters   (glob_counters),
      .i_irq_status      (irq_status),
      .i_irq_enable      (irq_enable),
      .o_write_l1_latency(write_l1_latency),
      .o_write_bcr       (write_bcr),
      .o_write_link      (write_link),
      .o_write_busy      (write_busy),
      .o_write_mode      (write_mode),
      .o_write_threshold (write_threshold),
      .o_threshold_index (threshold_index),
      .o_wdata           (wdata),
      .o_realign         (o_realign),
      .o_clear           (clear),
      .o_irq_w1c         (irq_w1c),
      .o_irq_enable_write(irq_enable_write),
      .o_mismatch        (apb_seu)
  );

  // GLOBAL SETTINGS AND APPLY
  vae_evb_settings #(
      .EVENTS(EVENTS)
  ) u_settings (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_run             (i_run),
      .i_phase           (i_phase),
      .i_apply           (apply),
      .i_write_l1_latency(write_l1_latency),
      .i_write_bcr       (write_bcr),
      .i_write_link      (write_link),
      .i_write_busy      (write_busy),
      .i_wdata           (wdata),
      .o_shadow          (shadow_glob),
      .o_active          (o_glob_cfg),
      .o_load            (load),
      .o_pending         (pending),
      .o_stall           (stall),
      .o_mismatch        (settings_seu)
  );

  // MODULE SETTINGS
  for (genvar m = 0; m < N_MODULES; m++) begin : g_module
    vae_evb_mod_settings u_mod_settings (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_write_mode      (write_mode[m]),
        .i_write_threshold (write_threshold[m]),
        .i_threshold_index (threshold_index),
        .i_wdata           (wdata),
        .i_load            (load),
        .o_shadow_cfg      (shadow_mod[m]),
        .o_shadow_threshold(shadow_threshold[m]),
        .o_active_cfg      (o_mod_cfg[m]),
        .o_active_threshold(o_threshold[m]),
        .o_mismatch        (mod_settings_seu[m])
    );
  end

  // COUNTERS AND INTERRUPT
  assign mod_seu  = i_mod_seu | mod_settings_seu;
  assign glob_seu = i_glob_seu || apb_seu || settings_seu;

  vae_evb_counters #(
      .N_MODULES(N_MODULES)
  ) u_counters (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_strobe_err      (i_strobe_err),
      .i_l1a             (i_l1a),
      .i_miss            (i_miss),
      .i_l1a_err         (i_l1a_err),
      .i_ring_corr       (i_ring_corr),
      .i_ring_uncorr     (i_ring_uncorr),
      .i_store_corr      (i_store_corr),
      .i_store_uncorr    (i_store_uncorr),
      .i_relock_cut      (i_relock_cut),
      .i_glob_seu        (glob_seu),
      .i_bx_mismatch     (i_bx_mismatch),
      .i_crc_err         (i_crc_err),
      .i_lock_loss       (i_lock_loss),
      .i_mod_seu         (mod_seu),
      .i_clear           (clear),
      .i_irq_w1c         (irq_w1c),
      .i_irq_enable_write(irq_enable_write),
      .i_wdata           (wdata),
      .o_mod_counters    (mod_counters),
      .o_glob_counters   (glob_counters),
      .o_irq_status      (irq_status),
      .o_irq_enable      (irq_enable),
      .o_irq             (o_irq)
  );

  // ASSERTIONS
  a_settings_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (o_glob_cfg != $past(
      o_glob_cfg
  ) || o_mod_cfg != $past(
      o_mod_cfg
  ) || o_threshold != $past(
      o_threshold
  )) |-> !i_run || i_phase == '0);

endmodule
