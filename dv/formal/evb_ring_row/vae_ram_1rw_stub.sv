// RAM stand-in for the proofs, with read data that is free in every cycle.
module vae_ram_1rw #(
    parameter int unsigned WIDTH  = 39,
    parameter int unsigned DEPTH  = 2048,
    parameter int unsigned ADDR_W = unsigned'($clog2(DEPTH))
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // The proof script turns this undriven net into a free input.
  logic [WIDTH-1:0] free_data;

  assign o_rdata = free_data;

endmodule
