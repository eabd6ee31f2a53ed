// Module link driver that plays frames with idle gaps and raw words.
module vae_link_bfm
  import vae_tb_pkg::*;
#(
    parameter int unsigned MODULE = 0
) (
    input  logic        i_clk,
    input  longint      i_cycle,
    output logic        o_valid,
    output logic [63:0] o_data
);

  timeunit 1ns; timeprecision 100ps;

  initial begin
    o_valid = 1'b0;
    o_data  = '0;
  end

  // DRIVE ONE CYCLE
  // Inputs change one time unit after the rising edge, and idle cycles carry
  // random data so that a design reading data without valid is caught.
  always @(posedge i_clk) begin
    #1;
    if (link_schedule[MODULE].exists(i_cycle)) begin
      o_valid <= 1'b1;
      o_data  <= link_schedule[MODULE][i_cycle].word;
    end else begin
      o_valid <= 1'b0;
      o_data  <= {$urandom, $urandom};
    end
  end

  // ASSERTIONS
  a_valid_known :
  assert property (@(posedge i_clk) !$isunknown(o_valid));

endmodule
