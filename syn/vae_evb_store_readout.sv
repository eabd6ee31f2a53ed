// Event store and readout side by side, as one block for layout.
module vae_evb_store_readout
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned EVENTS = 32
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // copy writes
    input  logic                                 i_we,
    input  logic [   EVB_SLOT_W-1:0]             i_wslot,
    input  logic [  STORE_ROW_W-1:0]             i_wrow,
    input  logic [ STORE_MACROS-1:0][WORD_W-1:0] i_wdata,
    // descriptor queue head
    input  logic                                 i_head_valid,
    input  logic                                 i_head_copied,
    input  logic [   EVB_SLOT_W-1:0]             i_head_slot,
    input  logic [     LENGTH_W-1:0]             i_head_length,
    output logic                                 o_head_free,
    // stream
    output logic [       WORD_W-1:0]             o_ro_data,
    output logic                                 o_ro_valid,
    output logic                                 o_ro_last,
    input  logic                                 i_ro_ready,
    // counters
    output logic [STORE_COUNT_W-1:0]             o_store_corr,
    output logic [STORE_COUNT_W-1:0]             o_store_uncorr,
    output logic                                 o_seu
);

  logic re;
  logic [EVB_SLOT_W-1:0] rslot;
  logic [STORE_ROW_W-1:0] rrow;
  logic [STORE_MACROS-1:0][WORD_W-1:0] rdata;
  logic [STORE_MACROS-1:0] rsbe;
  logic [STORE_MACROS-1:0] rdbe;

  vae_evb_store #(
      .EVENTS(EVENTS)
  ) u_store (
      .i_clk  (i_clk),
      .i_we   (i_we),
      .i_wslot(i_wslot),
      .i_wrow (i_wrow),
      .i_wdata(i_wdata),
      .i_re   (re),
      .i_rslot(rslot),
      .i_rrow (rrow),
      .o_rdata(rdata),
      .o_rsbe (rsbe),
      .o_rdbe (rdbe)
  );

  vae_evb_readout #(
      .EVENTS(EVENTS)
  ) u_readout (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_head_valid  (i_head_valid),
      .i_head_copied (i_head_copied),
      .i_head_slot   (i_head_slot),
      .i_head_length (i_head_length),
      .o_head_free   (o_head_free),
      .i_store_write (i_we),
      .o_re          (re),
      .o_rslot       (rslot),
      .o_rrow        (rrow),
      .i_rdata       (rdata),
      .i_rsbe        (rsbe),
      .i_rdbe        (rdbe),
      .o_ro_data     (o_ro_data),
      .o_ro_valid    (o_ro_valid),
      .o_ro_last     (o_ro_last),
      .i_ro_ready    (i_ro_ready),
      .o_store_corr  (o_store_corr),
      .o_store_uncorr(o_store_uncorr),
      .o_seu         (o_seu)
  );

endmodule
