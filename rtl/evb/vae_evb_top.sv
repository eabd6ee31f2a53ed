// Veronica-AE event buffer top level.
module vae_evb_top
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned EVENTS    = 32
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_bx_strobe,
    input  logic                             i_bcr,
    input  logic                             i_l1a,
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
    output logic [         31:0]             o_ro_data,
    output logic                             o_ro_valid,
    output logic                             o_ro_last,
    input  logic                             i_ro_ready,
    output logic                             o_busy,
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
  evb_glob_cfg_t glob_cfg;
  evb_mod_cfg_t [N_MODULES-1:0] mod_cfg;
  evb_thresholds_t [N_MODULES-1:0] threshold;
  logic [N_MODULES-1:0] realign;

  // INPUT AND RING
  evb_row_t [N_MODULES-1:0] row;
  bx_t row_bx;
  logic [N_MODULES-1:0] locked;
  logic [N_MODULES-1:0] crc_err;
  logic [N_MODULES-1:0] lock_loss;
  logic [N_MODULES-1:0] input_seu;
  logic result_valid;
  evb_copy_t result_copy;
  logic result_cut;
  bx_t event_bx;
  logic bx_bad;
  evb_result_t [N_MODULES-1:0] result;
  logic [RING_COUNT_W-1:0] ring_corr;
  logic [RING_COUNT_W-1:0] ring_uncorr;
  logic [N_MODULES-1:0] bx_mismatch;
  logic relock_cut;
  logic ring_seu;

  // TRIGGER
  logic [START_W-1:0] start_count;
  logic copy_start;
  evb_copy_t copy;
  logic head_valid;
  logic head_copied;
  logic [EVB_SLOT_W-1:0] head_slot;
  logic [LENGTH_W-1:0] head_length;
  logic head_free;
  logic [OCCUPANCY_W-1:0] occupancy;
  logic [EVENT_W-1:0] event_count;
  logic l1a_event;
  logic miss_event;
  logic l1a_err_event;
  logic trigger_seu;

  // COPY AND STORE
  logic st_we;
  logic [EVB_SLOT_W-1:0] st_wslot;
  logic [STORE_ROW_W-1:0] st_wrow;
  logic [STORE_MACROS-1:0][WORD_W-1:0] st_wdata;
  logic done;
  logic [EVB_SLOT_W-1:0] done_slot;
  logic [LENGTH_W-1:0] done_length;
  logic pack_seu;
  logic st_re;
  logic [EVB_SLOT_W-1:0] st_rslot;
  logic [STORE_ROW_W-1:0] st_rrow;
  logic [STORE_MACROS-1:0][WORD_W-1:0] st_rdata;
  logic [STORE_MACROS-1:0] st_rsbe;
  logic [STORE_MACROS-1:0] st_rdbe;
  logic [STORE_COUNT_W-1:0] store_corr;
  logic [STORE_COUNT_W-1:0] store_uncorr;
  logic readout_seu;

  logic glob_seu;

  assign glob_seu = port_seu | timer_seu | ring_seu | trigger_seu | pack_seu | readout_seu;

  // CROSSING TIMER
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
      .i_bcr_delay (glob_cfg.bcr_delay),
      .o_run       (run),
      .o_phase     (phase),
      .o_crossing  (crossing),
      .o_bx        (bx),
      .o_flush     (flush),
      .o_strobe_err(strobe_err),
      .o_seu       (timer_seu)
  );

  // LINKS
  vae_evb_input #(
      .N_MODULES(N_MODULES)
  ) u_input (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_run         (run),
      .i_phase       (phase),
      .i_bx          (bx),
      .i_mod_valid   (i_mod_valid),
      .i_mod_data    (i_mod_data),
      .i_realign     (realign),
      .i_lock_count  (glob_cfg.lock_count),
      .i_unlock_count(glob_cfg.unlock_count),
      .o_row         (row),
      .o_row_bx      (row_bx),
      .o_locked      (locked),
      .o_crc_err     (crc_err),
      .o_lock_loss   (lock_loss),
      .o_seu         (input_seu)
  );

  // LATENCY RING
  vae_evb_ring #(
      .N_MODULES(N_MODULES)
  ) u_ring (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_run         (run),
      .i_phase       (phase),
      .i_crossing    (crossing),
      .i_flush       (flush),
      .i_start_count (start_count),
      .i_row         (row),
      .i_row_bx      (row_bx),
      .i_copy_start  (copy_start),
      .i_copy        (copy),
      .i_mod_cfg     (mod_cfg),
      .o_result_valid(result_valid),
      .o_result_copy (result_copy),
      .o_result_cut  (result_cut),
      .o_event_bx    (event_bx),
      .o_bx_bad      (bx_bad),
      .o_result      (result),
      .o_ring_corr   (ring_corr),
      .o_ring_uncorr (ring_uncorr),
      .o_bx_mismatch (bx_mismatch),
      .o_relock_cut  (relock_cut),
      .o_seu         (ring_seu)
  );

  // TRIGGER
  vae_evb_trigger #(
      .EVENTS(EVENTS)
  ) u_trigger (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_l1a        (i_l1a),
      .i_run        (run),
      .i_phase      (phase),
      .i_crossing   (crossing),
      .i_l1_latency (glob_cfg.l1_latency),
      .i_busy_level (glob_cfg.busy_level),
      .o_start_count(start_count),
      .o_copy_start (copy_start),
      .o_copy       (copy),
      .i_done       (done),
      .i_done_slot  (done_slot),
      .i_done_length(done_length),
      .o_head_valid (head_valid),
      .o_head_copied(head_copied),
      .o_head_slot  (head_slot),
      .o_head_length(head_length),
      .i_head_free  (head_free),
      .o_occupancy  (occupancy),
      .o_busy       (o_busy),
      .o_event_count(event_count),
      .o_l1a        (l1a_event),
      .o_miss       (miss_event),
      .o_l1a_err    (l1a_err_event),
      .o_seu        (trigger_seu)
  );

  // COPY
  vae_evb_pack #(
      .N_MODULES(N_MODULES)
  ) u_pack (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_copy_start  (copy_start),
      .i_mod_cfg     (mod_cfg),
      .i_threshold   (threshold),
      .i_result_valid(result_valid),
      .i_result_copy (result_copy),
      .i_result_cut  (result_cut),
      .i_event_bx    (event_bx),
      .i_bx_bad      (bx_bad),
      .i_result      (result),
      .o_st_we       (st_we),
      .o_st_slot     (st_wslot),
      .o_st_row      (st_wrow),
      .o_st_data     (st_wdata),
      .o_done        (done),
      .o_done_slot   (done_slot),
      .o_done_length (done_length),
      .o_seu         (pack_seu)
  );

  // EVENT STORE
  vae_evb_store #(
      .EVENTS(EVENTS)
  ) u_store (
      .i_clk  (i_clk),
      .i_we   (st_we),
      .i_wslot(st_wslot),
      .i_wrow (st_wrow),
      .i_wdata(st_wdata),
      .i_re   (st_re),
      .i_rslot(st_rslot),
      .i_rrow (st_rrow),
      .o_rdata(st_rdata),
      .o_rsbe (st_rsbe),
      .o_rdbe (st_rdbe)
  );

  // READOUT
  vae_evb_readout #(
      .EVENTS(EVENTS)
  ) u_readout (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_head_valid  (head_valid),
      .i_head_copied (head_copied),
      .i_head_slot   (head_slot),
      .i_head_length (head_length),
      .o_head_free   (head_free),
      .i_store_write (st_we),
      .o_re          (st_re),
      .o_rslot       (st_rslot),
      .o_rrow        (st_rrow),
      .i_rdata       (st_rdata),
      .i_rsbe        (st_rsbe),
      .i_rdbe        (st_rdbe),
      .o_ro_data     (o_ro_data),
      .o_ro_valid    (o_ro_valid),
      .o_ro_last     (o_ro_last),
      .i_ro_ready    (i_ro_ready),
      .o_store_corr  (store_corr),
      .o_store_uncorr(store_uncorr),
      .o_seu         (readout_seu)
  );

  // REGISTERS
  vae_evb_cfg #(
      .N_MODULES(N_MODULES),
      .EVENTS   (EVENTS)
  ) u_cfg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .i_run         (run),
      .i_phase       (phase),
      .o_glob_cfg    (glob_cfg),
      .o_mod_cfg     (mod_cfg),
      .o_threshold   (threshold),
      .o_realign     (realign),
      .i_locked      (locked),
      .i_occupancy   (occupancy),
      .i_busy        (o_busy),
      .i_event_count (event_count),
      .i_strobe_err  (strobe_err),
      .i_l1a         (l1a_event),
      .i_miss        (miss_event),
      .i_l1a_err     (l1a_err_event),
      .i_ring_corr   (ring_corr),
      .i_ring_uncorr (ring_uncorr),
      .i_store_corr  (store_corr),
      .i_store_uncorr(store_uncorr),
      .i_relock_cut  (relock_cut),
      .i_bx_mismatch (bx_mismatch),
      .i_crc_err     (crc_err),
      .i_lock_loss   (lock_loss),
      .i_mod_seu     (input_seu),
      .i_glob_seu    (glob_seu),
      .o_irq         (o_irq)
  );

  // ASSERTIONS
  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ro_valid && !i_ro_ready |=> o_ro_valid && $stable(
      o_ro_data
  ) && $stable(
      o_ro_last
  ));
  a_reset_outputs :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_busy && !o_ro_valid);

endmodule
