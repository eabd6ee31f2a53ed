// Crossing timer locked to the bunch-crossing strobe.
module vae_timer
  import vae_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_bx_strobe,
    input  logic                    i_bcr,
    input  logic      [COUNT_W-1:0] i_bcr_delay,
    output logic                    o_run,
    output logic      [PHASE_W-1:0] o_phase,
    output crossing_t               o_crossing,
    output bx_t                     o_bx,
    output logic                    o_flush,
    output logic                    o_strobe_err,
    output logic                    o_seu
);

  localparam int unsigned BCR_SLOTS = 1 << COUNT_W;
  localparam int unsigned WRONG_W = $clog2(STROBE_RELOCK);
  localparam int unsigned REGS = 8;

  // STATE
  logic                      run_r;
  logic                      run_nxt;
  logic      [  PHASE_W-1:0] phase_r;
  logic      [  PHASE_W-1:0] phase_nxt;
  crossing_t                 crossing_r;
  crossing_t                 crossing_nxt;
  bx_t                       bx_r;
  bx_t                       bx_nxt;
  logic      [BCR_SLOTS-1:0] bcr_pending_r;  // bit j zeroes the BX of crossing_r + 1 + j
  logic      [BCR_SLOTS-1:0] bcr_pending_nxt;
  logic      [  PHASE_W-1:0] wrong_phase_r;
  logic      [  PHASE_W-1:0] wrong_phase_nxt;
  logic      [  WRONG_W-1:0] wrong_count_r;
  logic      [  WRONG_W-1:0] wrong_count_nxt;
  logic      [     REGS-1:0] mismatch;

  logic                      start;
  logic                      strobe_wrong;
  logic                      strobe_repeat;
  logic                      relock;
  logic                      armed_r;  // a strobe in this cycle would relock
  logic                      armed_nxt;
  logic                      last_phase;
  crossing_t                 crossing_inc;
  bx_t                       bx_inc;
  logic      [BCR_SLOTS-1:0] bcr_current;
  logic      [BCR_SLOTS-1:0] bcr_merged;
  logic                      bx_zero;

  // STROBE CHECK
  assign start = !run_r && i_bx_strobe;
  assign strobe_wrong = run_r && i_bx_strobe && phase_r != '0;
  assign strobe_repeat = strobe_wrong && wrong_count_r != '0 && wrong_phase_r == phase_r;
  assign relock = run_r && i_bx_strobe && armed_r;

  assign wrong_phase_nxt = strobe_wrong && !strobe_repeat ? phase_r : wrong_phase_r;
  assign wrong_count_nxt = !(run_r && i_bx_strobe) ? wrong_count_r
      : !strobe_wrong || relock ? '0
      : strobe_repeat ? wrong_count_r + 1'b1
      : WRONG_W'(1);

  // CURRENT CROSSING
  // A relock makes the strobe cycle itself the next boundary, so the outputs switch combinationally
  // in that cycle, and so does o_run in the cycle of the first strobe.
  assign crossing_inc = crossing_r + 1'b1;
  assign bx_inc = bx_r == bx_t'(BX_MAX) ? '0 : bx_r + 1'b1;

  assign o_run = run_r || start;
  assign o_phase = relock ? '0 : phase_r;
  assign o_crossing = relock ? crossing_inc : crossing_r;
  assign o_bx = relock ? (bcr_pending_r[0] ? '0 : bx_inc) : bx_r;
  assign o_flush = relock;
  assign o_strobe_err = strobe_wrong;

  // BCR QUEUE
  // A BCR belongs to the crossing shown in its cycle, which after a relock is already the new one.
  assign bcr_current = relock ? bcr_pending_r >> 1 : bcr_pending_r;
  assign bcr_merged = bcr_current | (i_bcr && o_run ? BCR_SLOTS'(1) << i_bcr_delay : '0);

  // NEXT CYCLE
  assign last_phase = run_r && !relock && phase_r == PHASE_W'(PHASES - 1);
  assign bx_zero = bcr_merged[0];

  assign run_nxt = o_run;
  assign phase_nxt = !o_run || last_phase ? '0 : o_phase + 1'b1;
  assign crossing_nxt = last_phase ? crossing_inc : o_crossing;
  assign bx_nxt = last_phase ? (bx_zero ? '0 : bx_inc) : o_bx;
  assign bcr_pending_nxt = last_phase ? bcr_merged >> 1 : bcr_merged;

  // The relock condition is decided a cycle ahead from the next-state values, so that in the
  // strobe cycle only one gate lies between the sampled strobe and the phase seen by every unit.
  assign armed_nxt = run_nxt && phase_nxt != '0 && wrong_count_nxt == WRONG_W'(STROBE_RELOCK - 1)
      && wrong_phase_nxt == phase_nxt;

  // REGISTERS
  vae_tmr_reg #(
      .WIDTH(1)
  ) u_run (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (run_nxt),
      .o_q       (run_r),
      .o_mismatch(mismatch[0])
  );

  vae_tmr_reg #(
      .WIDTH(PHASE_W)
  ) u_phase (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (phase_nxt),
      .o_q       (phase_r),
      .o_mismatch(mismatch[1])
  );

  vae_tmr_reg #(
      .WIDTH(CROSS_W)
  ) u_crossing (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (crossing_nxt),
      .o_q       (crossing_r),
      .o_mismatch(mismatch[2])
  );

  vae_tmr_reg #(
      .WIDTH(BX_W)
  ) u_bx (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (bx_nxt),
      .o_q       (bx_r),
      .o_mismatch(mismatch[3])
  );

  vae_tmr_reg #(
      .WIDTH(BCR_SLOTS)
  ) u_bcr_pending (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (bcr_pending_nxt),
      .o_q       (bcr_pending_r),
      .o_mismatch(mismatch[4])
  );

  vae_tmr_reg #(
      .WIDTH(PHASE_W)
  ) u_wrong_phase (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (wrong_phase_nxt),
      .o_q       (wrong_phase_r),
      .o_mismatch(mismatch[5])
  );

  vae_tmr_reg #(
      .WIDTH(WRONG_W)
  ) u_wrong_count (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (wrong_count_nxt),
      .o_q       (wrong_count_r),
      .o_mismatch(mismatch[6])
  );

  vae_tmr_reg #(
      .WIDTH(1)
  ) u_armed (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (armed_nxt),
      .o_q       (armed_r),
      .o_mismatch(mismatch[7])
  );

  assign o_seu = |mismatch;

  // ASSERTIONS
  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r < PHASE_W'(PHASES));
  a_bx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bx_r <= bx_t'(BX_MAX));
  a_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !run_r |-> phase_r == '0 && crossing_r == '0 && bx_r == '0 && bcr_pending_r == '0);
  a_keeps_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_run |=> o_run);
  a_start_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> o_phase == '0 && o_crossing == '0 && o_bx == '0);
  a_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      armed_r == (run_r && phase_r != '0 && wrong_count_r == WRONG_W'(STROBE_RELOCK - 1)
      && wrong_phase_r == phase_r));
  a_flush_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flush |-> o_run && o_phase == '0 && o_strobe_err);
  // verilog_format: off
  a_wrap: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_run && o_phase == PHASE_W'(PHASES - 1)
      |=> o_phase == '0 && o_crossing == $past(o_crossing) + 1'b1);
  a_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_run && o_phase != PHASE_W'(PHASES - 1)
      |=> o_flush || (o_phase == $past(o_phase) + 1'b1 && o_crossing == $past(o_crossing)
      && o_bx == $past(o_bx)));
  // verilog_format: on

endmodule
