// Fixed-record rings and crossing ring, indexed by due crossing.
module vae_ring
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input  logic                                                              i_clk,
    input  logic                                                              i_rst_n,
    input  logic                                                              i_flush,
    input  tag_t                                                              i_enc_tag,
    input  werr_t                                                             i_enc_werr,
    input  logic       [        LATENTS-1:0][       LATENT_W-1:0]             i_latents,
    input  tag_t                                                              i_topn_tag,
    input  logic       [FIXED_WORDS_MAX-1:0][         LANE_W-1:0]             i_topn_words,
    input  crossing_t                                                         i_read_crossing,
    input  logic       [          LAT_W-1:0]                                  i_read_latency,
    input  logic                                                              i_commit,
    output logic                                                              o_bound,
    output bx_t                                                               o_bound_bx,
    output logic       [      N_MODULES-1:0]                                  o_present,
    output ring_ctrl_t [      N_MODULES-1:0]                                  o_entry,
    output logic       [      N_MODULES-1:0][FIXED_WORDS_MAX-1:0][LANE_W-1:0] o_words,
    output logic       [                2:0]                                  o_fixed_discard,
    output logic       [      N_MODULES-1:0]                                  o_seu,
    output logic                                                              o_seu_global
);

  // WRITE DECODE
  // Only the module, crossing, due, BX, mask and mode of a tag are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t   enc_tag;
  tag_t   topn_tag;
  werr_t  enc_werr;
  /* verilator lint_on UNUSEDSIGNAL */
  xring_t read_entry;

  assign enc_tag  = i_enc_tag;
  assign topn_tag = i_topn_tag;
  assign enc_werr = i_enc_werr;
  logic enc_write;
  logic topn_write;
  logic [RING_IDX_W-1:0] enc_index;
  logic [RING_IDX_W-1:0] topn_index;
  ring_ctrl_t enc_entry;
  xring_t enc_crossing_entry;

  assign enc_write = enc_tag.valid && !i_flush && (32'(enc_tag.mod) < N_MODULES);
  assign topn_write = topn_tag.valid && !i_flush && (32'(topn_tag.mod) < N_MODULES);
  assign enc_index = enc_tag.due[RING_IDX_W-1:0];
  assign topn_index = topn_tag.due[RING_IDX_W-1:0];

  assign enc_entry = '{
          valid: 1'b1,
          due: enc_tag.due,
          crossing: enc_tag.crossing,
          masked: enc_tag.masked,
          werr: enc_werr.dbe,
          mode: enc_tag.mode
      };
  assign enc_crossing_entry = '{
          valid: 1'b1,
          due: enc_tag.due,
          crossing: enc_tag.crossing,
          bx: enc_tag.bx
      };

  // READ DECODE
  // Only the input crossing exactly one read latency back is bound. The subtract sits outside the
  // entry multiplexers, so it runs beside the ring read rather than after it.
  logic [RING_IDX_W-1:0] read_index;
  crossing_t bound_crossing;

  assign read_index = i_read_crossing[RING_IDX_W-1:0];
  assign bound_crossing = i_read_crossing - CROSS_W'(i_read_latency);

  // MODULE RINGS
  ring_ctrl_t [N_MODULES-1:0][RING_DEPTH-1:0] ctrl_q;
  logic [N_MODULES-1:0][RING_DEPTH-1:0] ctrl_mismatch;
  logic [N_MODULES-1:0][RING_DEPTH-1:0][FIXED_WORDS_MAX-1:0][LANE_W-1:0] words_r;
  logic [N_MODULES-1:0] discard;
  logic [N_MODULES-1:0] entry_due;
  logic [N_MODULES-1:0] entry_aged;
  logic [N_MODULES-1:0] stale;
  logic [N_MODULES-1:0] stale_q;
  logic [N_MODULES-1:0] stale_mismatch;
  logic [N_MODULES-1:0] expire;

  for (genvar m = 0; m < N_MODULES; m++) begin : g_mod
    logic mod_enc_write;
    logic mod_topn_write;

    assign mod_enc_write = enc_write && (32'(enc_tag.mod) == m);
    assign mod_topn_write = topn_write && (32'(topn_tag.mod) == m);

    // An entry still holding a fixed record of an older input crossing with
    // the same due crossing is being displaced by a latency decrease.
    assign discard[m] = mod_enc_write && ctrl_q[m][enc_index].valid
        && (ctrl_q[m][enc_index].due == enc_tag.due)
        && ($signed(
        enc_tag.crossing - ctrl_q[m][enc_index].crossing
    ) > 0) &&
        ((ctrl_q[m][enc_index].mode == MODE_ENCODER) || (ctrl_q[m][enc_index].mode == MODE_TOPN));

    for (genvar e = 0; e < RING_DEPTH; e++) begin : g_entry
      logic load;
      logic write_here;
      logic expire_here;
      ring_ctrl_t next;

      assign write_here = mod_enc_write && (enc_index == RING_IDX_W'(e));
      assign expire_here = expire[m] && (read_index == RING_IDX_W'(e));
      assign load = i_flush || write_here || expire_here;
      assign next = write_here ? enc_entry : '0;

      vae_tmr_reg #(
          .WIDTH($bits(ring_ctrl_t))
      ) u_ctrl (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_load    (load),
          .i_d       (next),
          .o_q       (ctrl_q[m][e]),
          .o_mismatch(ctrl_mismatch[m][e])
      );

      // ring payload
      always_ff @(posedge i_clk) begin
        if (write_here && (enc_tag.mode == MODE_ENCODER)) begin
          words_r[m][e] <= '0;
          words_r[m][e][0] <= i_latents[7:0];
          words_r[m][e][1] <= i_latents[15:8];
        end else if (mod_topn_write && (topn_index == RING_IDX_W'(e))) begin
          words_r[m][e] <= i_topn_words;
        end
      end
    end

    // READ
    assign o_entry[m] = ctrl_q[m][read_index];
    assign o_words[m] = words_r[m][read_index];
    assign entry_due[m] = o_entry[m].valid && (o_entry[m].due == i_read_crossing);
    assign entry_aged[m] = o_entry[m].crossing == bound_crossing;
    assign o_present[m] = o_bound && entry_due[m] && entry_aged[m];

    // UNBOUND RECORDS
    // A fixed record due in the crossing being read but of another age was left by a latency
    // decrease and not replaced. Its flag is registered in the cycle before the commit to keep the
    // ring read off the count path. Nothing writes the read index in those two cycles, because a
    // record due in the read crossing is written at least four crossings before it and a record
    // due 16 crossings later is written after it starts.
    assign stale[m] = entry_due[m] && !entry_aged[m]
        && ((o_entry[m].mode == MODE_ENCODER) || (o_entry[m].mode == MODE_TOPN));

    vae_tmr_reg #(
        .WIDTH(1)
    ) u_stale (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (1'b1),
        .i_d       (stale[m]),
        .o_q       (stale_q[m]),
        .o_mismatch(stale_mismatch[m])
    );

    assign expire[m] = i_commit && !i_flush && stale_q[m];

    assign o_seu[m]  = (|ctrl_mismatch[m]) || stale_mismatch[m];
  end

  // CROSSING RING
  xring_t [RING_DEPTH-1:0] cross_q;
  logic   [RING_DEPTH-1:0] cross_mismatch;
  for (genvar e = 0; e < RING_DEPTH; e++) begin : g_cross
    logic   load;
    xring_t next;

    assign load = i_flush || (enc_write && (enc_index == RING_IDX_W'(e)));
    assign next = i_flush ? '0 : enc_crossing_entry;

    vae_tmr_reg #(
        .WIDTH($bits(xring_t))
    ) u_cross (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (load),
        .i_d       (next),
        .o_q       (cross_q[e]),
        .o_mismatch(cross_mismatch[e])
    );
  end

  assign read_entry = cross_q[read_index];
  assign o_bound = read_entry.valid && (read_entry.due == i_read_crossing)
      && (read_entry.crossing == bound_crossing);
  assign o_bound_bx = read_entry.bx;

  always_comb begin
    o_fixed_discard = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      o_fixed_discard = o_fixed_discard + 3'(discard[m]) + 3'(expire[m]);
    end
  end

  assign o_seu_global = |cross_mismatch;

  // ASSERTIONS
  a_due_ahead :
  assert property (@(posedge i_clk) !i_rst_n || !enc_write || (($signed(
      enc_tag.due - enc_tag.crossing
  ) >= $signed(
      CROSS_W'(L_MIN)
  )) && ($signed(
      enc_tag.due - enc_tag.crossing
  ) <= $signed(
      CROSS_W'(L_MAX)
  ))));

  a_one_discard :
  assert property (@(posedge i_clk) !i_rst_n || $onehot0(discard));

  a_discard_sum :
  assert property (@(posedge i_clk) !i_rst_n || (32'(o_fixed_discard) <= N_MODULES + 1));

  a_bound_age :
  assert property (@(posedge i_clk) !i_rst_n || !o_bound
      || (i_read_crossing - read_entry.crossing == CROSS_W'(i_read_latency)));

  for (genvar m = 0; m < N_MODULES; m++) begin : g_check
    a_present_age :
    assert property (@(posedge i_clk) !i_rst_n || !o_present[m] || (o_entry[m].valid
        && (i_read_crossing - o_entry[m].crossing == CROSS_W'(i_read_latency))));

    // the flag registered a cycle ahead still describes the entry it clears
    a_expire_stale :
    assert property (@(posedge i_clk) !i_rst_n || !expire[m] || (stale[m] && !o_present[m]));

    a_expire_unwritten :
    assert property (@(posedge i_clk) !i_rst_n || !expire[m] || !enc_write
        || (32'(enc_tag.mod) != m) || (enc_index != read_index));

    // verilog_format: off
    a_expire_cleared: assert property (@(posedge i_clk)
        !i_rst_n || !$past(i_rst_n) || !$past(expire[m]) || !ctrl_q[m][$past(read_index)].valid);
    // verilog_format: on
  end

endmodule
