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
  // MACRO CHOICE
  localparam bit NARROW = WIDTH <= 39 && DEPTH <= 2048 && ADDR_W <= 11;
  localparam bit WIDE = !NARROW && WIDTH <= 256 && DEPTH <= 256 && ADDR_W <= 8;
  localparam int unsigned MACRO_WIDTH = WIDE ? 256 : 39;
  localparam int unsigned MACRO_ADDR_W = WIDE ? 8 : 11;

  logic [ MACRO_WIDTH-1:0] macro_rdata;
  logic [ MACRO_WIDTH-1:0] macro_wdata;
  logic [MACRO_ADDR_W-1:0] macro_addr;

  // The bits above WIDTH are written as zero and never read.
  assign macro_wdata = MACRO_WIDTH'(i_wdata);
  assign macro_addr  = MACRO_ADDR_W'(i_addr);

  // MACRO
  if (NARROW) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .rd_out (macro_rdata),
        .addr_in(macro_addr),
        .we_in  (i_we),
        .wd_in  (macro_wdata),
        .clk    (i_clk),
        .ce_in  (i_ce)
    );
  end else if (WIDE) begin : g_256x256
    fakeram7_256x256 u_macro (
        .rd_out (macro_rdata),
        .addr_in(macro_addr),
        .we_in  (i_we),
        .wd_in  (macro_wdata),
        .clk    (i_clk),
        .ce_in  (i_ce)
    );
  end else begin : g_too_large
    $error(
        "vae_ram_1rw: %0d x %0d fits neither fakeram7_2048x39 nor fakeram7_256x256", DEPTH, WIDTH
    );
  end

  assign o_rdata = macro_rdata[WIDTH-1:0];

`else
  // STORAGE
  localparam int unsigned DRAWS = (WIDTH + 31) / 32;

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic read;

  assign read = i_ce && !i_we;

  function automatic logic [WIDTH-1:0] noise();
    logic [WIDTH-1:0] value = '0;
    for (int unsigned draw = 0; draw < DRAWS; draw++) value = (value << 32) ^ WIDTH'($urandom);
    return value;
  endfunction

  // The output turns to random data in every cycle that follows no read, as the macro's does, so
  // a caller that uses a word later than the cycle after its read fails in simulation.
  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) mem_r[i_addr] <= i_wdata;
    if (read) rdata_r <= mem_r[i_addr];
    else rdata_r <= noise();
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
