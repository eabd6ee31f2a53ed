// Top-N sorting network and threshold compaction over the cell stream.
module vae_select
  import vae_pkg::*;
  import vae_select_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_flush,
    input  tag_t                                     i_tag,
    input  logic   [CELLS_PER_CYCLE-1:0][CELL_W-1:0] i_cells,
    output tag_t                                     o_topn_tag,
    output logic   [FIXED_WORDS_MAX-1:0][LANE_W-1:0] o_topn_words,
    output tag_t                                     o_th_tag,
    output logic   [                4:0]             o_th_count,
    output entry_t [CELLS_PER_CYCLE-1:0]             o_th_entries,
    output logic   [          SUM_W-1:0]             o_th_sum,
    output logic                                     o_seu_global
);

  localparam int unsigned TAG_W = $bits(tag_t);
  localparam int unsigned INDEX_W = $clog2(CELLS_PER_CYCLE);
  localparam int unsigned STAGES = 5;
  localparam int unsigned STAGE_A = 0;
  localparam int unsigned STAGE_C = 2;
  localparam int unsigned STAGE_D = 3;
  localparam int unsigned STAGE_E = 4;
  localparam int unsigned LATENCY = 6;
  localparam logic [1:0] LAST_SLOT = 2'(SLOT_CYCLES - 1);

  logic accept;
  tag_t [STAGES-1:0] tag_nxt;
  tag_t [STAGES-1:0] tag_r;
  logic [STAGES-1:0] tag_mismatch;

  logic [CELLS_PER_CYCLE-1:0][CELL_W-1:0] cells_r;
  beat_keys_t keys;

  logic topn_load;
  logic topn_first;
  logic topn_emit;
  logic [TOPN_W-1:0] topn_count;
  tag_t topn_tag_nxt;
  tag_t topn_tag_r;
  logic topn_mismatch;

  logic th_accumulate;
  logic th_first;
  logic th_keep;
  logic th_last;
  tag_t th_tag_nxt;
  tag_t th_tag_r;
  logic th_mismatch;

  // BEAT ACCEPT
  // A beat after slot cycle 0 is taken only if its predecessor was taken one cycle earlier, so
  // the rest of a module cut by a flush is dropped rather than leaving as a partial record.
  assign accept = i_tag.valid && !i_flush && (i_tag.slot_cycle == 2'd0
      || (tag_r[STAGE_A].valid && tag_r[STAGE_A].mod == i_tag.mod
      && tag_r[STAGE_A].slot_cycle + 2'd1 == i_tag.slot_cycle));

  // TAG PIPELINE
  always_comb begin
    tag_nxt[STAGE_A] = i_tag;
    tag_nxt[STAGE_A].valid = accept;
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      tag_nxt[stage] = tag_r[stage-1];
      tag_nxt[stage].valid = tag_r[stage-1].valid && !i_flush;
    end
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_tag
    vae_tmr_reg #(
        .WIDTH(TAG_W)
    ) u_tag (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (1'b1),
        .i_d       (tag_nxt[stage]),
        .o_q       (tag_r[stage]),
        .o_mismatch(tag_mismatch[stage])
    );
  end

  // CELL KEYS
  always_ff @(posedge i_clk) begin
    cells_r <= i_cells;
  end

  always_comb begin
    for (int unsigned n = 0; n < CELLS_PER_CYCLE; n++) begin
      keys[n].value = cells_r[n];
      keys[n].addr  = {tag_r[STAGE_A].slot_cycle, INDEX_W'(n)};
    end
  end

  // TOP-N
  assign topn_load = tag_r[STAGE_D].valid && tag_r[STAGE_D].mode == MODE_TOPN;
  assign topn_first = tag_r[STAGE_D].slot_cycle == 2'd0;
  assign topn_emit = tag_r[STAGE_E].valid && tag_r[STAGE_E].mode == MODE_TOPN
      && tag_r[STAGE_E].slot_cycle == LAST_SLOT && !i_flush;
  assign topn_count = tag_r[STAGE_E].masked ? '0 : tag_r[STAGE_E].top_n;

  vae_topn u_topn (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_keys (keys),
      .i_load (topn_load),
      .i_first(topn_first),
      .i_emit (topn_emit),
      .i_count(topn_count),
      .o_words(o_topn_words)
  );

  assign topn_tag_nxt = topn_emit ? tag_r[STAGE_E] : '0;

  vae_tmr_reg #(
      .WIDTH(TAG_W)
  ) u_topn_tag (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (topn_tag_nxt),
      .o_q       (topn_tag_r),
      .o_mismatch(topn_mismatch)
  );

  assign o_topn_tag = topn_tag_r;

  // THRESHOLD
  assign th_accumulate = tag_r[STAGE_C].valid;
  assign th_first = tag_r[STAGE_C].slot_cycle == 2'd0;
  assign th_keep = tag_r[STAGE_E].valid && tag_r[STAGE_E].mode == MODE_THRESHOLD
      && !tag_r[STAGE_E].masked && !i_flush;
  assign th_last = tag_r[STAGE_E].slot_cycle == LAST_SLOT;

  vae_thresh u_thresh (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_keys      (keys),
      .i_threshold (tag_r[STAGE_A].threshold),
      .i_accumulate(th_accumulate),
      .i_first     (th_first),
      .i_keep      (th_keep),
      .i_last      (th_last),
      .o_count     (o_th_count),
      .o_entries   (o_th_entries),
      .o_sum       (o_th_sum)
  );

  assign th_tag_nxt = th_keep ? tag_r[STAGE_E] : '0;

  vae_tmr_reg #(
      .WIDTH(TAG_W)
  ) u_th_tag (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (th_tag_nxt),
      .o_q       (th_tag_r),
      .o_mismatch(th_mismatch)
  );

  assign o_th_tag = th_tag_r;

  // SEU
  assign o_seu_global = |tag_mismatch || topn_mismatch || th_mismatch;

  // ASSERTIONS
  // Stage E holds what stage D held one cycle earlier, and a flush clears both.
  a_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_r[STAGE_D].valid && tag_r[STAGE_D].slot_cycle != 2'd0
    |-> tag_r[STAGE_E].valid && tag_r[STAGE_E].mod == tag_r[STAGE_D].mod
    && tag_r[STAGE_E].slot_cycle + 2'd1 == tag_r[STAGE_D].slot_cycle);

  a_topn_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    accept && i_tag.mode == MODE_TOPN && i_tag.slot_cycle == LAST_SLOT
    |-> ##LATENCY o_topn_tag.valid);

  a_th_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    accept && i_tag.mode == MODE_THRESHOLD && !i_tag.masked |-> ##LATENCY o_th_tag.valid);

  a_topn_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_topn_tag.valid |-> o_topn_tag.mode == MODE_TOPN && o_topn_tag.slot_cycle == LAST_SLOT);

  a_topn_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_topn_tag.valid |=> !o_topn_tag.valid);

  a_th_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_th_tag.valid |-> o_th_tag.mode == MODE_THRESHOLD && !o_th_tag.masked);

  a_th_sum_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_th_sum != '0 |-> o_th_tag.valid && o_th_tag.slot_cycle == LAST_SLOT);

  a_th_count_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_th_tag.valid |-> o_th_count == '0);

endmodule
