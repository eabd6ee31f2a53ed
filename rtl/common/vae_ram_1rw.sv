// One-port RAM wrapper, an ASAP7 macro in synthesis and a flop model in simulation.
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
    output logic [ WIDTH-1:0] o_rdata   // valid in the cycle after the read only
);

`ifdef VAE_ASAP7_MACROS
  // MACRO
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned MACRO_ADDR_W = 11;

  if (WIDTH > MACRO_WIDTH || DEPTH > MACRO_DEPTH || ADDR_W > MACRO_ADDR_W) begin : g_too_large
    $error("vae_ram_1rw: %0d x %0d does not fit fakeram7_2048x39", DEPTH, WIDTH);
  end

  logic [MACRO_WIDTH-1:0] macro_rdata;

  fakeram7_2048x39 u_macro (
      .rd_out (macro_rdata),
      .addr_in(MACRO_ADDR_W'(i_addr)),
      .we_in  (i_we),
      .wd_in  (MACRO_WIDTH'(i_wdata)),
      .clk    (i_clk),
      .ce_in  (i_ce)
  );

  assign o_rdata = macro_rdata[WIDTH-1:0];

`else
  // STORAGE
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic read;

  assign read = i_ce && !i_we;

  // The output turns to random data in every cycle that follows no read, as the macro's does, so
  // a caller that uses a word later than the cycle after its read fails in simulation.
  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) mem_r[i_addr] <= i_wdata;
    if (read) rdata_r <= mem_r[i_addr];
    else rdata_r <= WIDTH'({$urandom, $urandom});
  end

  assign o_rdata = rdata_r;
`endif

  // ASSERTIONS
  // Each check skips the first edge because the callers' control state only clears there.
  a_addr_range :
  assert property (@(posedge i_clk) ##1 (!i_ce || 32'(i_addr) < DEPTH));
  a_enable_known :
  assert property (@(posedge i_clk) ##1 (!$isunknown(i_ce) && (!i_ce || !$isunknown(i_we))));

endmodule
