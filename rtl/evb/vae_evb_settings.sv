// Global shadow and active settings of the event buffer with the apply control.
module vae_evb_settings
  import vae_pkg::*;
  import vae_evb_pkg::*;
  import vae_evb_cfg_pkg::*;
#(
    parameter int unsigned EVENTS = 32
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // timer
    input  logic                        i_run,
    input  logic          [PHASE_W-1:0] i_phase,
    // register writes
    input  logic                        i_apply,
    input  logic                        i_write_l1_latency,
    input  logic                        i_write_bcr,
    input  logic                        i_write_link,
    input  logic                        i_write_busy,
    // Only the field bits of a written word are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [ WORD_W-1:0] i_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    // copies
    output evb_glob_cfg_t               o_shadow,
    output evb_glob_cfg_t               o_active,
    output logic                        o_load,
    output logic                        o_pending,
    output logic                        o_stall,
    output logic                        o_mismatch
);

  localparam evb_glob_cfg_t GLOB_RESET = glob_cfg_reset(BUSY_W'(EVENTS));

  evb_glob_cfg_t active_r;
  logic load;
  logic [5:0] mismatch;

  // APPLY CONTROL
  // Every cycle of a stopped timer counts as a boundary, and a relock boundary shows as phase 0.
  vae_apply_control #(
      .LEAD(APPLY_LEAD)
  ) u_apply (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_boundary(!i_run || i_phase == '0),
      .i_apply   (i_apply),
      .o_load    (load),
      .o_pending (o_pending),
      .o_stall   (o_stall),
      .o_mismatch(mismatch[0])
  );

  // SHADOW COPIES
  vae_tmr_reg #(
      .WIDTH      (L1_LAT_W),
      .RESET_VALUE(GLOB_RESET.l1_latency)
  ) u_shadow_l1_latency (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_write_l1_latency),
      .i_d       (i_wdata[L1_LAT_W-1:0]),
      .o_q       (o_shadow.l1_latency),
      .o_mismatch(mismatch[1])
  );

  vae_tmr_reg #(
      .WIDTH      (COUNT_W),
      .RESET_VALUE(GLOB_RESET.bcr_delay)
  ) u_shadow_bcr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_write_bcr),
      .i_d       (i_wdata[COUNT_W-1:0]),
      .o_q       (o_shadow.bcr_delay),
      .o_mismatch(mismatch[2])
  );

  vae_tmr_reg #(
      .WIDTH      (2 * COUNT_W),
      .RESET_VALUE({GLOB_RESET.lock_count, GLOB_RESET.unlock_count})
  ) u_shadow_link (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_write_link),
      .i_d       ({i_wdata[COUNT_W-1:0], i_wdata[LINK_UNLOCK_LSB+:COUNT_W]}),
      .o_q       ({o_shadow.lock_count, o_shadow.unlock_count}),
      .o_mismatch(mismatch[3])
  );

  vae_tmr_reg #(
      .WIDTH      (BUSY_W),
      .RESET_VALUE(GLOB_RESET.busy_level)
  ) u_shadow_busy (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_write_busy),
      .i_d       (i_wdata[BUSY_W-1:0]),
      .o_q       (o_shadow.busy_level),
      .o_mismatch(mismatch[4])
  );

  // ACTIVE COPY
  vae_tmr_reg #(
      .WIDTH      ($bits(evb_glob_cfg_t)),
      .RESET_VALUE(GLOB_RESET)
  ) u_active (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (load),
      .i_d       (o_shadow),
      .o_q       (active_r),
      .o_mismatch(mismatch[5])
  );

  // OUTPUTS
  // The new values show in the apply boundary itself, ahead of the register that loads at its end.
  assign o_active = load ? o_shadow : active_r;
  assign o_load = load;
  assign o_mismatch = |mismatch;

  // ASSERTIONS
  a_no_shadow_write_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stall |-> !(i_write_l1_latency || i_write_bcr || i_write_link || i_write_busy));
  a_active_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !load |=> $stable(active_r));
  a_latency_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_shadow.l1_latency >= L1_LAT_W'(L1_LAT_MIN) && o_shadow.l1_latency <= L1_LAT_W'(L1_LAT_MAX));
  a_busy_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_shadow.busy_level <= BUSY_W'(EVENTS));

endmodule
