// L1A and readout-ready driver that plays the T and Y schedules.
module vae_evb_trigger_bfm
  import vae_evb_tb_pkg::*;
(
    input  logic   i_clk,
    input  longint i_cycle,
    output logic   o_l1a,
    output logic   o_ro_ready
);

  timeunit 1ns; timeprecision 100ps;

  int unsigned state;
  int unsigned percent;
  bit          active;

  initial begin
    o_l1a      = 1'b0;
    o_ro_ready = 1'b1;
    active     = 1'b0;
  end

  // DRIVE ONE CYCLE
  // A Y line restarts the generator in its own cycle, and the generator then steps once in
  // every cycle before it decides. Seed 0 would stay 0 for good, so it runs as 1.
  always @(posedge i_clk) begin
    #1;
    o_l1a <= l1a_at.exists(i_cycle);
    while (ready_plan.size() != 0 && ready_plan[0].start <= i_cycle) begin
      automatic ready_plan_t plan = ready_plan.pop_front();
      state   = plan.seed == 0 ? 1 : plan.seed;
      percent = plan.percent;
      active  = 1'b1;
    end
    if (active) begin
      state = xorshift32(state);
      o_ro_ready <= (state % 100) >= percent;
    end
  end

  // ASSERTIONS
  a_l1a_known :
  assert property (@(posedge i_clk) !$isunknown(o_l1a));

  a_ready_known :
  assert property (@(posedge i_clk) !$isunknown(o_ro_ready));

endmodule
