// Event store of ten word-interleaved one-port macros.
module vae_evb_store
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned EVENTS = 32
) (
    input  logic                                      i_clk,
    input  logic                                      i_we,
    input  logic [  EVB_SLOT_W-1:0]                   i_wslot,
    input  logic [ STORE_ROW_W-1:0]                   i_wrow,
    input  logic [STORE_MACROS-1:0][      WORD_W-1:0] i_wdata,
    input  logic                                      i_re,      // ignored when i_we is high
    input  logic [  EVB_SLOT_W-1:0]                   i_rslot,
    input  logic [ STORE_ROW_W-1:0]                   i_rrow,
    output logic [STORE_MACROS-1:0][      WORD_W-1:0] o_rdata,   // cycle after the read, corrected
    output logic [STORE_MACROS-1:0]                   o_rsbe,
    output logic [STORE_MACROS-1:0]                   o_rdbe
);
endmodule
