// Packet readout from the event store onto the output stream.
module vae_evb_readout
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned EVENTS = 32
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_head_valid,
    input  logic                                      i_head_copied,
    input  logic [  EVB_SLOT_W-1:0]                   i_head_slot,
    input  logic [    LENGTH_W-1:0]                   i_head_length,
    output logic                                      o_head_free,
    input  logic                                      i_store_write,   // a copy writes a row
    output logic                                      o_re,
    output logic [  EVB_SLOT_W-1:0]                   o_rslot,
    output logic [ STORE_ROW_W-1:0]                   o_rrow,
    input  logic [STORE_MACROS-1:0][      WORD_W-1:0] i_rdata,
    input  logic [STORE_MACROS-1:0]                   i_rsbe,
    input  logic [STORE_MACROS-1:0]                   i_rdbe,
    output logic [      WORD_W-1:0]                   o_ro_data,
    output logic                                      o_ro_valid,
    output logic                                      o_ro_last,
    input  logic                                      i_ro_ready,
    output logic [STORE_COUNT_W-1:0]                  o_store_corr,
    output logic [STORE_COUNT_W-1:0]                  o_store_uncorr,
    output logic                                      o_seu
);
endmodule
