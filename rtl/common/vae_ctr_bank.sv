// Triplicated saturating event counters with a common clear.
module vae_ctr_bank #(
    parameter int unsigned COUNTERS  = 1,
    parameter int unsigned COUNTER_W = 16,
    parameter int unsigned STEP_W    = 1    // widest increment of one cycle
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic [COUNTERS-1:0][   STEP_W-1:0] i_step,
    input  logic                               i_clear,
    output logic [COUNTERS-1:0][COUNTER_W-1:0] o_count,
    output logic                               o_mismatch
);

  function automatic logic [COUNTER_W-1:0] count_next(
      input logic [COUNTER_W-1:0] count, input logic [STEP_W-1:0] step, input logic clear);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, count} + (COUNTER_W + 1)'(step);
    return clear ? '0 : sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  logic [COUNTERS-1:0][COUNTER_W-1:0] count_nxt;
  logic [COUNTERS-1:0] mismatch;

  // COUNTERS
  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      count_nxt[counter] = count_next(o_count[counter], i_step[counter], i_clear);
    end
  end

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    vae_tmr_reg #(
        .WIDTH(COUNTER_W)
    ) u_count (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (1'b1),
        .i_d       (count_nxt[counter]),
        .o_q       (o_count[counter]),
        .o_mismatch(mismatch[counter])
    );
  end

  assign o_mismatch = |mismatch;

  // ASSERTIONS
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_check
    a_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> o_count[counter] == '0);
    a_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_clear && &o_count[counter] |=> &o_count[counter]);
  end

endmodule
