// Shadow and active settings of one event buffer module.
module vae_evb_mod_settings
  import vae_pkg::*;
  import vae_evb_pkg::*;
  import vae_evb_cfg_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // shadow writes
    input  logic                          i_write_mode,
    input  logic                          i_write_threshold,
    input  logic            [INDEX_W-1:0] i_threshold_index,
    input  logic            [ WORD_W-1:0] i_wdata,
    // apply
    input  logic                          i_load,
    // copies
    output evb_mod_cfg_t                  o_shadow_cfg,
    output evb_thresholds_t               o_shadow_threshold,
    output evb_mod_cfg_t                  o_active_cfg,
    output evb_thresholds_t               o_active_threshold,
    output logic                          o_mismatch
);

  evb_mod_cfg_t mode_nxt;
  evb_mod_cfg_t active_cfg_r;
  evb_thresholds_t active_threshold_r;
  logic [THRESHOLD_WORDS-1:0][THRESHOLD_WORD_W-1:0] shadow_words;
  logic [THRESHOLD_WORDS-1:0] word_mismatch;
  logic [3:0] mismatch;

  // SHADOW COPIES
  assign mode_nxt = '{mode: evb_mode_e'(i_wdata[1:0]), delay: i_wdata[MODE_DELAY_LSB+:DELAY_W]};

  vae_tmr_reg #(
      .WIDTH      ($bits(evb_mod_cfg_t)),
      .RESET_VALUE(MOD_CFG_RESET)
  ) u_shadow_cfg (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_write_mode),
      .i_d       (mode_nxt),
      .o_q       (o_shadow_cfg),
      .o_mismatch(mismatch[0])
  );

  for (genvar w = 0; w < THRESHOLD_WORDS; w++) begin : g_shadow_threshold
    vae_tmr_reg #(
        .WIDTH(THRESHOLD_WORD_W)
    ) u_word (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (i_write_threshold && i_threshold_index == INDEX_W'(w)),
        .i_d       (threshold_cells(i_wdata)),
        .o_q       (shadow_words[w]),
        .o_mismatch(word_mismatch[w])
    );
  end

  assign o_shadow_threshold = shadow_words;
  assign mismatch[1] = |word_mismatch;

  // ACTIVE COPIES
  vae_tmr_reg #(
      .WIDTH      ($bits(evb_mod_cfg_t)),
      .RESET_VALUE(MOD_CFG_RESET)
  ) u_active_cfg (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_load),
      .i_d       (o_shadow_cfg),
      .o_q       (active_cfg_r),
      .o_mismatch(mismatch[2])
  );

  vae_tmr_reg #(
      .WIDTH($bits(evb_thresholds_t))
  ) u_active_threshold (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_load),
      .i_d       (o_shadow_threshold),
      .o_q       (active_threshold_r),
      .o_mismatch(mismatch[3])
  );

  // OUTPUTS
  assign o_active_cfg = i_load ? o_shadow_cfg : active_cfg_r;
  assign o_active_threshold = i_load ? o_shadow_threshold : active_threshold_r;
  assign o_mismatch = |mismatch;

  // ASSERTIONS
  a_mode_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_shadow_cfg.mode != evb_mode_e'(2'd3) && o_shadow_cfg.delay <= DELAY_W'(DELAY_MAX));
  a_no_write_at_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |-> !i_write_mode && !i_write_threshold);
  a_active_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> $stable(
      active_cfg_r
  ) && $stable(
      active_threshold_r
  ));

endmodule
