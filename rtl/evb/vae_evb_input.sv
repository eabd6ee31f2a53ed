// Link alignment and frame capture of the event buffer.
module vae_evb_input
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_run,
    input  logic           [       PHASE_W-1:0]   i_phase,
    input  bx_t                                   i_bx,
    input  logic           [     N_MODULES-1:0]   i_mod_valid,
    input  logic           [     N_MODULES-1:0][LINK_W-1:0] i_mod_data,
    input  logic           [     N_MODULES-1:0]   i_realign,
    input  logic           [       COUNT_W-1:0]   i_lock_count,
    input  logic           [       COUNT_W-1:0]   i_unlock_count,
    output evb_row_t       [     N_MODULES-1:0]   o_row,           // crossing a, phases 0 to 3 of a + 1
    output bx_t                                   o_row_bx,        // BX of crossing a
    output logic           [     N_MODULES-1:0]   o_locked,
    output logic           [     N_MODULES-1:0]   o_crc_err,
    output logic           [     N_MODULES-1:0]   o_lock_loss,
    output logic           [     N_MODULES-1:0]   o_seu
);
endmodule
