// Swap controller with the settings checks, bank pointer and write stalls.
module vae_swap
  import vae_pkg::*;
  import vae_cfg_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned N_LANES   = 7
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // timer
    input  logic                     i_run,
    input  logic     [  PHASE_W-1:0] i_phase,
    // command
    input  logic                     i_cmd_write,
    input  logic     [          1:0] i_cmd,
    // settings
    input  mod_cfg_t [N_MODULES-1:0] i_shadow_cfg,
    input  quota_t   [N_MODULES-1:0] i_shadow_quota,
    input  logic     [    LAT_W-1:0] i_shadow_latency,
    input  logic     [    LAT_W-1:0] i_active_latency,
    // switches
    output logic                     o_load_active,
    output logic                     o_load_out,
    output logic                     o_bank,
    output logic                     o_refused,
    // status and stalls
    output logic                     o_pending,
    output logic                     o_busy,
    output logic                     o_last_refused,
    output reason_e                  o_reason,
    output logic                     o_settings_stall,
    output logic                     o_bank_stall,
    output logic                     o_mismatch
);

  // The access cycle of the command is the first of the lead, so the count starts one short.
  localparam logic [LEAD_W-1:0] LEAD_START = LEAD_W'(SWAP_LEAD - 1);
  localparam logic [HOLD_W-1:0] HOLD_START = HOLD_W'(BANK_HOLD_CROSSINGS);
  localparam int unsigned LANE_SUM_W = 6;

  swap_state_t state_r;
  swap_state_t state_nxt;
  reason_e check_r;
  reason_e check_nxt;
  logic [$bits(reason_e)-1:0] check_q;
  logic [1:0] mismatch;
  logic boundary;
  logic at_swap;
  logic accept;
  logic out_switch;
  logic busy_end;
  logic [LAT_W-1:0] new_latency;

  // CHECKS
  // The shadow settings cannot change while a swap is pending, so a registered result is exact
  // by the time the lead has run out.
  always_comb begin
    logic [LANE_SUM_W-1:0] lanes;
    logic guar_min_fail;
    logic guar_cap_fail;
    logic quantum_fail;
    logic topn_fail;
    logic delay_fail;
    logic latency_fail;

    lanes = LANE_SUM_W'(1);
    guar_min_fail = 1'b0;
    guar_cap_fail = 1'b0;
    quantum_fail = 1'b0;
    topn_fail = 1'b0;
    delay_fail = 1'b0;
    for (int m = 0; m < N_MODULES; m++) begin
      lanes += LANE_SUM_W'(fixed_words(i_shadow_cfg[m].mode, i_shadow_cfg[m].top_n));
      if (i_shadow_cfg[m].mode == MODE_THRESHOLD) begin
        lanes += LANE_SUM_W'(i_shadow_quota[m].guarantee);
        if (i_shadow_quota[m].guarantee < GUAR_W'(GUAR_MIN)) guar_min_fail = 1'b1;
        if (i_shadow_quota[m].guarantee > i_shadow_quota[m].cap) guar_cap_fail = 1'b1;
        if (i_shadow_quota[m].quantum == '0) quantum_fail = 1'b1;
      end
      if (i_shadow_cfg[m].mode == MODE_TOPN
          && (i_shadow_cfg[m].top_n == '0 || i_shadow_cfg[m].top_n > TOPN_W'(TOPN_MAX)))
        topn_fail = 1'b1;
      if (i_shadow_cfg[m].delay > DELAY_W'(DELAY_MAX)) delay_fail = 1'b1;
    end
    latency_fail = i_shadow_latency < LAT_W'(L_MIN) || i_shadow_latency > LAT_W'(L_MAX);

    if (lanes > LANE_SUM_W'(N_LANES)) check_nxt = REASON_LANES;
    else if (guar_min_fail) check_nxt = REASON_GUAR_MIN;
    else if (guar_cap_fail) check_nxt = REASON_GUAR_CAP;
    else if (quantum_fail) check_nxt = REASON_QUANTUM;
    else if (topn_fail) check_nxt = REASON_TOPN;
    else if (delay_fail) check_nxt = REASON_DELAY;
    else if (latency_fail) check_nxt = REASON_LATENCY;
    else check_nxt = REASON_NONE;
  end

  vae_tmr_reg #(
      .WIDTH($bits(reason_e))
  ) u_check (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (check_nxt),
      .o_q       (check_q),
      .o_mismatch(mismatch[0])
  );

  assign check_r = reason_e'(check_q);

  // SWITCH DECISIONS
  // Every cycle of a stopped timer counts as a boundary. No crossing is in flight then, and a
  // swap written before the first strobe would otherwise hold shadow writes until the timer runs.
  assign boundary = !i_run || i_phase == '0;
  assign at_swap = state_r.pending && state_r.lead == '0 && boundary;
  assign accept = at_swap && check_r == REASON_NONE;
  assign out_switch = state_r.busy && boundary && state_r.out_wait == LAT_W'(1);
  assign busy_end = state_r.busy && boundary && state_r.out_wait == '0;
  assign new_latency = state_r.cmd[SWAP_SETTINGS_BIT] ? i_shadow_latency : i_active_latency;

  // STATE UPDATE
  always_comb begin
    state_nxt = state_r;

    if (state_r.pending && state_r.lead != '0) state_nxt.lead = state_r.lead - 1'b1;

    if (boundary && state_r.busy && state_r.out_wait != '0)
      state_nxt.out_wait = state_r.out_wait - 1'b1;
    if (busy_end) state_nxt.busy = 1'b0;

    if (boundary && state_r.hold != '0) state_nxt.hold = state_r.hold - 1'b1;

    if (at_swap) begin
      state_nxt.pending = 1'b0;
      if (accept) begin
        state_nxt.busy = 1'b1;
        state_nxt.out_wait = new_latency - 1'b1;
        state_nxt.last_refused = 1'b0;
        if (state_r.cmd[SWAP_BANK_BIT]) begin
          state_nxt.bank = !state_r.bank;
          state_nxt.hold = HOLD_START;
        end
      end else begin
        state_nxt.last_refused = 1'b1;
        state_nxt.reason = check_r;
      end
    end

    if (i_cmd_write && i_cmd != '0) begin
      state_nxt.pending = 1'b1;
      state_nxt.cmd = i_cmd;
      state_nxt.lead = LEAD_START;
    end
  end

  vae_tmr_reg #(
      .WIDTH($bits(swap_state_t))
  ) u_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (state_nxt),
      .o_q       (state_r),
      .o_mismatch(mismatch[1])
  );

  // OUTPUTS
  assign o_load_active = accept && state_r.cmd[SWAP_SETTINGS_BIT];
  assign o_load_out = out_switch;
  assign o_bank = (accept && state_r.cmd[SWAP_BANK_BIT]) ? !state_r.bank : state_r.bank;
  assign o_refused = at_swap && !accept;
  assign o_pending = state_r.pending && !at_swap;
  assign o_busy = (state_r.busy && !busy_end) || accept;
  assign o_last_refused = at_swap ? !accept : state_r.last_refused;
  assign o_reason = (at_swap && !accept) ? check_r : state_r.reason;
  assign o_settings_stall = state_r.pending;
  assign o_bank_stall = state_r.pending || state_r.hold > HOLD_W'(1)
      || (state_r.hold == HOLD_W'(1) && !boundary);
  assign o_mismatch = |mismatch;

  // ASSERTIONS
  a_cmd_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_write |-> !o_pending && !o_busy);
  a_bank_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bank != state_r.bank |-> boundary);
  a_busy_xor_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(state_r.pending && state_r.busy));
  a_out_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |=> state_r.busy && state_r.out_wait >= LAT_W'(L_MIN - 1));
  a_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_write && i_cmd != '0 |=> !at_swap ##1 !at_swap);

endmodule
