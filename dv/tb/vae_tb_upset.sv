// Upset hook placed inside every triplicated register by bind.
`ifndef VAE_TB_NO_UPSET
module vae_tb_upset
  import vae_tb_pkg::*;
#(
    parameter int unsigned WIDTH = 1
) ();

  int unsigned index;

  initial index = upset_register(WIDTH, $sformatf("%m"));

  // FLIP ONE COPY
  // The upward reference reaches copy_r of the enclosing vae_tmr_reg. The
  // write comes from a second process on purpose: it models the upset, and
  // the register repairs the copy at its next rising edge.
  always @(upset_request) begin
    if (upset_target == int'(index)) begin
      vae_tmr_reg.copy_r[upset_copy][upset_bit] = ~vae_tmr_reg.copy_r[upset_copy][upset_bit];
      upset_done++;
    end
  end

endmodule

bind vae_tmr_reg vae_tb_upset #(.WIDTH(WIDTH)) u_tb_upset ();
`endif
