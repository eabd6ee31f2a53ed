// Zero suppression, packing and CRC of one event per crossing.
module vae_evb_pack
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_copy_start,    // boundary P1
    input  evb_mod_cfg_t    [   N_MODULES-1:0]           i_mod_cfg,       // active at P1
    input  evb_thresholds_t [   N_MODULES-1:0]           i_threshold,     // active at P1
    input  logic                                         i_result_valid,  // P1 + T_RESULT
    input  evb_copy_t                                    i_result_copy,
    input  logic                                         i_result_cut,
    input  bx_t                                          i_event_bx,
    input  logic                                         i_bx_bad,
    input  evb_result_t     [   N_MODULES-1:0]           i_result,
    output logic                                         o_st_we,         // P1 + T_STORE_WRITE + r
    output logic            [  EVB_SLOT_W-1:0]           o_st_slot,
    output logic            [ STORE_ROW_W-1:0]           o_st_row,
    output logic            [STORE_MACROS-1:0][WORD_W-1:0] o_st_data,
    output logic                                         o_done,          // P1 + T_STORE_WRITE + R
    output logic            [  EVB_SLOT_W-1:0]           o_done_slot,
    output logic            [    LENGTH_W-1:0]           o_done_length,
    output logic                                         o_seu
);
endmodule
