// Triplicated tag and weight-error pipeline of the encoder stages.
module vae_tag_pipe
  import vae_pkg::*;
#(
    parameter int unsigned DEPTH = 1
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_flush,
    input  tag_t            i_tag,
    input  logic  [DEPTH:1] i_keep,     // stage s loads an empty beat when low
    input  werr_t [DEPTH:1] i_werr,     // flags that join the beat entering stage s
    output tag_t  [DEPTH:1] o_tag,
    output werr_t [DEPTH:1] o_werr,
    output logic            o_mismatch
);

  localparam int unsigned STAGE_W = $bits(werr_t) + $bits(tag_t);

  logic [DEPTH:1] stage_mismatch;

  for (genvar s = 1; s <= DEPTH; s++) begin : g_stage
    tag_t tag_in;
    werr_t werr_in;
    logic [STAGE_W-1:0] stage_d;

    if (s == 1) begin : g_first
      assign tag_in  = i_tag;
      assign werr_in = i_werr[s];
    end else begin : g_next
      assign tag_in  = o_tag[s-1];
      assign werr_in = o_werr[s-1] | i_werr[s];
    end

    assign stage_d = (i_flush || !i_keep[s]) ? '0 : {werr_in, tag_in};

    vae_tmr_reg #(
        .WIDTH(STAGE_W)
    ) u_tag (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (1'b1),
        .i_d       (stage_d),
        .o_q       ({o_werr[s], o_tag[s]}),
        .o_mismatch(stage_mismatch[s])
    );
  end

  assign o_mismatch = |stage_mismatch;

  // ASSERTIONS
  a_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> o_tag == '0 && o_werr == '0);
  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_keep[1] |=> o_tag[1] == '0 && o_werr[1] == '0);

endmodule
