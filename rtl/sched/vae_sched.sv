// Fixed-record rings, threshold buffer, allocator and lane formatter.
module vae_sched
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned N_LANES   = 7
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_run,
    input  logic      [        PHASE_W-1:0]               i_phase,
    input  crossing_t                                     i_crossing,
    input  logic                                          i_flush,
    input  out_cfg_t  [      N_MODULES-1:0]               i_out_cfg,
    input  logic      [          LAT_W-1:0]               i_out_latency,
    input  tag_t                                          i_enc_tag,
    input  werr_t                                         i_enc_werr,
    input  logic      [        LATENTS-1:0][LATENT_W-1:0] i_latents,
    input  tag_t                                          i_topn_tag,
    input  logic      [FIXED_WORDS_MAX-1:0][  LANE_W-1:0] i_topn_words,
    input  tag_t                                          i_th_tag,
    input  logic      [                4:0]               i_th_count,
    input  entry_t    [CELLS_PER_CYCLE-1:0]               i_th_entries,
    input  logic      [          SUM_W-1:0]               i_th_sum,
    output logic      [        N_LANES-1:0][  LANE_W-1:0] o_lane_data,
    output logic                                          o_lane_strobe,
    output logic      [      N_MODULES-1:0][    DESC_W:0] o_trunc,
    output logic      [                2:0]               o_fixed_discard,
    output logic                                          o_rpt_valid,
    output logic      [      N_MODULES-1:0]               o_rpt_fixed_late,
    output logic      [      N_MODULES-1:0]               o_rpt_fixed_missing,
    output logic      [      N_MODULES-1:0]               o_rpt_th_overdue,
    output logic      [      N_MODULES-1:0]               o_seu,
    output logic                                          o_seu_global
);

  crossing_t building;
  logic at_commit;

  assign building  = i_crossing + CROSS_W'(1);
  assign at_commit = i_run && (i_phase == PHASE_W'(PH_COMMIT));

  // FIXED RINGS
  logic bound;
  bx_t bound_bx;
  logic [N_MODULES-1:0] present;
  ring_ctrl_t [N_MODULES-1:0] entry;
  logic [N_MODULES-1:0][FIXED_WORDS_MAX-1:0][LANE_W-1:0] ring_words;
  logic [N_MODULES-1:0] ring_seu;
  logic ring_seu_global;

  vae_ring #(
      .N_MODULES(N_MODULES)
  ) u_ring (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_enc_tag      (i_enc_tag),
      .i_enc_werr     (i_enc_werr),
      .i_latents      (i_latents),
      .i_topn_tag     (i_topn_tag),
      .i_topn_words   (i_topn_words),
      .i_read_crossing(building),
      .i_read_latency (i_out_latency),
      .i_commit       (at_commit),
      .o_bound        (bound),
      .o_bound_bx     (bound_bx),
      .o_present      (present),
      .o_entry        (entry),
      .o_words        (ring_words),
      .o_fixed_discard(o_fixed_discard),
      .o_seu          (ring_seu),
      .o_seu_global   (ring_seu_global)
  );

  // THRESHOLD BUFFER
  logic commit;
  logic [N_MODULES-1:0][DESCRIPTORS-1:0][RECORD_WORDS_W-1:0] commit_remaining;
  logic [MOD_W-1:0] read_mod;
  logic [REGION_W-1:0] read_start;
  entry_t [TBUF_BANKS-1:0] read_data;
  th_desc_t [N_MODULES-1:0][DESCRIPTORS-1:0] desc;
  logic [N_MODULES-1:0][DESCRIPTORS-1:0][SUM_W-1:0] desc_sum;
  logic [N_MODULES-1:0][QUEUE_W-1:0] head;
  logic [N_MODULES-1:0][QUEUE_W-1:0] tail;
  logic [N_MODULES-1:0][PTR_W-1:0] write_ptr;
  logic [N_MODULES-1:0][PTR_W-1:0] read_ptr;
  logic [N_MODULES-1:0] push;
  logic [N_MODULES-1:0] write_drop;
  logic [N_MODULES-1:0] tbuf_seu;
  logic tbuf_seu_global;

  vae_tbuf #(
      .N_MODULES(N_MODULES)
  ) u_tbuf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_th_tag          (i_th_tag),
      .i_th_count        (i_th_count),
      .i_th_entries      (i_th_entries),
      .i_th_sum          (i_th_sum),
      .i_commit          (commit),
      .i_commit_remaining(commit_remaining),
      .i_read_mod        (read_mod),
      .i_read_start      (read_start),
      .o_read_data       (read_data),
      .o_desc            (desc),
      .o_desc_sum        (desc_sum),
      .o_head            (head),
      .o_tail            (tail),
      .o_wp              (write_ptr),
      .o_rp              (read_ptr),
      .o_push            (push),
      .o_write_drop      (write_drop),
      .o_seu             (tbuf_seu),
      .o_seu_global      (tbuf_seu_global)
  );

  // ALLOCATOR
  logic [N_MODULES-1:0][POOL_W-1:0] granted;
  logic [N_MODULES-1:0] truncated;
  logic [N_MODULES-1:0] cut;
  th_word_t [N_MODULES-1:0][POOL_MAX-1:0] words;
  th_desc_t [N_MODULES-1:0][CANDIDATES-1:0] record;
  logic [N_MODULES-1:0][CANDIDATES-1:0][SUM_W-1:0] record_sum;
  logic [N_MODULES-1:0][CANDIDATES-1:0][READ_SRC_W-1:0] source;
  logic [N_MODULES-1:0] alloc_seu;
  logic alloc_seu_global;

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
      .i_desc            (desc),
      .i_desc_sum        (desc_sum),
      .i_head            (head),
      .i_tail            (tail),
      .i_write_drop      (write_drop),
      .o_read_mod        (read_mod),
      .o_read_start      (read_start),
      .o_commit          (commit),
      .o_commit_remaining(commit_remaining),
      .o_granted         (granted),
      .o_truncated       (truncated),
      .o_cut             (cut),
      .o_words           (words),
      .o_record          (record),
      .o_record_sum      (record_sum),
      .o_source          (source),
      .o_trunc           (o_trunc),
      .o_seu             (alloc_seu),
      .o_seu_global      (alloc_seu_global)
  );

  // FORMATTER
  logic format_seu_global;

  vae_format #(
      .N_MODULES(N_MODULES),
      .N_LANES  (N_LANES)
  ) u_format (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (i_run),
      .i_flush            (i_flush),
      .i_phase            (i_phase),
      .i_crossing         (i_crossing),
      .i_out_cfg          (i_out_cfg),
      .i_out_latency      (i_out_latency),
      .i_bound            (bound),
      .i_bound_bx         (bound_bx),
      .i_present          (present),
      .i_entry            (entry),
      .i_fixed_words      (ring_words),
      .i_granted          (granted),
      .i_truncated        (truncated),
      .i_cut              (cut),
      .i_words            (words),
      .i_record           (record),
      .i_record_sum       (record_sum),
      .i_source           (source),
      .i_read_data        (read_data),
      .o_lane_data        (o_lane_data),
      .o_lane_strobe      (o_lane_strobe),
      .o_rpt_valid        (o_rpt_valid),
      .o_rpt_fixed_late   (o_rpt_fixed_late),
      .o_rpt_fixed_missing(o_rpt_fixed_missing),
      .o_rpt_th_overdue   (o_rpt_th_overdue),
      .o_seu_global       (format_seu_global)
  );

  assign o_seu = ring_seu | tbuf_seu | alloc_seu;
  assign o_seu_global = ring_seu_global || tbuf_seu_global || alloc_seu_global || format_seu_global;

  // ASSERTIONS
  a_strobe_period :
  assert property (@(posedge i_clk) !i_rst_n || !$past(o_lane_strobe) || !o_lane_strobe);

`ifndef SYNTHESIS
  // The checks below read submodule state by hierarchical name, which synthesis with kept
  // hierarchy refuses, so they are left out of synthesis.
  for (genvar m = 0; m < N_MODULES; m++) begin : g_check
    // Word conservation: every word pushed is sent, dropped with a flag, or
    // still queued. The counters exist only for the assertions.
    logic [15:0] pushed_r;
    logic [15:0] sent_r;
    logic [15:0] dropped_r;
    logic [15:0] queued;
    logic [15:0] dropping;

    always_comb begin
      queued   = '0;
      dropping = '0;
      for (int i = 0; i < DESCRIPTORS; i++) begin
        logic [DESC_W-1:0] position;
        position = DESC_W'(i) - head[m][DESC_W-1:0];
        if (QUEUE_W'(position) < (tail[m] - head[m])) begin
          queued = queued + 16'(desc[m][i].remaining);
          if ((commit && u_alloc.drop_q[m][i]) || i_flush)
            dropping = dropping + 16'(desc[m][i].remaining);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pushed_r  <= '0;
        sent_r    <= '0;
        dropped_r <= '0;
      end else begin
        if (push[m]) pushed_r <= pushed_r + 16'(record_words(u_tbuf.total));
        if (commit) sent_r <= sent_r + 16'(granted[m]);
        dropped_r <= dropped_r + dropping;
      end
    end

    a_words_conserved :
    assert property (@(posedge i_clk) !i_rst_n || (pushed_r == sent_r + dropped_r + queued));

    a_drop_flagged :
    assert property (@(posedge i_clk) !i_rst_n || (dropping == '0) || (o_trunc[m] != '0));

    a_region_kept :
    assert property (@(posedge i_clk) !i_rst_n
        || (((write_ptr[m] - read_ptr[m]) <= PTR_W'(REGION_ENTRIES))
        && ((tail[m] - head[m]) <= QUEUE_W'(DESCRIPTORS))));

    // threshold beats land in the crossing after their input crossing
    a_th_beat_timing :
    assert property (@(posedge i_clk) !i_rst_n || !i_th_tag.valid || i_flush
        || (32'(i_th_tag.mod) != m) || ((i_crossing == i_th_tag.crossing + CROSS_W'(1))
        && (i_phase == PHASE_W'(SLOT_CYCLES * m) + PHASE_W'(i_th_tag.slot_cycle))));
  end
`endif


  // QUEUE AGES
  // Records wait in input-crossing order and the oldest is at most one
  // crossing past its deadline, so no crossing difference in the allocator
  // wraps. A record is queued two crossings before the one being built.
  for (genvar m = 0; m < N_MODULES; m++) begin : g_age_check
    logic [QUEUE_W-1:0] count;
    logic [DESCRIPTORS-1:0] aged;
    logic [DESCRIPTORS-1:0] ordered;
    logic [DESCRIPTORS-1:0] spanned;
    crossing_t head_slack;

    assign count = tail[m] - head[m];
    assign head_slack = desc[m][head[m][DESC_W-1:0]].deadline - building + CROSS_W'(1);

    always_comb begin
      for (int o = 0; o < DESCRIPTORS; o++) begin
        logic [DESC_W-1:0] index;
        crossing_t age;
        crossing_t next_age;
        crossing_t span;
        index = head[m][DESC_W-1:0] + DESC_W'(o);
        age = building - desc[m][index].crossing;
        next_age = building - desc[m][index+DESC_W'(1)].crossing;
        span = desc[m][index].deadline - desc[m][index].crossing;
        aged[o] = (QUEUE_W'(o) >= count)
            || ((age >= CROSS_W'(2)) && (age <= CROSS_W'(L_MAX + TRUNC_SLACK + 1)));
        ordered[o] = (QUEUE_W'(o + 1) >= count) || (next_age <= age);
        spanned[o] = (QUEUE_W'(o) >= count) || ((span >= CROSS_W'(L_MIN + TRUNC_SLACK))
            && (span <= CROSS_W'(L_MAX + TRUNC_SLACK)));
      end
    end

    // A relock skips the commit that would drop a record at its deadline, so in the flush cycle
    // the head can be one crossing older than the bound. The flush empties the queue.
    a_queue_age :
    assert property (@(posedge i_clk) !i_rst_n || i_flush || (&aged));

    a_queue_order :
    assert property (@(posedge i_clk) !i_rst_n || (&ordered));

    a_deadline_span :
    assert property (@(posedge i_clk) !i_rst_n || (&spanned));

    // A relock boundary skips the commit that would have dropped an expired head, and the
    // flush in that cycle empties the queue instead.
    a_head_deadline :
    assert property (@(posedge i_clk) !i_rst_n || i_flush || (count == '0)
        || !head_slack[CROSS_W-1]);
  end

endmodule
