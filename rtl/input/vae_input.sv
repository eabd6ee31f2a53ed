// Module links, delay lines, BX check and the decode and calibrate stage.
module vae_input
  import vae_pkg::*;
#(
  parameter int unsigned N_MODULES = 3
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic      [N_MODULES-1:0]              i_mod_valid,
  input  logic      [N_MODULES-1:0][ LINK_W-1:0] i_mod_data,
  input  logic                                   i_run,
  input  logic      [  PHASE_W-1:0]              i_phase,
  input  crossing_t                              i_crossing,
  input  bx_t                                    i_bx,
  input  logic                                   i_flush,
  input  mod_cfg_t  [N_MODULES-1:0]              i_mod_cfg,
  input  logic      [N_MODULES-1:0][CELLS-1:0][CAL_W-1:0] i_cal,
  input  glob_cfg_t                              i_glob,
  input  logic                                   i_bank,
  input  logic      [N_MODULES-1:0]              i_realign,
  output tag_t                                   o_tag,
  output logic      [CELLS_PER_CYCLE-1:0][CELL_W-1:0] o_cells,
  output logic      [N_MODULES-1:0]              o_locked,
  output logic      [N_MODULES-1:0]              o_masked,
  output logic      [N_MODULES-1:0]              o_misaligned,
  output logic      [N_MODULES-1:0]              o_crc_err,
  output logic      [N_MODULES-1:0]              o_lock_loss,
  output logic      [N_MODULES-1:0]              o_bx_mismatch,
  output logic      [N_MODULES-1:0]              o_seu,
  output logic                                   o_seu_global
);
endmodule
