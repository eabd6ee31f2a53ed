// One-read one-write RAM wrapper with a flop model.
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

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] rdata_r;

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (i_we) mem_r[i_waddr] <= i_wdata;
    rdata_r <= rdata;
  end

  // READ
  // An AND-OR mux, because an indexed read of a depth below a power of two pads with unknowns.
  always_comb begin
    rdata = '0;
    for (int unsigned word = 0; word < DEPTH; word++) begin
      rdata |= mem_r[word] & {WIDTH{i_raddr == ADDR_W'(word)}};
    end
  end

  assign o_rdata = rdata_r;

  // ASSERTIONS
  // Each check skips the first edge because the callers' control state only clears there.
  a_waddr_range :
  assert property (@(posedge i_clk) ##1 (!i_we || 32'(i_waddr) < DEPTH));
  a_raddr_range :
  assert property (@(posedge i_clk) ##1 (32'(i_raddr) < DEPTH));

endmodule
