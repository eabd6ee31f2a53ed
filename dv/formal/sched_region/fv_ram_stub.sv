// Address-only stand-in for the RAM wrapper, because these proofs never look at entry values.
module vae_ram_1r1w #(
    parameter int unsigned WIDTH  = 13,
    parameter int unsigned DEPTH  = 48,
    parameter int unsigned ADDR_W = unsigned'($clog2(DEPTH))
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);
  assign o_rdata = '0;
endmodule
