// Allocator registers against the inputs they were taken from.
module fv_alloc_check
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 2
) (
    input logic                                                  i_check,
    input logic     [  PHASE_W-1:0]                              i_phase,
    input out_cfg_t [N_MODULES-1:0]                              i_out_cfg,
    input th_desc_t [N_MODULES-1:0][DESCRIPTORS-1:0]             i_desc,
    input logic     [N_MODULES-1:0][            3:0]             i_elig_q,
    input logic     [N_MODULES-1:0][ CANDIDATES-1:0][DESC_W-1:0] i_cand_index_q,
    input logic     [N_MODULES-1:0][ CANDIDATES-1:0]             i_cand_valid_q,
    input th_desc_t [N_MODULES-1:0][ CANDIDATES-1:0]             i_record_q,
    input logic     [N_MODULES-1:0][            3:0]             i_limit_q,
    input logic     [N_MODULES-1:0][            3:0]             i_limit_d,
    input logic     [N_MODULES-1:0][     POOL_W-1:0]             i_granted,
    input logic     [    MOD_W-1:0]                              i_ptr_q,
    input logic     [    MOD_W-1:0]                              i_work_ptr_q,
    input logic     [   POOL_W-1:0]                              i_rest_q,
    input logic     [   POOL_W-1:0]                              i_pool,
    input logic     [          2:0]                              i_extra_count
);

  logic after_fetch;
  logic [4:0] account;

  assign after_fetch = (i_phase >= PHASE_W'(PH_PLAN)) && (i_phase <= PHASE_W'(PH_COMMIT));

  always_comb begin
    account = 5'(i_rest_q);
    for (int m = 0; m < N_MODULES; m++) account = account + 5'(i_granted[m]);
    if (i_check) begin
      assert (32'(i_ptr_q) < N_MODULES);
      assert (32'(i_work_ptr_q) < N_MODULES);
      if (after_fetch) assert (account == 5'(i_pool));
      if (i_phase == PHASE_W'(PH_EXTRA)) assert (i_extra_count <= 3'd2);

      for (int m = 0; m < N_MODULES; m++) begin
        logic [3:0] guarantee;
        guarantee = (i_elig_q[m] < 4'(i_out_cfg[m].guarantee)) ? i_elig_q[m]
            : 4'(i_out_cfg[m].guarantee);

        // fetched records and grants
        if (after_fetch) begin
          for (int k = 0; k < CANDIDATES; k++) begin
            if (i_cand_valid_q[m][k])
              assert (i_record_q[m][k] == i_desc[m][i_cand_index_q[m][k]]);
              else assert (i_record_q[m][k].remaining == '0);
          end
          assert (i_limit_q[m] == i_limit_d[m]);
          assert (4'(i_granted[m]) <= i_limit_q[m]);
          if (i_out_cfg[m].mode == MODE_THRESHOLD) assert (4'(i_granted[m]) >= guarantee);
        end
      end
    end
  end

endmodule
