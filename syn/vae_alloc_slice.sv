// Allocator behind the threshold buffer's queue state, loaded through a narrow port, for layout.
module vae_alloc_slice
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned N_LANES   = 7
) (
    input  logic                                                           i_clk,
    input  logic                                                           i_rst_n,
    input  logic                                                           i_load,
    input  logic                                                           i_load_pointers,
    input  logic      [    MOD_W-1:0]                                      i_load_mod,
    input  logic      [   DESC_W-1:0]                                      i_load_index,
    input  th_desc_t                                                       i_load_desc,
    input  logic      [    SUM_W-1:0]                                      i_load_sum,
    input  logic      [  QUEUE_W-1:0]                                      i_load_head,
    input  logic      [  QUEUE_W-1:0]                                      i_load_tail,
    input  logic                                                           i_run,
    input  logic      [  PHASE_W-1:0]                                      i_phase,
    input  crossing_t                                                      i_crossing,
    input  logic                                                           i_flush,
    input  out_cfg_t  [N_MODULES-1:0]                                      i_out_cfg,
    input  logic      [N_MODULES-1:0]                                      i_write_drop,
    output logic      [    MOD_W-1:0]                                      o_read_mod,
    output logic      [ REGION_W-1:0]                                      o_read_start,
    output logic                                                           o_commit,
    output logic      [N_MODULES-1:0][DESCRIPTORS-1:0][RECORD_WORDS_W-1:0] o_commit_remaining,
    output logic      [N_MODULES-1:0][     POOL_W-1:0]                     o_granted,
    output logic      [N_MODULES-1:0]                                      o_truncated,
    output logic      [N_MODULES-1:0]                                      o_cut,
    output th_word_t  [N_MODULES-1:0][   POOL_MAX-1:0]                     o_words,
    output th_desc_t  [N_MODULES-1:0][ CANDIDATES-1:0]                     o_record,
    output logic      [N_MODULES-1:0][ CANDIDATES-1:0][         SUM_W-1:0] o_record_sum,
    output logic      [N_MODULES-1:0][ CANDIDATES-1:0][    READ_SRC_W-1:0] o_source,
    output logic      [N_MODULES-1:0][       DESC_W:0]                     o_trunc,
    output logic      [N_MODULES-1:0]                                      o_seu,
    output logic                                                           o_seu_global
);

  // QUEUE STATE
  // These registers stand for the descriptor, sum and pointer registers of vae_tbuf, so the scan
  // and the truncation count start at a flop as they do in the design. They are loaded one
  // descriptor at a time, because wide input ports straight into these flops needed thousands of
  // hold buffers in layout. The other ports meet logic on the far side and keep the port budgets
  // of the SDC.
  th_desc_t [N_MODULES-1:0][DESCRIPTORS-1:0] desc_r;
  logic [N_MODULES-1:0][DESCRIPTORS-1:0][SUM_W-1:0] desc_sum_r;  // no reset, as in vae_tbuf
  logic [N_MODULES-1:0][QUEUE_W-1:0] head_r;
  logic [N_MODULES-1:0][QUEUE_W-1:0] tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_r <= '0;
      head_r <= '0;
      tail_r <= '0;
    end else begin
      for (int m = 0; m < N_MODULES; m++) begin
        if (i_load && (i_load_mod == MOD_W'(m))) desc_r[m][i_load_index] <= i_load_desc;
        if (i_load_pointers && (i_load_mod == MOD_W'(m))) begin
          head_r[m] <= i_load_head;
          tail_r[m] <= i_load_tail;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < N_MODULES; m++) begin
      if (i_load && (i_load_mod == MOD_W'(m))) desc_sum_r[m][i_load_index] <= i_load_sum;
    end
  end

  // ALLOCATOR
  vae_alloc #(
      .N_MODULES(N_MODULES),
      .N_LANES  (N_LANES)
  ) u_alloc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_run             (i_run),
      .i_phase           (i_phase),
      .i_crossing        (i_crossing),
      .i_flush           (i_flush),
      .i_out_cfg         (i_out_cfg),
      .i_desc            (desc_r),
      .i_desc_sum        (desc_sum_r),
      .i_head            (head_r),
      .i_tail            (tail_r),
      .i_write_drop      (i_write_drop),
      .o_read_mod        (o_read_mod),
      .o_read_start      (o_read_start),
      .o_commit          (o_commit),
      .o_commit_remaining(o_commit_remaining),
      .o_granted         (o_granted),
      .o_truncated       (o_truncated),
      .o_cut             (o_cut),
      .o_words           (o_words),
      .o_record          (o_record),
      .o_record_sum      (o_record_sum),
      .o_source          (o_source),
      .o_trunc           (o_trunc),
      .o_seu             (o_seu),
      .o_seu_global      (o_seu_global)
  );

  // ASSERTIONS
  // A load for a module past N_MODULES would be dropped without notice.
  a_load_mod :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_load || i_load_pointers) |-> (32'(i_load_mod) < N_MODULES));

  for (genvar m = 0; m < N_MODULES; m++) begin : g_check
    a_queue_bound :
    assert property (@(posedge i_clk) !i_rst_n || ((tail_r[m] - head_r[m]) <= QUEUE_W'(DESCRIPTORS)));
  end

endmodule
