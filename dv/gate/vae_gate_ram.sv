// Behavioural fakeram7_2048x39 and fakeram7_256x256 for the gate-level checks, in place of the PDK's
// Verilog views.

// Every macro instance registers here, and a testbench arms the checks once
// the macro pins must be known.
package vae_gate_ram_pkg;

  int unsigned ram_instances;
  bit ram_armed;
  int unsigned ram_unknown_edges;  // armed edges with an unknown enable, write enable or address
  string ram_first_unknown;

endpackage

// A write stores the whole word, where the PDK's views store the OR of the new
// word and the old one.
module vae_gate_ram
  import vae_gate_ram_pkg::*;
#(
    parameter int unsigned BITS   = 39,
    parameter int unsigned WORDS  = 2048,
    parameter int unsigned ADDR_W = 11
) (
    output reg [  BITS-1:0] rd_out,
    input      [ADDR_W-1:0] addr_in,
    input                   we_in,
    input      [  BITS-1:0] wd_in,
    input                   clk,
    input                   ce_in
);
  timeunit 1ns; timeprecision 10ps;

  reg [BITS-1:0] mem_r[WORDS];
  int seed;
  int unsigned instance_index;

  // INPUT LATCH
  // The pins pass a latch that is open while clk is low, so a rising edge
  // takes the values from before it. A zero-delay flop driving a pin
  // straight would otherwise race the edge that clocks it.
  reg ce_l;
  reg we_l;
  reg [ADDR_W-1:0] addr_l;
  reg [BITS-1:0] wd_l;

  always @* begin
    if (clk === 1'b0) begin
      ce_l   = ce_in;
      we_l   = we_in;
      addr_l = addr_in;
      wd_l   = wd_in;
    end
  end

  function automatic logic [BITS-1:0] draw();
    logic [BITS-1:0] value = '0;
    for (int part = 0; part < int'((BITS + 31) / 32); part++) value = BITS'({value, $random(seed)});
    return value;
  endfunction

  // START CONTENTS
  // Each instance has its own stream, drawn from +ram_seed and its
  // registration order.
  initial begin
    int base;
    if (!$value$plusargs("ram_seed=%d", base)) base = 1;
    instance_index = ram_instances;
    ram_instances++;
    seed = base ^ int'(instance_index * 32'h9E37_79B9);
    for (int address = 0; address < int'(WORDS); address++) mem_r[address] = draw();
    rd_out = draw();
  end

  // ONE EDGE
  // The output reads random data after every cycle without a read, as the
  // RTL model of the RAM wrapper does. An unknown pin before the testbench
  // arms the checks only leaves the contents as they are.
  always @(posedge clk) begin
    if ((ce_l !== 1'b0) && (ce_l !== 1'b1 || ^{we_l, addr_l} === 1'bx)) begin
      if (ram_armed) begin
        if (ram_unknown_edges == 0)
          ram_first_unknown = $sformatf("%m at %0t ns: ce_in %b we_in %b addr_in %h", $time, ce_l, we_l, addr_l);
        ram_unknown_edges++;
        if (we_l !== 1'b0 && ^addr_l === 1'bx)
          for (int address = 0; address < int'(WORDS); address++) mem_r[address] <= 'x;
        else if (we_l !== 1'b0) mem_r[addr_l] <= 'x;
        rd_out <= 'x;
      end else begin
        rd_out <= draw();
      end
    end else if (ce_l && we_l) begin
      mem_r[addr_l] <= wd_l;
      rd_out <= draw();
    end else if (ce_l) begin
      rd_out <= mem_r[addr_l];
    end else begin
      rd_out <= draw();
    end
  end

endmodule

// The pin names are those of the macros (syn/fakeram7_*_ports.v), so the
// netlist instances bind to these models unchanged.
module fakeram7_2048x39 (
    output [38:0] rd_out,
    input  [10:0] addr_in,
    input         we_in,
    input  [38:0] wd_in,
    input         clk,
    input         ce_in
);
  timeunit 1ns; timeprecision 10ps;

  vae_gate_ram #(
      .BITS  (39),
      .WORDS (2048),
      .ADDR_W(11)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule

module fakeram7_256x256 (
    output [255:0] rd_out,
    input  [  7:0] addr_in,
    input          we_in,
    input  [255:0] wd_in,
    input          clk,
    input          ce_in
);
  timeunit 1ns; timeprecision 10ps;

  vae_gate_ram #(
      .BITS  (256),
      .WORDS (256),
      .ADDR_W(8)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule
