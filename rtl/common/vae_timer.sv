// Crossing timer locked to the bunch-crossing strobe.
module vae_timer
  import vae_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_bx_strobe,
  input  logic                   i_bcr,
  input  logic [    COUNT_W-1:0] i_bcr_delay,
  output logic                   o_run,
  output logic [    PHASE_W-1:0] o_phase,
  output crossing_t              o_crossing,
  output bx_t                    o_bx,
  output logic                   o_flush,
  output logic                   o_strobe_err,
  output logic                   o_seu
);
endmodule
