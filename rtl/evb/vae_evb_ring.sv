// Latency ring of the event buffer with its row checks.
module vae_evb_ring
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_run,
    input  logic              [     PHASE_W-1:0]   i_phase,
    input  crossing_t                              i_crossing,
    input  logic                                   i_flush,
    input  logic              [     START_W-1:0]   i_start_count,
    input  evb_row_t          [   N_MODULES-1:0]   i_row,
    input  bx_t                                    i_row_bx,
    input  logic                                   i_copy_start,   // boundary P1 of the copy
    input  evb_copy_t                              i_copy,
    input  evb_mod_cfg_t      [   N_MODULES-1:0]   i_mod_cfg,      // active settings at P1
    output logic                                   o_result_valid, // cycle P1 + T_RESULT
    output evb_copy_t                              o_result_copy,
    output logic                                   o_result_cut,
    output bx_t                                    o_event_bx,
    output logic                                   o_bx_bad,
    output evb_result_t       [   N_MODULES-1:0]   o_result,
    output logic              [RING_COUNT_W-1:0]   o_ring_corr,
    output logic              [RING_COUNT_W-1:0]   o_ring_uncorr,
    output logic              [   N_MODULES-1:0]   o_bx_mismatch,
    output logic                                   o_relock_cut,
    output logic                                   o_seu
);
endmodule
