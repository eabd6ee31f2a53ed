// Parameterized vae_evb_top shell around the synthesized event buffer netlist.
module vae_evb_top #(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned EVENTS    = 32
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_bx_strobe,
    input  logic                       i_bcr,
    input  logic                       i_l1a,
    input  logic [N_MODULES-1:0]       i_mod_valid,
    input  logic [N_MODULES-1:0][63:0] i_mod_data,
    input  logic                       i_psel,
    input  logic                       i_penable,
    input  logic                       i_pwrite,
    input  logic [11:0]                i_paddr,
    input  logic [31:0]                i_pwdata,
    output logic [31:0]                o_prdata,
    output logic                       o_pready,
    output logic                       o_pslverr,
    output logic [31:0]                o_ro_data,
    output logic                       o_ro_valid,
    output logic                       o_ro_last,
    input  logic                       i_ro_ready,
    output logic                       o_busy,
    output logic                       o_irq
);

  // The netlist's top module is renamed to vae_gate_evb_netlist when it is
  // copied into the build folder, so that this shell can take the name
  // vae_evb_top. EVENTS sets no port width, and the netlist holds the value
  // it was synthesized with.
  vae_gate_evb_netlist u_netlist (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_bx_strobe(i_bx_strobe),
      .i_bcr      (i_bcr),
      .i_l1a      (i_l1a),
      .i_mod_valid(i_mod_valid),
      .i_mod_data (i_mod_data),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .o_prdata   (o_prdata),
      .o_pready   (o_pready),
      .o_pslverr  (o_pslverr),
      .o_ro_data  (o_ro_data),
      .o_ro_valid (o_ro_valid),
      .o_ro_last  (o_ro_last),
      .i_ro_ready (i_ro_ready),
      .o_busy     (o_busy),
      .o_irq      (o_irq)
  );

endmodule
