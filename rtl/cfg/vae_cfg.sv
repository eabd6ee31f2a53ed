// APB register file, triplicated settings, SECDED weight banks, scrubber and swap control.
module vae_cfg
  import vae_pkg::*;
  import vae_cfg_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned N_LANES   = 7
) (
    input  logic                                                               i_clk,
    input  logic                                                               i_rst_n,
    // APB
    input  logic                                                               i_psel,
    input  logic                                                               i_penable,
    input  logic                                                               i_pwrite,
    input  logic        [                   11:0]                              i_paddr,
    input  logic        [                   31:0]                              i_pwdata,
    output logic        [                   31:0]                              o_prdata,
    output logic                                                               o_pready,
    output logic                                                               o_pslverr,
    // timer
    input  logic                                                               i_run,
    input  logic        [            PHASE_W-1:0]                              i_phase,
    // Swaps count boundaries, so the crossing number is not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  crossing_t                                                          i_crossing,
    /* verilator lint_on UNUSEDSIGNAL */
    // input-active settings
    output mod_cfg_t    [          N_MODULES-1:0]                              o_mod_cfg,
    output logic        [          N_MODULES-1:0][       CELLS-1:0][CAL_W-1:0] o_cal,
    output glob_cfg_t                                                          o_glob,
    output logic                                                               o_bank,
    // output-active settings
    output out_cfg_t    [          N_MODULES-1:0]                              o_out_cfg,
    output logic        [              LAT_W-1:0]                              o_out_latency,
    // commands
    output logic        [          N_MODULES-1:0]                              o_realign,
    output logic                                                               o_clear,
    output logic        [                   31:0]                              o_irq_w1c,
    output logic        [                   31:0]                              o_irq_enable,
    // weights
    output conv_wt_t    [                    1:0]                              o_conv_wt,
    output werr_t       [                    1:0]                              o_conv_err,
    input  logic                                                               i_dense_req,
    input  logic                                                               i_dense_req_bank,
    input  logic        [                    1:0]                              i_dense_req_slice,
    output logic        [DENSE_SLICE_WEIGHTS-1:0][    WEIGHT_W-1:0]            o_dense_slice,
    output werr_t                                                              o_dense_slice_err,
    output dense_bias_t [                    1:0]                              o_dense_bias,
    output werr_t       [                    1:0]                              o_dense_bias_err,
    // status and counters for read-back
    input  logic        [          N_MODULES-1:0]                              i_locked,
    input  logic        [          N_MODULES-1:0]                              i_masked,
    input  logic        [          N_MODULES-1:0]                              i_misaligned,
    input  logic        [          N_MODULES-1:0][MOD_COUNTERS-1:0][CTR_W-1:0] i_mod_counters,
    input  logic        [      GLOB_COUNTERS-1:0][       CTR_W-1:0]            i_glob_counters,
    input  logic        [                   31:0]                              i_irq_status,
    // events
    output logic                                                               o_scrub_fix,
    output logic                                                               o_scrub_pass,
    output logic                                                               o_scrub_dbe,
    output logic                                                               o_swap_refused,
    output logic        [          N_MODULES-1:0]                              o_seu,
    output logic                                                               o_seu_global

);

  glob_cfg_t shadow_glob;
  glob_cfg_t active_glob_r;
  logic [LAT_W-1:0] out_latency_r;

  mod_cfg_t [N_MODULES-1:0] shadow_cfg;
  quota_t [N_MODULES-1:0] shadow_quota;
  logic [N_MODULES-1:0][CELLS-1:0][CAL_W-1:0] shadow_cal;

  logic [N_MODULES-1:0] write_mode;
  logic [N_MODULES-1:0] write_quota;
  logic [N_MODULES-1:0] write_cal;
  logic [CAL_WORD_W-1:0] cal_word;
  logic write_latency;
  logic write_bcr;
  logic write_link;
  logic [31:0] wdata;

  logic swap_write;
  logic [1:0] swap_cmd;
  logic load_active;
  logic load_out;
  logic pending;
  logic busy;
  logic last_refused;
  reason_e reason;
  logic settings_stall;
  logic bank_stall;

  logic setup;
  logic setup_bank;
  logic [BANK_ADDR_W-1:0] setup_word;
  logic bank_write;
  logic bank_write_bank;
  logic [BANK_ADDR_W-1:0] bank_write_word;
  logic [WORD_W-1:0] bank_read_data;
  logic werr_clear;
  werr_info_t werr_info;

  logic apb_seu;
  logic swap_seu;
  logic wbank_seu;
  logic [4:0] glob_seu;

  // APB SLAVE
  vae_apb #(
      .N_MODULES(N_MODULES),
      .N_LANES  (N_LANES)
  ) u_apb (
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
      .i_pending        (pending),
      .i_busy           (busy),
      .i_bank           (o_bank),
      .i_last_refused   (last_refused),
      .i_reason         (reason),
      .i_settings_stall (settings_stall),
      .i_bank_stall     (bank_stall),
      .o_swap_write     (swap_write),
      .o_swap_cmd       (swap_cmd),
      .i_shadow_cfg     (shadow_cfg),
      .i_shadow_quota   (shadow_quota),
      .i_shadow_cal     (shadow_cal),
      .i_active_cfg     (o_mod_cfg),
      .i_active_cal     (o_cal),
      .i_out_cfg        (o_out_cfg),
      .i_shadow_glob    (shadow_glob),
      .i_active_glob    (o_glob),
      .i_out_latency    (o_out_latency),
      .o_write_mode     (write_mode),
      .o_write_quota    (write_quota),
      .o_write_cal      (write_cal),
      .o_cal_word       (cal_word),
      .o_write_latency  (write_latency),
      .o_write_bcr      (write_bcr),
      .o_write_link     (write_link),
      .o_wdata          (wdata),
      .o_setup          (setup),
      .o_setup_bank     (setup_bank),
      .o_setup_word     (setup_word),
      .o_bank_write     (bank_write),
      .o_bank_write_bank(bank_write_bank),
      .o_bank_write_word(bank_write_word),
      .i_bank_read_data (bank_read_data),
      .i_run            (i_run),
      .i_locked         (i_locked),
      .i_masked         (i_masked),
      .i_misaligned     (i_misaligned),
      .i_mod_counters   (i_mod_counters),
      .i_glob_counters  (i_glob_counters),
      .i_irq_status     (i_irq_status),
      .i_werr_info      (werr_info),
      .o_realign        (o_realign),
      .o_clear          (o_clear),
      .o_irq_w1c        (o_irq_w1c),
      .o_irq_enable     (o_irq_enable),
      .o_werr_clear     (werr_clear),
      .o_mismatch       (apb_seu)
  );

  // SWAP CONTROL
  vae_swap #(
      .N_MODULES(N_MODULES),
      .N_LANES  (N_LANES)
  ) u_swap (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run           (i_run),
      .i_phase         (i_phase),
      .i_cmd_write     (swap_write),
      .i_cmd           (swap_cmd),
      .i_shadow_cfg    (shadow_cfg),
      .i_shadow_quota  (shadow_quota),
      .i_shadow_latency(shadow_glob.latency),
      .i_active_latency(active_glob_r.latency),
      .o_load_active   (load_active),
      .o_load_out      (load_out),
      .o_bank          (o_bank),
      .o_refused       (o_swap_refused),
      .o_pending       (pending),
      .o_busy          (busy),
      .o_last_refused  (last_refused),
      .o_reason        (reason),
      .o_settings_stall(settings_stall),
      .o_bank_stall    (bank_stall),
      .o_mismatch      (swap_seu)
  );

  // MODULE SETTINGS
  for (genvar m = 0; m < N_MODULES; m++) begin : g_module
    vae_mod_settings #(
        .MODULE_INDEX(m),
        .N_LANES     (N_LANES)
    ) u_settings (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_write_mode  (write_mode[m]),
        .i_write_quota (write_quota[m]),
        .i_write_cal   (write_cal[m]),
        .i_cal_word    (cal_word),
        .i_wdata       (wdata),
        .i_load_active (load_active),
        .i_load_out    (load_out),
        .o_shadow_cfg  (shadow_cfg[m]),
        .o_shadow_quota(shadow_quota[m]),
        .o_shadow_cal  (shadow_cal[m]),
        .o_active_cfg  (o_mod_cfg[m]),
        .o_active_cal  (o_cal[m]),
        .o_out_cfg     (o_out_cfg[m]),
        .o_mismatch    (o_seu[m])
    );
  end

  // GLOBAL SETTINGS
  vae_tmr_reg #(
      .WIDTH      (LAT_W),
      .RESET_VALUE(GLOB_RESET.latency)
  ) u_shadow_latency (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (write_latency),
      .i_d       (wdata[LAT_W-1:0]),
      .o_q       (shadow_glob.latency),
      .o_mismatch(glob_seu[0])
  );

  vae_tmr_reg #(
      .WIDTH      (COUNT_W),
      .RESET_VALUE(GLOB_RESET.bcr_delay)
  ) u_shadow_bcr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (write_bcr),
      .i_d       (wdata[COUNT_W-1:0]),
      .o_q       (shadow_glob.bcr_delay),
      .o_mismatch(glob_seu[1])
  );

  vae_tmr_reg #(
      .WIDTH      (3 * COUNT_W),
      .RESET_VALUE({GLOB_RESET.lock_count, GLOB_RESET.unlock_count, GLOB_RESET.mismatch_count})
  ) u_shadow_link (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (write_link),
      .i_d       ({wdata[3:0], wdata[7:4], wdata[11:8]}),
      .o_q       ({shadow_glob.lock_count, shadow_glob.unlock_count, shadow_glob.mismatch_count}),
      .o_mismatch(glob_seu[2])
  );

  vae_tmr_reg #(
      .WIDTH      ($bits(glob_cfg_t)),
      .RESET_VALUE(GLOB_RESET)
  ) u_active_glob (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (load_active),
      .i_d       (shadow_glob),
      .o_q       (active_glob_r),
      .o_mismatch(glob_seu[3])
  );

  vae_tmr_reg #(
      .WIDTH      (LAT_W),
      .RESET_VALUE(GLOB_RESET.latency)
  ) u_out_latency (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (load_out),
      .i_d       (active_glob_r.latency),
      .o_q       (out_latency_r),
      .o_mismatch(glob_seu[4])
  );

  // New values show in the switch cycle itself.
  assign o_glob = load_active ? shadow_glob : active_glob_r;
  assign o_out_latency = load_out ? active_glob_r.latency : out_latency_r;

  // WEIGHT BANKS
  vae_wbank u_wbank (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_setup          (setup),
      .i_setup_bank     (setup_bank),
      .i_setup_word     (setup_word),
      .i_setup_wdata    (i_pwdata),
      .i_write          (bank_write),
      .i_write_bank     (bank_write_bank),
      .i_write_word     (bank_write_word),
      .o_read_data      (bank_read_data),
      .o_conv_wt        (o_conv_wt),
      .o_conv_err       (o_conv_err),
      .i_dense_req      (i_dense_req),
      .i_dense_req_bank (i_dense_req_bank),
      .i_dense_req_slice(i_dense_req_slice),
      .o_dense_slice    (o_dense_slice),
      .o_dense_slice_err(o_dense_slice_err),
      .o_dense_bias     (o_dense_bias),
      .o_dense_bias_err (o_dense_bias_err),
      .i_werr_clear     (werr_clear),
      .o_werr_info      (werr_info),
      .o_scrub_fix      (o_scrub_fix),
      .o_scrub_pass     (o_scrub_pass),
      .o_scrub_dbe      (o_scrub_dbe),
      .o_mismatch       (wbank_seu)
  );

  assign o_seu_global = apb_seu || swap_seu || wbank_seu || |glob_seu;

  // ASSERTIONS
  // Concurrent twins of the bank swap proof. A stopped timer makes every cycle a boundary.
  a_bank_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_bank != $past(
      o_bank
  ) |-> !i_run || i_phase == '0);
  a_mod_cfg_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_mod_cfg != $past(
      o_mod_cfg
  ) |-> !i_run || i_phase == '0);
  a_cal_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_cal != $past(
      o_cal
  ) |-> !i_run || i_phase == '0);
  a_glob_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_glob != $past(
      o_glob
  ) |-> !i_run || i_phase == '0);
  a_out_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (o_out_cfg != $past(
      o_out_cfg
  ) || o_out_latency != $past(
      o_out_latency
  )) |-> !i_run || i_phase == '0);
  // The first reset cycle may still complete an access, so PREADY is checked from the second.
  // A sequence rather than $past keeps the check off the first simulated edge.
  a_pready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_pready);

endmodule
