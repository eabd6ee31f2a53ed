// ASAP7 flops that start at a chosen value instead of X, for the top-level case.

// The pin names are those of the cell, so the netlist copy can swap the cell
// type for a wrapper without touching the connections. The flop model is the
// one of the installed platform, and only its D pin is overridden until the
// first rising edge of the testbench clock (5 ns) has loaded the start value.
// Each wrapper times the release itself because a signal shared by all
// 94,069 wrappers makes the Icarus build run for hours.
module vae_gate_dff #(
    parameter bit START = 1'b0
) (
    output Q,
    input  D,
    input  CLK
);
  timeunit 1ns; timeprecision 10ps;

  reg start = 1'b1;

  initial #7 start = 1'b0;

  DFFHQx4_ASAP7_75t_R u_cell (
      .Q  (Q),
      .D  (start ? START : D),
      .CLK(CLK)
  );
endmodule
