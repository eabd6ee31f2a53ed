// Fixed slots are never displaced: fixed lanes follow the output settings alone.
module fv_sched_slots
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 2,
    parameter int unsigned N_LANES   = 5
) (
    input logic                                                             i_clk,
    input logic                                                             i_rst_n,
    input logic                                                             i_run,
    input logic                                                             i_flush,
    input logic       [   PHASE_W-1:0]                                      i_phase,
    input crossing_t                                                        i_crossing,
    input out_cfg_t   [ N_MODULES-1:0]                                      i_out_cfg,
    input logic       [     LAT_W-1:0]                                      i_out_latency,
    input logic                                                             i_bound,
    input bx_t                                                              i_bound_bx,
    input logic       [ N_MODULES-1:0]                                      i_present,
    input ring_ctrl_t [ N_MODULES-1:0]                                      i_entry,
    input logic       [ N_MODULES-1:0][FIXED_WORDS_MAX-1:0][    LANE_W-1:0] i_fixed_words,
    input logic       [ N_MODULES-1:0][         POOL_W-1:0]                 i_granted,
    input logic       [ N_MODULES-1:0]                                      i_truncated,
    input logic       [ N_MODULES-1:0]                                      i_cut,
    input th_word_t   [ N_MODULES-1:0][       POOL_MAX-1:0]                 i_words,
    input th_desc_t   [ N_MODULES-1:0][     CANDIDATES-1:0]                 i_record,
    input logic       [ N_MODULES-1:0][     CANDIDATES-1:0][     SUM_W-1:0] i_record_sum,
    input logic       [ N_MODULES-1:0][     CANDIDATES-1:0][READ_SRC_W-1:0] i_source,
    input entry_t     [TBUF_BANKS-1:0]                                      i_read_data
);

  logic [N_LANES-1:0][LANE_W-1:0] lane_data;

  vae_format #(
      .N_MODULES(N_MODULES),
      .N_LANES  (N_LANES)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (i_run),
      .i_flush            (i_flush),
      .i_phase            (i_phase),
      .i_crossing         (i_crossing),
      .i_out_cfg          (i_out_cfg),
      .i_out_latency      (i_out_latency),
      .i_bound            (i_bound),
      .i_bound_bx         (i_bound_bx),
      .i_present          (i_present),
      .i_entry            (i_entry),
      .i_fixed_words      (i_fixed_words),
      .i_granted          (i_granted),
      .i_truncated        (i_truncated),
      .i_cut              (i_cut),
      .i_words            (i_words),
      .i_record           (i_record),
      .i_record_sum       (i_record_sum),
      .i_source           (i_source),
      .i_read_data        (i_read_data),
      .o_lane_data        (lane_data),
      .o_lane_strobe      (),
      .o_rpt_valid        (),
      .o_rpt_fixed_late   (),
      .o_rpt_fixed_missing(),
      .o_rpt_th_overdue   (),
      .o_seu_global       ()
  );

  // RESET
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // RELOCK
  // The timer flushes only at a relock boundary, which is phase 0 and never follows the last
  // phase of a crossing, because a relock needs a strobe in a wrong phase.
  logic commit_r = 1'b0;

  always_ff @(posedge i_clk) commit_r <= i_run && (i_phase == PHASE_W'(PH_COMMIT));

  always_comb begin
    assume (!i_flush || (i_run && (i_phase == '0) && !commit_r));
  end

  // SETTINGS THAT PASS THE SWAP CHECK
  logic [5:0] fixed_total;

  always_comb begin
    fixed_total = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      fixed_total = fixed_total + 6'(fixed_words(i_out_cfg[m].mode, i_out_cfg[m].top_n));
      if (i_out_cfg[m].mode == MODE_TOPN)
        assume ((i_out_cfg[m].top_n >= 1) && (i_out_cfg[m].top_n <= 12));
    end
    assume (32'(fixed_total) + 1 <= N_LANES);
  end

  // The allocator keeps its grants inside the pool and never sends an
  // expired word, so the formatter's own input checks are assumed here.
  logic [5:0] granted_total;

  always_comb begin
    granted_total = '0;
    for (int m = 0; m < N_MODULES; m++) granted_total = granted_total + 6'(i_granted[m]);
    assume (32'(fixed_total) + 32'(granted_total) + 1 <= N_LANES);
    assume (u_dut.overdue == '0);
  end

  // REFERENCE SLOT MAP
  logic [N_LANES-1:0] fixed_lane;
  logic [N_LANES-1:0][LANE_W-1:0] fixed_value;
  logic [N_LANES-1:0] fixed_lane_r;
  logic [N_LANES-1:0][LANE_W-1:0] fixed_value_r;

  always_comb begin
    int lane;
    fixed_lane = '0;
    fixed_value = '0;
    lane = 1;
    for (int m = 0; m < N_MODULES; m++) begin
      for (int f = 0; f < 32'(fixed_words(i_out_cfg[m].mode, i_out_cfg[m].top_n)); f++) begin
        fixed_lane[lane]  = 1'b1;
        fixed_value[lane] = (i_present[m] && !i_entry[m].masked) ? i_fixed_words[m][f] : '0;
        lane++;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fixed_lane_r  <= '0;
      fixed_value_r <= '0;
    end else if (i_run && (i_phase == PHASE_W'(PH_COMMIT))) begin
      fixed_lane_r  <= fixed_lane;
      fixed_value_r <= fixed_value;
    end else if (i_flush) begin
      fixed_value_r <= '0;
    end
  end

  // PROPERTY
  // A crossing is either blanked whole or carries its fixed words in place, on the lane
  // register and so on the port.
  always_comb begin
    if (!first_r && i_rst_n) begin
      for (int n = 0; n < N_LANES; n++) begin
        if (fixed_lane_r[n]) begin
          assert (lane_data[n] == fixed_value_r[n]);
        end
      end
    end
  end

endmodule
