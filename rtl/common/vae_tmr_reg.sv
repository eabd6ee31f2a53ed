// Triplicated register with majority vote and refresh.
module vae_tmr_reg #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_load,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q,
    output logic             o_mismatch
);

  (* keep *) logic [WIDTH-1:0] copy_r[3];
  logic [WIDTH-1:0] copy_nxt;

  assign copy_nxt = i_load ? i_d : o_q;

  // The copies share one input, so synthesis merges them unless the flops themselves carry keep.
  // Yosys gives the flops the attributes of their always block, and the whole-array write keeps
  // copy_r from being read as a memory, which would drop them.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) copy_r <= '{default: RESET_VALUE};
    else copy_r <= '{default: copy_nxt};
  end

  vae_tmr_vote #(
      .WIDTH(WIDTH)
  ) u_vote (
      .i_copy_a  (copy_r[0]),
      .i_copy_b  (copy_r[1]),
      .i_copy_c  (copy_r[2]),
      .o_q       (o_q),
      .o_mismatch(o_mismatch)
  );

  // ASSERTIONS
  // Written as single expressions over $past so that the formal flow can read them as well.
  // verilog_format: off
  a_load: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || !$past(i_load) || o_q == $past(i_d));
  a_hold: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || $past(i_load) || o_q == $past(o_q));
  a_reset: assert property (@(posedge i_clk)
      !i_rst_n || $past(i_rst_n) || o_q == RESET_VALUE);
  // verilog_format: on

endmodule
