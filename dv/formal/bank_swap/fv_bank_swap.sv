// Bank and active settings change only in boundary cycles or while the timer is stopped.
module fv_bank_swap
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 1,
    parameter int unsigned N_LANES   = 7
) (
    input logic                                                       i_clk,
    input logic                                                       i_rst_n,
    input logic                                                       i_psel,
    input logic                                                       i_penable,
    input logic                                                       i_pwrite,
    input logic      [             11:0]                              i_paddr,
    input logic      [             31:0]                              i_pwdata,
    input logic                                                       i_run,
    input logic      [      PHASE_W-1:0]                              i_phase,
    input crossing_t                                                  i_crossing,
    input logic                                                       i_dense_req,
    input logic                                                       i_dense_req_bank,
    input logic      [              1:0]                              i_dense_req_slice,
    input logic      [    N_MODULES-1:0]                              i_locked,
    input logic      [    N_MODULES-1:0]                              i_masked,
    input logic      [    N_MODULES-1:0]                              i_misaligned,
    input logic      [    N_MODULES-1:0][MOD_COUNTERS-1:0][CTR_W-1:0] i_mod_counters,
    input logic      [GLOB_COUNTERS-1:0][       CTR_W-1:0]            i_glob_counters,
    input logic      [             31:0]                              i_irq_status
);

  mod_cfg_t [N_MODULES-1:0] mod_cfg;
  logic [N_MODULES-1:0][CELLS-1:0][CAL_W-1:0] cal;
  glob_cfg_t glob;
  logic bank;
  out_cfg_t [N_MODULES-1:0] out_cfg;
  logic [LAT_W-1:0] out_latency;

  // The unit is read first with N_MODULES = 1 and the assertions left out, because the proof
  // reader takes no implications. Its own parameters come from that read.
  vae_cfg u_cfg (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .o_prdata         (),
      .o_pready         (),
      .o_pslverr        (),
      .i_run            (i_run),
      .i_phase          (i_phase),
      .i_crossing       (i_crossing),
      .o_mod_cfg        (mod_cfg),
      .o_cal            (cal),
      .o_glob           (glob),
      .o_bank           (bank),
      .o_out_cfg        (out_cfg),
      .o_out_latency    (out_latency),
      .o_realign        (),
      .o_clear          (),
      .o_irq_w1c        (),
      .o_irq_enable     (),
      .o_conv_wt        (),
      .o_conv_err       (),
      .i_dense_req      (i_dense_req),
      .i_dense_req_bank (i_dense_req_bank),
      .i_dense_req_slice(i_dense_req_slice),
      .o_dense_slice    (),
      .o_dense_slice_err(),
      .o_dense_bias     (),
      .o_dense_bias_err (),
      .i_locked         (i_locked),
      .i_masked         (i_masked),
      .i_misaligned     (i_misaligned),
      .i_mod_counters   (i_mod_counters),
      .i_glob_counters  (i_glob_counters),
      .i_irq_status     (i_irq_status),
      .o_scrub_fix      (),
      .o_scrub_pass     (),
      .o_scrub_dbe      (),
      .o_swap_refused   (),
      .o_seu            (),
      .o_seu_global     ()
  );

  // PREVIOUS CYCLE
  logic started_r = 1'b0;
  logic rst_n_r;
  logic run_r;
  logic [PHASE_W-1:0] phase_r;
  logic bank_r;
  mod_cfg_t [N_MODULES-1:0] mod_cfg_r;
  logic [N_MODULES-1:0][CELLS-1:0][CAL_W-1:0] cal_r;
  glob_cfg_t glob_r;
  out_cfg_t [N_MODULES-1:0] out_cfg_r;
  logic [LAT_W-1:0] out_latency_r;
  logic boundary;
  logic checked;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_r <= i_rst_n;
    run_r <= i_run;
    phase_r <= i_phase;
    bank_r <= bank;
    mod_cfg_r <= mod_cfg;
    cal_r <= cal;
    glob_r <= glob;
    out_cfg_r <= out_cfg;
    out_latency_r <= out_latency;
  end

  // TIMER ASSUMPTIONS
  // The timer starts with phase 0, counts 0 to 8 and wraps, and stops only in reset.
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (i_phase < PHASE_W'(PHASES));
    if (!i_rst_n) assume (!i_run);
    if (started_r && !run_r && i_run) assume (i_phase == '0);
    if (started_r && run_r && i_rst_n) begin
      assume (i_run);
      assume (i_phase == (phase_r == PHASE_W'(PHASES - 1) ? '0 : phase_r + 1'b1));
    end
  end

  // PROPERTIES
  // Every cycle of a stopped timer counts as a boundary for the swap rules.
  assign boundary = !i_run || i_phase == '0;
  assign checked  = started_r && rst_n_r && i_rst_n;

  always_comb begin
    if (checked && bank != bank_r) assert (boundary);
    if (checked && mod_cfg != mod_cfg_r) assert (boundary);
    if (checked && cal != cal_r) assert (boundary);
    if (checked && glob != glob_r) assert (boundary);
    if (checked && (out_cfg != out_cfg_r || out_latency != out_latency_r)) assert (boundary);
  end

endmodule
