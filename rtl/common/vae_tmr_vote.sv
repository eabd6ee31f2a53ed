// Bitwise two-of-three vote over the copies of a triplicated register.
module vae_tmr_vote #(
    parameter int unsigned WIDTH = 1
) (
    input  logic [WIDTH-1:0] i_copy_a,
    input  logic [WIDTH-1:0] i_copy_b,
    input  logic [WIDTH-1:0] i_copy_c,
    output logic [WIDTH-1:0] o_q,
    output logic             o_mismatch
);

  assign o_q = (i_copy_a & i_copy_b) | (i_copy_a & i_copy_c) | (i_copy_b & i_copy_c);
  assign o_mismatch = |((i_copy_a ^ i_copy_b) | (i_copy_a ^ i_copy_c));

  // ASSERTIONS
  always_comb begin
    if (!o_mismatch) assert (o_q == i_copy_a);
    if (i_copy_a == i_copy_b) assert (o_q == i_copy_a);
  end

endmodule
