// Parameterized vae_top shell around the synthesized netlist.
module vae_top #(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned N_LANES   = 7
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_bx_strobe,
    input  logic                         i_bcr,
    input  logic [N_MODULES-1:0]         i_mod_valid,
    input  logic [N_MODULES-1:0][63:0]   i_mod_data,
    input  logic                         i_psel,
    input  logic                         i_penable,
    input  logic                         i_pwrite,
    input  logic [11:0]                  i_paddr,
    input  logic [31:0]                  i_pwdata,
    output logic [31:0]                  o_prdata,
    output logic                         o_pready,
    output logic                         o_pslverr,
    output logic [N_LANES-1:0][31:0]     o_lane_data,
    output logic                         o_lane_strobe,
    output logic                         o_irq
);

  // The netlist keeps the port order of vae_top with every array flattened,
  // and its top module is renamed to vae_gate_netlist when it is copied into
  // the build folder, so that this shell can take the name vae_top.
  vae_gate_netlist u_netlist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bx_strobe  (i_bx_strobe),
      .i_bcr        (i_bcr),
      .i_mod_valid  (i_mod_valid),
      .i_mod_data   (i_mod_data),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_lane_data  (o_lane_data),
      .o_lane_strobe(o_lane_strobe),
      .o_irq        (o_irq)
  );

endmodule
