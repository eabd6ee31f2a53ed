// Test plan cover points, placed inside the top level by bind.
module vae_tb_cover
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_psel,
    input logic i_penable,
    input logic o_pready,
    input logic o_pslverr,
    input logic o_irq,
    input logic strobe_err,
    input logic flush,
    input logic [N_MODULES-1:0] crc_err,
    input logic [N_MODULES-1:0] lock_loss,
    input logic [N_MODULES-1:0] bx_mismatch,
    input logic [N_MODULES-1:0] misaligned,
    input logic [N_MODULES-1:0][DESC_W:0] trunc,
    input logic [2:0] fixed_discard,
    input logic swap_refused,
    input logic scrub_fix,
    input logic scrub_pass,
    input logic scrub_dbe,
    input tag_t rec_tag,
    input werr_t rec_werr,
    input tag_t topn_tag,
    input tag_t th_tag,
    input logic [4:0] th_count,
    input logic seu_global,
    input logic [N_MODULES-1:0] seu_module
);

  logic [N_MODULES-1:0] trunc_any;

  for (genvar m = 0; m < N_MODULES; m++) begin : g_trunc
    assign trunc_any[m] = trunc[m] != '0;
  end

  default clocking @(posedge i_clk);
  endclocking

  // LINKS AND TIMER
  cp_strobe_error : cover property (disable iff (!i_rst_n) strobe_err);
  cp_relock_flush : cover property (disable iff (!i_rst_n) flush);
  cp_crc_error : cover property (disable iff (!i_rst_n) |crc_err);
  cp_lock_loss : cover property (disable iff (!i_rst_n) |lock_loss);
  cp_bx_mismatch : cover property (disable iff (!i_rst_n) |bx_mismatch);
  cp_misaligned : cover property (disable iff (!i_rst_n) |misaligned);

  // SELECTION AND THRESHOLD RECORDS
  cp_topn_twelve : cover property (disable iff (!i_rst_n)
      topn_tag.valid && topn_tag.top_n == TOPN_W'(TOPN_MAX) && !topn_tag.masked);
  cp_topn_one : cover property (disable iff (!i_rst_n)
      topn_tag.valid && topn_tag.top_n == TOPN_W'(1) && !topn_tag.masked);
  cp_threshold_full_beat : cover property (disable iff (!i_rst_n) th_tag.valid && th_count == 5'd16);
  cp_threshold_empty_beat : cover property (disable iff (!i_rst_n) th_tag.valid && th_count == 5'd0);
  cp_truncation : cover property (disable iff (!i_rst_n) |trunc_any);
  cp_truncation_two_modules : cover property (disable iff (!i_rst_n) $countones(trunc_any) >= 2);

  // SWAPS AND WEIGHTS
  cp_swap_refused : cover property (disable iff (!i_rst_n) swap_refused);
  cp_fixed_discard : cover property (disable iff (!i_rst_n) fixed_discard != '0);
  cp_scrub_fix : cover property (disable iff (!i_rst_n) scrub_fix);
  cp_scrub_pass : cover property (disable iff (!i_rst_n) scrub_pass);
  cp_scrub_double : cover property (disable iff (!i_rst_n) scrub_dbe);
  cp_record_single_error : cover property (disable iff (!i_rst_n)
      rec_tag.valid && rec_tag.mode == MODE_ENCODER && rec_werr.sbe && !rec_werr.dbe);
  cp_record_double_error : cover property (disable iff (!i_rst_n)
      rec_tag.valid && rec_tag.mode == MODE_ENCODER && rec_werr.dbe);

  // REGISTER PORT AND UPSETS
  cp_apb_stall : cover property (disable iff (!i_rst_n) i_psel && i_penable && !o_pready);
  cp_apb_error : cover property (disable iff (!i_rst_n) i_psel && i_penable && o_pready && o_pslverr);
  cp_apb_reset_held : cover property (i_psel && !i_rst_n ##1 i_psel && i_rst_n && !o_pready
                                      ##1 i_psel && i_penable && o_pready && o_pslverr);
  cp_irq : cover property (disable iff (!i_rst_n) o_irq);
  cp_seu_global : cover property (disable iff (!i_rst_n) seu_global);
  cp_seu_module : cover property (disable iff (!i_rst_n) |seu_module);

endmodule

bind vae_top vae_tb_cover #(
    .N_MODULES(N_MODULES)
) u_tb_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_psel       (i_psel),
    .i_penable    (i_penable),
    .o_pready     (o_pready),
    .o_pslverr    (o_pslverr),
    .o_irq        (o_irq),
    .strobe_err   (strobe_err),
    .flush        (flush),
    .crc_err      (crc_err),
    .lock_loss    (lock_loss),
    .bx_mismatch  (bx_mismatch),
    .misaligned   (misaligned),
    .trunc        (trunc),
    .fixed_discard(fixed_discard),
    .swap_refused (swap_refused),
    .scrub_fix    (scrub_fix),
    .scrub_pass   (scrub_pass),
    .scrub_dbe    (scrub_dbe),
    .rec_tag      (rec_tag),
    .rec_werr     (rec_werr),
    .topn_tag     (topn_tag),
    .th_tag       (th_tag),
    .th_count     (th_count),
    .seu_global   (seu_global),
    .seu_module   (seu_module)
);
