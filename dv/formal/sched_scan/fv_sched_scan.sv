// The scan picks the first ready records in queue order with enough words, and the send list follows the fetched records.
module fv_sched_scan
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 1,
    parameter int unsigned N_LANES   = 4
) (
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input out_cfg_t  [N_MODULES-1:0]                  i_out_cfg,
    input th_desc_t  [N_MODULES-1:0][DESCRIPTORS-1:0] i_desc,
    input logic      [N_MODULES-1:0][    QUEUE_W-1:0] i_head,
    input logic      [N_MODULES-1:0][    QUEUE_W-1:0] i_tail,
    input logic      [N_MODULES-1:0][      PTR_W-1:0] i_wp,
    input logic      [N_MODULES-1:0][      PTR_W-1:0] i_rp,
    input logic      [N_MODULES-1:0]                  i_write_drop,
    input crossing_t                                  i_crossing
);

  // The allocator sits in its scan phase with any queue and any state, so
  // the checks below hold in every cycle of the scan phase.
  vae_alloc #(
      .N_MODULES(N_MODULES),
      .N_LANES  (N_LANES)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_run             (1'b1),
      .i_phase           (PHASE_W'(PH_SCAN)),
      .i_crossing        (i_crossing),
      .i_flush           (1'b0),
      .i_out_cfg         (i_out_cfg),
      .i_desc            (i_desc),
      .i_desc_sum        ('0),
      .i_head            (i_head),
      .i_tail            (i_tail),
      .i_write_drop      (i_write_drop),
      .o_read_mod        (),
      .o_read_start      (),
      .o_commit          (),
      .o_commit_remaining(),
      .o_granted         (),
      .o_truncated       (),
      .o_cut             (),
      .o_words           (),
      .o_record          (),
      .o_record_sum      (),
      .o_source          (),
      .o_trunc           (),
      .o_seu             (),
      .o_seu_global      ()
  );

  for (genvar m = 0; m < N_MODULES; m++) begin : g_mod
    // ENVIRONMENT
    // The queue has the shape that the region proof checks.
    fv_queue_check #(
        .ASSUME(1'b1)
    ) u_shape (
        .i_check(1'b1),
        .i_desc (i_desc[m]),
        .i_head (i_head[m]),
        .i_tail (i_tail[m]),
        .i_wp   (i_wp[m]),
        .i_rp   (i_rp[m])
    );

    // PROPERTY
    fv_scan_check u_check (
        .i_check      (1'b1),
        .i_taking_part(i_out_cfg[m].mode == MODE_THRESHOLD),
        .i_building   (i_crossing + CROSS_W'(1)),
        .i_desc       (i_desc[m]),
        .i_head       (i_head[m]),
        .i_tail       (i_tail[m]),
        .i_drop       (u_dut.drop[m]),
        .i_elig       (u_dut.elig_words[m]),
        .i_cand_index (u_dut.cand_index[m]),
        .i_cand_valid (u_dut.cand_valid[m])
    );

    fv_plan_check u_plan (
        .i_check (1'b1),
        .i_record(u_dut.record_q[m]),
        .i_words (u_dut.words_d[m])
    );
  end

endmodule
