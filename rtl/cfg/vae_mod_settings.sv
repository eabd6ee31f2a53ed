// Shadow, input-active and output-active settings of one module.
module vae_mod_settings
  import vae_pkg::*;
  import vae_cfg_pkg::*;
#(
    parameter int unsigned MODULE_INDEX = 0,
    parameter int unsigned N_LANES = 7
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // shadow writes
    input  logic                                 i_write_mode,
    input  logic                                 i_write_quota,
    input  logic                                 i_write_cal,
    input  logic     [CAL_WORD_W-1:0]            i_cal_word,
    input  logic     [          31:0]            i_wdata,
    // swap
    input  logic                                 i_load_active,
    input  logic                                 i_load_out,
    // copies
    output mod_cfg_t                             o_shadow_cfg,
    output quota_t                               o_shadow_quota,
    output logic     [     CELLS-1:0][CAL_W-1:0] o_shadow_cal,
    output mod_cfg_t                             o_active_cfg,
    output logic     [     CELLS-1:0][CAL_W-1:0] o_active_cal,
    output out_cfg_t                             o_out_cfg,
    output logic                                 o_mismatch
);

  localparam mod_cfg_t CFG_RESET = mod_cfg_reset(MODULE_INDEX, N_LANES);
  localparam quota_t QUOTA_RESET = quota_reset(N_LANES);
  localparam logic [31:0] CAL_WORD_RESET = {4{CAL_RESET}};
  localparam logic [CELLS*CAL_W-1:0] CAL_RESET_ALL = {CAL_WORDS{CAL_WORD_RESET}};
  localparam out_cfg_t OUT_RESET = '{
      mode: CFG_RESET.mode,
      top_n: CFG_RESET.top_n,
      guarantee: QUOTA_RESET.guarantee,
      cap: QUOTA_RESET.cap,
      quantum: QUOTA_RESET.quantum
  };

  mod_cfg_t shadow_cfg_r;
  quota_t shadow_quota_r;
  logic [CAL_WORDS-1:0][31:0] shadow_cal_r;
  logic [CAL_WORDS-1:0] cal_mismatch;
  mod_cfg_t active_cfg_r;
  quota_t active_quota_r;
  logic [CELLS*CAL_W-1:0] active_cal_r;
  out_cfg_t out_cfg_r;
  out_cfg_t out_cfg_nxt;
  logic [6:0] mismatch;

  // SHADOW COPIES
  vae_tmr_reg #(
      .WIDTH      ($bits(mod_cfg_t)),
      .RESET_VALUE(CFG_RESET)
  ) u_shadow_cfg (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_write_mode),
      .i_d       (mode_fields(i_wdata)),
      .o_q       (shadow_cfg_r),
      .o_mismatch(mismatch[0])
  );

  vae_tmr_reg #(
      .WIDTH      ($bits(quota_t)),
      .RESET_VALUE(QUOTA_RESET)
  ) u_shadow_quota (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_write_quota),
      .i_d       (quota_fields(i_wdata)),
      .o_q       (shadow_quota_r),
      .o_mismatch(mismatch[1])
  );

  for (genvar w = 0; w < CAL_WORDS; w++) begin : g_shadow_cal
    vae_tmr_reg #(
        .WIDTH      (32),
        .RESET_VALUE(CAL_WORD_RESET)
    ) u_word (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (i_write_cal && i_cal_word == CAL_WORD_W'(w)),
        .i_d       (i_wdata),
        .o_q       (shadow_cal_r[w]),
        .o_mismatch(cal_mismatch[w])
    );
  end

  assign mismatch[2] = |cal_mismatch;

  // INPUT-ACTIVE COPIES
  vae_tmr_reg #(
      .WIDTH      ($bits(mod_cfg_t)),
      .RESET_VALUE(CFG_RESET)
  ) u_active_cfg (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_load_active),
      .i_d       (shadow_cfg_r),
      .o_q       (active_cfg_r),
      .o_mismatch(mismatch[3])
  );

  vae_tmr_reg #(
      .WIDTH      ($bits(quota_t)),
      .RESET_VALUE(QUOTA_RESET)
  ) u_active_quota (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_load_active),
      .i_d       (shadow_quota_r),
      .o_q       (active_quota_r),
      .o_mismatch(mismatch[4])
  );

  vae_tmr_reg #(
      .WIDTH      (CELLS * CAL_W),
      .RESET_VALUE(CAL_RESET_ALL)
  ) u_active_cal (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_load_active),
      .i_d       (shadow_cal_r),
      .o_q       (active_cal_r),
      .o_mismatch(mismatch[5])
  );

  // OUTPUT-ACTIVE COPY
  assign out_cfg_nxt = '{
          mode: active_cfg_r.mode,
          top_n: active_cfg_r.top_n,
          guarantee: active_quota_r.guarantee,
          cap: active_quota_r.cap,
          quantum: active_quota_r.quantum
      };

  vae_tmr_reg #(
      .WIDTH      ($bits(out_cfg_t)),
      .RESET_VALUE(OUT_RESET)
  ) u_out_cfg (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_load_out),
      .i_d       (out_cfg_nxt),
      .o_q       (out_cfg_r),
      .o_mismatch(mismatch[6])
  );

  // OUTPUTS
  // The new copies show in the switch cycle itself, ahead of the registers that load at its end.
  assign o_shadow_cfg = shadow_cfg_r;
  assign o_shadow_quota = shadow_quota_r;
  assign o_shadow_cal = shadow_cal_r;
  assign o_active_cfg = i_load_active ? shadow_cfg_r : active_cfg_r;
  assign o_active_cal = i_load_active ? shadow_cal_r : active_cal_r;
  assign o_out_cfg = i_load_out ? out_cfg_nxt : out_cfg_r;
  assign o_mismatch = |mismatch;

  // ASSERTIONS
  a_one_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load_active && i_load_out));
  a_active_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load_active |=> $stable(
      active_cfg_r
  ) && $stable(
      active_cal_r
  ));

endmodule
