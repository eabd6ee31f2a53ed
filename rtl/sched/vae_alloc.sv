// Threshold allocator: deadline drops, guarantee, deficit round robin, fill and send lists.
module vae_alloc
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned N_LANES   = 7
) (
    input  logic                                                           i_clk,
    input  logic                                                           i_rst_n,
    input  logic                                                           i_run,
    input  logic      [  PHASE_W-1:0]                                      i_phase,
    input  crossing_t                                                      i_crossing,
    input  logic                                                           i_flush,
    input  out_cfg_t  [N_MODULES-1:0]                                      i_out_cfg,
    input  th_desc_t  [N_MODULES-1:0][DESCRIPTORS-1:0]                     i_desc,
    input  logic      [N_MODULES-1:0][DESCRIPTORS-1:0][         SUM_W-1:0] i_desc_sum,
    input  logic      [N_MODULES-1:0][    QUEUE_W-1:0]                     i_head,
    input  logic      [N_MODULES-1:0][    QUEUE_W-1:0]                     i_tail,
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

  localparam int unsigned ELIG_W = 4;  // eligible words, saturated above any grant
  localparam int unsigned LIST_W = 7;

  crossing_t building;
  logic at_scan;
  logic at_fetch;
  logic at_plan;
  logic at_fill;
  logic at_extra;
  logic at_commit;

  assign building  = i_crossing + CROSS_W'(1);
  assign at_scan   = i_run && (i_phase == PHASE_W'(PH_SCAN));
  assign at_fetch  = i_run && (i_phase == PHASE_W'(PH_FETCH));
  assign at_plan   = i_run && (i_phase == PHASE_W'(PH_PLAN));
  assign at_fill   = i_run && (i_phase == PHASE_W'(PH_FILL));
  assign at_extra  = i_run && (i_phase == PHASE_W'(PH_EXTRA));
  assign at_commit = i_run && (i_phase == PHASE_W'(PH_COMMIT)) && !i_flush;

  // OUTPUT SETTINGS
  logic [N_MODULES-1:0] taking_part;
  logic [POOL_W-1:0] pool;

  always_comb begin
    logic [4:0] fixed_total;
    fixed_total = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      taking_part[m] = i_out_cfg[m].mode == MODE_THRESHOLD;
      fixed_total = fixed_total + 5'(fixed_words(i_out_cfg[m].mode, i_out_cfg[m].top_n));
    end
    pool = (fixed_total < 5'(N_LANES)) ? POOL_W'(5'(N_LANES - 1) - fixed_total) : '0;
  end

  // PERSISTENT STATE
  logic [N_MODULES-1:0] write_pending_q;
  logic [N_MODULES-1:0] cut_pending_q;
  logic [N_MODULES-1:0] was_threshold_q;
  drr_mod_t [N_MODULES-1:0] drr_q;
  logic [MOD_W-1:0] ptr_q;

  // SCAN
  // Per descriptor: pending, dropped by deadline or mode leave, eligible. The mode check of
  // eligibility is applied last, to the sum and the candidates.
  logic [N_MODULES-1:0][DESCRIPTORS-1:0] pending;
  logic [N_MODULES-1:0][DESCRIPTORS-1:0] drop;
  logic [N_MODULES-1:0][ELIG_W-1:0] elig_words;
  logic [N_MODULES-1:0][CANDIDATES-1:0][DESC_W-1:0] cand_index;
  logic [N_MODULES-1:0][CANDIDATES-1:0] cand_valid;

  logic [N_MODULES-1:0][DESCRIPTORS-1:0] ready;  // eligible before the mode check
  logic [N_MODULES-1:0][DESCRIPTORS-1:0][DESC_W-1:0] position;
  logic [N_MODULES-1:0][DESC_W:0] pending_count;

  // The word sum matters only up to POOL_MAX, so each node of its tree keeps the low bits and a
  // flag for a sum of 1 << SUM_LOW_W or more, to keep the adders short.
  localparam int unsigned SUM_LOW_W = $clog2(POOL_MAX + 1);

  function automatic logic [SUM_LOW_W:0] add_words(input logic [SUM_LOW_W:0] a,
                                                   input logic [SUM_LOW_W:0] b);
    logic [SUM_LOW_W:0] low;
    low = {1'b0, a[SUM_LOW_W-1:0]} + {1'b0, b[SUM_LOW_W-1:0]};
    return {a[SUM_LOW_W] | b[SUM_LOW_W] | low[SUM_LOW_W], low[SUM_LOW_W-1:0]};
  endfunction

  always_comb begin
    for (int m = 0; m < N_MODULES; m++) begin
      logic [QUEUE_W-1:0] count;
      logic leave;
      logic [8:0] total;
      logic [SUM_LOW_W:0] words[2*DESCRIPTORS-1];
      logic [DESC_W:0] ones[2*DESCRIPTORS-1];

      count = i_tail[m] - i_head[m];
      leave = was_threshold_q[m] && !taking_part[m];
      for (int i = 0; i < DESCRIPTORS; i++) begin
        crossing_t slack;
        crossing_t age;
        position[m][i] = DESC_W'(i) - i_head[m][DESC_W-1:0];
        pending[m][i] = (QUEUE_W'(position[m][i]) < count) && (i_desc[m][i].remaining != '0);
        // The + 1 of the building crossing is moved to the descriptor side, so that the
        // crossing input passes one adder only.
        slack = (i_desc[m][i].deadline - CROSS_W'(1)) - i_crossing;
        age = i_crossing + (CROSS_W'(1) - i_desc[m][i].crossing);
        drop[m][i] = pending[m][i] && (slack[CROSS_W-1] || leave);
        ready[m][i] = pending[m][i] && !slack[CROSS_W-1] &&
            ($signed(age) >= $signed(CROSS_W'(ELIGIBLE_AFTER)));
      end

      // sums as balanced trees, node n adds nodes 2n + 1 and 2n + 2
      for (int i = 0; i < DESCRIPTORS; i++) begin
        words[DESCRIPTORS-1+i] = ready[m][i] ? {
          |i_desc[m][i].remaining[RECORD_WORDS_W-1:SUM_LOW_W],
          i_desc[m][i].remaining[SUM_LOW_W-1:0]
        } : '0;
        ones[DESCRIPTORS-1+i] = (DESC_W + 1)'(pending[m][i]);
      end
      for (int n = DESCRIPTORS - 2; n >= 0; n--) begin
        words[n] = add_words(words[2*n+1], words[2*n+2]);
        ones[n]  = ones[2*n+1] + ones[2*n+2];
      end
      pending_count[m] = ones[0];
      if (!taking_part[m]) total = '0;
      else if (words[0][SUM_LOW_W]) total = 9'(1 << SUM_LOW_W);
      else total = 9'(words[0][SUM_LOW_W-1:0]);
      elig_words[m] = (total > 9'(POOL_MAX)) ? ELIG_W'(POOL_MAX + 1) : ELIG_W'(total);
    end
  end

  // QUEUE ORDER
  // Each ready descriptor counts the ready ones ahead of it in the queue, up to CANDIDATES. The
  // counts are thermometer codes (bit k set when the count is above k) added in a tree.
  function automatic logic [CANDIDATES-1:0] add_counts(input logic [CANDIDATES-1:0] a,
                                                       input logic [CANDIDATES-1:0] b);
    logic [CANDIDATES:0] a_reach;
    logic [CANDIDATES:0] b_reach;
    a_reach = {a, 1'b1};
    b_reach = {b, 1'b1};
    add_counts = '0;
    for (int k = 0; k < CANDIDATES; k++) begin
      for (int x = 0; x <= k + 1; x++) begin
        add_counts[k] = add_counts[k] | (a_reach[x] & b_reach[k+1-x]);
      end
    end
  endfunction

  logic [N_MODULES-1:0][DESCRIPTORS-1:0][CANDIDATES-1:0] ahead;

  for (genvar m = 0; m < N_MODULES; m++) begin : g_order
    for (genvar i = 0; i < DESCRIPTORS; i++) begin : g_desc
      logic [CANDIDATES-1:0] node[2*DESCRIPTORS-1];

      always_comb begin
        for (int j = 0; j < DESCRIPTORS; j++) begin
          node[DESCRIPTORS-1+j] = CANDIDATES'(ready[m][j] && (position[m][j] < position[m][i]));
        end
        for (int n = DESCRIPTORS - 2; n >= 0; n--) node[n] = add_counts(node[2*n+1], node[2*n+2]);
      end

      assign ahead[m][i] = node[0];
    end
  end

  // first eligible records in queue order
  always_comb begin
    for (int m = 0; m < N_MODULES; m++) begin
      logic [CANDIDATES-1:0][DESC_W-1:0] index;
      logic [CANDIDATES-1:0] found;
      index = '0;
      found = '0;
      for (int i = 0; i < DESCRIPTORS; i++) begin
        logic [CANDIDATES:0] reach;
        reach = {ahead[m][i], 1'b1};
        for (int k = 0; k < CANDIDATES; k++) begin
          if (ready[m][i] && reach[k] && !reach[k+1]) begin
            index[k] = index[k] | DESC_W'(i);
            found[k] = 1'b1;
          end
        end
      end
      cand_index[m] = taking_part[m] ? index : '0;
      cand_valid[m] = taking_part[m] ? found : '0;
    end
  end

  // scan registers
  logic [N_MODULES-1:0][DESCRIPTORS-1:0] drop_q;
  logic [N_MODULES-1:0][ELIG_W-1:0] elig_q;
  logic [N_MODULES-1:0][CANDIDATES-1:0][DESC_W-1:0] cand_index_q;
  logic [N_MODULES-1:0][CANDIDATES-1:0] cand_valid_q;
  logic [N_MODULES-1:0] truncated_q;
  logic [N_MODULES-1:0] scan_mismatch;

  for (genvar m = 0; m < N_MODULES; m++) begin : g_scan
    localparam int unsigned SCAN_W = DESCRIPTORS + ELIG_W + CANDIDATES * DESC_W + CANDIDATES + 1;
    logic [SCAN_W-1:0] scan_d;
    logic [SCAN_W-1:0] scan_q;
    logic truncated;

    // A flush empties the queue in this cycle, so the crossing after it
    // starts from nothing but still reports the records it threw away.
    assign truncated = write_pending_q[m] || i_write_drop[m] || (|drop[m])
        || (i_flush && (|pending[m]));
    assign scan_d = i_flush ? {{(SCAN_W - 1) {1'b0}}, truncated}
        : {drop[m], elig_words[m], cand_index[m], cand_valid[m], truncated};
    assign {drop_q[m], elig_q[m], cand_index_q[m], cand_valid_q[m], truncated_q[m]} = scan_q;

    vae_tmr_reg #(
        .WIDTH(SCAN_W)
    ) u_scan (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (at_scan),
        .i_d       (scan_d),
        .o_q       (scan_q),
        .o_mismatch(scan_mismatch[m])
    );
  end

  assign o_truncated = truncated_q;

  // FETCH
  th_desc_t [N_MODULES-1:0][CANDIDATES-1:0] record_d;
  logic [N_MODULES-1:0][ELIG_W-1:0] limit_d;
  drr_mod_t [N_MODULES-1:0] guarantee_d;
  logic [POOL_W-1:0] rest_d;

  always_comb begin
    logic [4:0] guaranteed;
    guaranteed = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      logic [ELIG_W-1:0] guarantee;
      logic [ELIG_W-1:0] cap;
      for (int k = 0; k < CANDIDATES; k++) begin
        record_d[m][k] = i_desc[m][cand_index_q[m][k]];
        if (!cand_valid_q[m][k]) record_d[m][k].remaining = '0;
      end
      guarantee = ELIG_W'(i_out_cfg[m].guarantee);
      cap = ELIG_W'(i_out_cfg[m].cap);
      limit_d[m] = (elig_q[m] < cap) ? elig_q[m] : cap;
      guarantee_d[m].granted = POOL_W'((elig_q[m] < guarantee) ? elig_q[m] : guarantee);
      guarantee_d[m].deficit = drr_q[m].deficit;
      guarantee_d[m].in_turn = drr_q[m].in_turn;
      guaranteed = guaranteed + 5'(guarantee_d[m].granted);
    end
    rest_d = (guaranteed < 5'(pool)) ? POOL_W'(5'(pool) - guaranteed) : '0;
  end

  th_desc_t [N_MODULES-1:0][CANDIDATES-1:0] record_q;
  logic [N_MODULES-1:0][ELIG_W-1:0] limit_q;
  logic [N_MODULES-1:0] fetch_mismatch;

  for (genvar m = 0; m < N_MODULES; m++) begin : g_fetch
    vae_tmr_reg #(
        .WIDTH(CANDIDATES * $bits(th_desc_t) + ELIG_W)
    ) u_fetch (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (at_fetch),
        .i_d       ({record_d[m], limit_d[m]}),
        .o_q       ({record_q[m], limit_q[m]}),
        .o_mismatch(fetch_mismatch[m])
    );

    always_ff @(posedge i_clk) begin
      if (at_fetch) begin
        for (int k = 0; k < CANDIDATES; k++) begin
          o_record_sum[m][k] <= i_desc_sum[m][cand_index_q[m][k]];
        end
      end
    end
  end

  assign o_record = record_q;

  // ALLOCATION
  // One deficit round robin visit per phase from the plan phase on, the
  // last visit shares its phase with the fill.
  drr_mod_t [N_MODULES-1:0] work_q;
  drr_mod_t [N_MODULES-1:0] work_d;
  logic [MOD_W-1:0] work_ptr_q;
  logic [MOD_W-1:0] work_ptr_d;
  logic [POOL_W-1:0] rest_q;
  logic [POOL_W-1:0] rest_after_d;
  logic work_load;
  logic [N_MODULES-1:0] work_mismatch;
  logic work_ctrl_mismatch;

  function automatic logic [MOD_W-1:0] next_module(input logic [MOD_W-1:0] m);
    return (32'(m) + 1 >= N_MODULES) ? '0 : m + MOD_W'(1);
  endfunction

  always_comb begin
    logic [PHASE_W-1:0] visit;
    logic [MOD_W-1:0] m;
    logic [ELIG_W-1:0] want;
    logic [DEFICIT_W-1:0] deficit;
    logic [DEFICIT_W-1:0] take;
    logic [POOL_W-1:0] rest;

    visit = i_phase - PHASE_W'(PH_PLAN);
    want = '0;
    deficit = '0;
    take = '0;
    work_d = work_q;
    work_ptr_d = work_ptr_q;
    rest = rest_q;
    m = ptr_q;
    if (visit >= PHASE_W'(1)) m = next_module(m);
    if (visit >= PHASE_W'(2)) m = next_module(m);

    if ((32'(visit) < N_MODULES) && (rest != '0)) begin
      want = (limit_q[m] > ELIG_W'(work_q[m].granted))
          ? limit_q[m] - ELIG_W'(work_q[m].granted) : '0;
      if (want == '0) begin
        work_d[m].deficit = '0;
        work_d[m].in_turn = 1'b0;
        work_ptr_d = next_module(m);
      end else begin
        deficit = work_q[m].in_turn ? work_q[m].deficit
            : work_q[m].deficit + DEFICIT_W'(i_out_cfg[m].quantum);
        take = deficit;
        if (DEFICIT_W'(want) < take) take = DEFICIT_W'(want);
        if (DEFICIT_W'(rest) < take) take = DEFICIT_W'(rest);
        work_d[m].granted = work_q[m].granted + POOL_W'(take);
        deficit = deficit - take;
        rest = rest - POOL_W'(take);
        if ((deficit == '0) || (take == DEFICIT_W'(want))) begin
          if (ELIG_W'(work_d[m].granted) == elig_q[m]) deficit = '0;
          else if (ELIG_W'(work_d[m].granted) == ELIG_W'(i_out_cfg[m].cap)) begin
            if (DEFICIT_W'(i_out_cfg[m].quantum) < deficit)
              deficit = DEFICIT_W'(i_out_cfg[m].quantum);
          end
          work_d[m].in_turn = 1'b0;
          work_ptr_d = next_module(m);
        end else begin
          work_d[m].in_turn = 1'b1;
        end
        work_d[m].deficit = deficit;
      end
    end

    // fill from the pointer, deficits untouched
    if (at_fill) begin
      m = work_ptr_d;
      for (int v = 0; v < N_MODULES; v++) begin
        want = (limit_q[m] > ELIG_W'(work_d[m].granted))
            ? limit_q[m] - ELIG_W'(work_d[m].granted) : '0;
        take = DEFICIT_W'(want);
        if (DEFICIT_W'(rest) < take) take = DEFICIT_W'(rest);
        work_d[m].granted = work_d[m].granted + POOL_W'(take);
        rest = rest - POOL_W'(take);
        m = next_module(m);
      end
    end
    rest_after_d = rest;

    if (at_fetch) begin
      work_d = guarantee_d;
      work_ptr_d = ptr_q;
      rest_after_d = rest_d;
    end
  end

  assign work_load = at_fetch || (i_run && (i_phase >= PHASE_W'(PH_PLAN))
      && (i_phase <= PHASE_W'(PH_FILL)));

  for (genvar m = 0; m < N_MODULES; m++) begin : g_work
    vae_tmr_reg #(
        .WIDTH($bits(drr_mod_t))
    ) u_work (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (work_load),
        .i_d       (work_d[m]),
        .o_q       (work_q[m]),
        .o_mismatch(work_mismatch[m])
    );

    assign o_granted[m] = work_q[m].granted;
  end

  vae_tmr_reg #(
      .WIDTH(MOD_W + POOL_W)
  ) u_work_ctrl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (work_load),
      .i_d       ({work_ptr_d, rest_after_d}),
      .o_q       ({work_ptr_q, rest_q}),
      .o_mismatch(work_ctrl_mismatch)
  );

  // SEND LISTS
  // The first POOL_MAX unsent eligible words of every module, worked out
  // preceding the grants are known so that the buffer reads can start early.
  th_word_t [N_MODULES-1:0][POOL_MAX-1:0] words_d;
  logic [N_MODULES-1:0][REGION_W-1:0] first_start_d;

  always_comb begin
    for (int m = 0; m < N_MODULES; m++) begin
      logic [LIST_W-1:0] bound[CANDIDATES];

      // running sums as a parallel prefix
      for (int k = 0; k < CANDIDATES; k++) bound[k] = LIST_W'(record_q[m][k].remaining);
      for (int span = 1; span < CANDIDATES; span = span * 2) begin
        for (int k = CANDIDATES - 1; k >= span; k--) bound[k] = bound[k] + bound[k-span];
      end
      first_start_d[m] = '0;
      for (int w = POOL_MAX - 1; w >= 0; w--) begin
        logic [CAND_W-1:0] k;
        logic [LIST_W-1:0] preceding;
        logic [RECORD_WORDS_W-1:0] index;
        k = '0;
        for (int j = 0; j < CANDIDATES - 1; j++) k = k + CAND_W'(LIST_W'(w) >= bound[j]);
        preceding = (k == '0) ? '0 : bound[k-1];
        index = record_words(record_q[m][k].count) - record_q[m][k].remaining +
            RECORD_WORDS_W'(LIST_W'(w) - preceding);
        words_d[m][w].record = k;
        words_d[m][w].payload = PAYLOAD_W'(index - RECORD_WORDS_W'(2));
        words_d[m][w].offset = record_q[m][k].start[REGION_W-1:0]
            + REGION_W'({words_d[m][w].payload, 1'b0});
        if (LIST_W'(w) >= bound[CANDIDATES-1]) words_d[m][w].kind = TH_NONE;
        else if (index == '0) words_d[m][w].kind = TH_HEAD0;
        else if (index == RECORD_WORDS_W'(1)) words_d[m][w].kind = TH_HEAD1;
        else words_d[m][w].kind = TH_PAYLOAD;
        if (words_d[m][w].kind == TH_PAYLOAD) begin
          first_start_d[m] = words_d[m][w].offset;
        end
      end
    end
  end

  th_word_t [N_MODULES-1:0][POOL_MAX-1:0] words_q;
  logic [N_MODULES-1:0][REGION_W-1:0] first_start_q;
  logic [N_MODULES-1:0] plan_mismatch;

  for (genvar m = 0; m < N_MODULES; m++) begin : g_plan
    vae_tmr_reg #(
        .WIDTH(POOL_MAX * $bits(th_word_t) + REGION_W)
    ) u_plan (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (at_plan),
        .i_d       ({words_d[m], first_start_d[m]}),
        .o_q       ({words_q[m], first_start_q[m]}),
        .o_mismatch(plan_mismatch[m])
    );
  end

  assign o_words = words_q;

  // EXTRA READS
  // A record that starts its payload past the first window, because a
  // dropped record sits in between, needs a read of its own. With at most
  // POOL_MAX words sent per crossing that happens at most twice.
  logic [N_MODULES-1:0][CANDIDATES-1:0][READ_SRC_W-1:0] source_d;
  logic [1:0][MOD_W-1:0] extra_mod_d;
  logic [1:0][REGION_W-1:0] extra_start_d;
  logic [2:0] extra_count;

  always_comb begin
    source_d = '0;
    extra_mod_d = '0;
    extra_start_d = '0;
    extra_count = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      for (int k = 0; k < CANDIDATES; k++) begin
        logic needed;
        logic [REGION_W-1:0] first_entry;
        logic [REGION_W-1:0] last_entry;
        needed = 1'b0;
        first_entry = '0;
        last_entry = '0;
        for (int w = POOL_MAX - 1; w >= 0; w--) begin
          if ((w < 32'(work_q[m].granted)) && (words_q[m][w].kind == TH_PAYLOAD)
              && (words_q[m][w].record == CAND_W'(k))) begin
            if (!needed) begin
              last_entry = words_q[m][w].offset;
              if ((ENTRY_COUNT_W'({words_q[m][w].payload, 1'b1})) < record_q[m][k].count)
                last_entry = last_entry + REGION_W'(1);
            end
            needed = 1'b1;
            first_entry = words_q[m][w].offset;
          end
        end
        if (needed && ((last_entry - first_start_q[m]) >= REGION_W'(TBUF_BANKS))) begin
          if (extra_count < 3'd2) begin
            extra_mod_d[extra_count[0]]   = MOD_W'(m);
            extra_start_d[extra_count[0]] = first_entry;
          end
          source_d[m][k] = READ_SRC_W'(extra_count + 3'd1);
          extra_count = extra_count + 3'd1;
        end
      end
    end
  end

  logic [1:0][MOD_W-1:0] extra_mod_q;
  logic [1:0][REGION_W-1:0] extra_start_q;
  logic extra_mismatch;

  vae_tmr_reg #(
      .WIDTH(N_MODULES * CANDIDATES * READ_SRC_W + 2 * MOD_W + 2 * REGION_W)
  ) u_extra (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (at_extra),
      .i_d       ({source_d, extra_mod_d, extra_start_d}),
      .o_q       ({o_source, extra_mod_q, extra_start_q}),
      .o_mismatch(extra_mismatch)
  );

  // BUFFER READS
  always_comb begin
    o_read_mod   = '0;
    o_read_start = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      if (i_run && (i_phase == PHASE_W'(PH_READ_FIRST + m))) begin
        o_read_mod   = MOD_W'(m);
        o_read_start = first_start_q[m];
      end
    end
    for (int r = 0; r < 2; r++) begin
      if (i_run && (i_phase == PHASE_W'(PH_READ_EXTRA + r))) begin
        o_read_mod   = extra_mod_q[r];
        o_read_start = extra_start_q[r];
      end
    end
  end

  // COMMIT
  logic [N_MODULES-1:0] head0_sent;
  logic [N_MODULES-1:0] cut_now;

  always_comb begin
    for (int m = 0; m < N_MODULES; m++) begin
      logic [CANDIDATES-1:0][POOL_MAX-1:0] sent;
      logic [CANDIDATES-1:0][RECORD_WORDS_W-1:0] taken;
      sent = '0;
      head0_sent[m] = 1'b0;
      for (int w = 0; w < POOL_MAX; w++) begin
        if ((w < 32'(work_q[m].granted)) && (words_q[m][w].kind != TH_NONE)) begin
          sent[words_q[m][w].record][w] = 1'b1;
          if (words_q[m][w].kind == TH_HEAD0) head0_sent[m] = 1'b1;
        end
      end

      // word counts and their subtraction as balanced trees
      for (int k = 0; k < CANDIDATES; k++) begin
        logic [RECORD_WORDS_W-1:0] ones[2*POOL_MAX-1];
        for (int w = 0; w < POOL_MAX; w++) ones[POOL_MAX-1+w] = RECORD_WORDS_W'(sent[k][w]);
        for (int n = POOL_MAX - 2; n >= 0; n--) ones[n] = ones[2*n+1] + ones[2*n+2];
        taken[k] = ones[0];
      end
      for (int i = 0; i < DESCRIPTORS; i++) begin
        logic [RECORD_WORDS_W-1:0] part[2*CANDIDATES-1];
        for (int k = 0; k < CANDIDATES; k++) begin
          part[CANDIDATES-1+k] = (cand_valid_q[m][k] && (cand_index_q[m][k] == DESC_W'(i)))
              ? taken[k] : '0;
        end
        for (int n = CANDIDATES - 2; n >= 0; n--) part[n] = part[2*n+1] + part[2*n+2];
        o_commit_remaining[m][i] = (drop_q[m][i] ? '0 : i_desc[m][i].remaining) - part[0];
      end
      cut_now[m] = cut_pending_q[m] || truncated_q[m];
    end
  end

  assign o_commit = at_commit;
  assign o_cut = cut_now;

  // DRR, cut and mode state
  logic [N_MODULES-1:0] state_mismatch;
  logic ptr_mismatch;

  for (genvar m = 0; m < N_MODULES; m++) begin : g_state
    drr_mod_t drr_next;
    logic pending_next;
    logic [2:0] flags_q;
    logic [2:0] flags_d;
    logic flags_mismatch;

    always_comb begin
      drr_next = work_q[m];
      drr_next.granted = '0;
    end

    vae_tmr_reg #(
        .WIDTH($bits(drr_mod_t))
    ) u_drr (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (at_commit),
        .i_d       (drr_next),
        .o_q       (drr_q[m]),
        .o_mismatch(state_mismatch[m])
    );

    // write drops wait here for the header they belong to
    assign pending_next = i_write_drop[m] || (write_pending_q[m] && !at_scan);
    assign flags_d = {
      pending_next,
      at_commit ? (cut_now[m] && !head0_sent[m]) : cut_pending_q[m],
      at_commit ? taking_part[m] : was_threshold_q[m]
    };
    assign {write_pending_q[m], cut_pending_q[m], was_threshold_q[m]} = flags_q;

    vae_tmr_reg #(
        .WIDTH(3)
    ) u_flags (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (1'b1),
        .i_d       (flags_d),
        .o_q       (flags_q),
        .o_mismatch(flags_mismatch)
    );

    assign o_seu[m] = scan_mismatch[m] || fetch_mismatch[m] || work_mismatch[m]
        || plan_mismatch[m] || state_mismatch[m] || flags_mismatch;
  end

  vae_tmr_reg #(
      .WIDTH(MOD_W)
  ) u_ptr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (at_commit),
      .i_d       (work_ptr_q),
      .o_q       (ptr_q),
      .o_mismatch(ptr_mismatch)
  );

  assign o_seu_global = work_ctrl_mismatch || extra_mismatch || ptr_mismatch;

  // TRUNCATION COUNT
  // Both counts are summed from registers ahead, so the flush, phase and write drop enter only
  // at the last adder.
  always_comb begin
    for (int m = 0; m < N_MODULES; m++) begin
      logic [DESC_W:0] ones[2*DESCRIPTORS-1];
      logic [DESC_W:0] flushed;
      logic [DESC_W:0] dropped;
      for (int i = 0; i < DESCRIPTORS; i++) ones[DESCRIPTORS-1+i] = (DESC_W + 1)'(drop_q[m][i]);
      for (int n = DESCRIPTORS - 2; n >= 0; n--) ones[n] = ones[2*n+1] + ones[2*n+2];
      flushed = i_flush ? pending_count[m] : '0;
      dropped = at_commit ? ones[0] : '0;
      o_trunc[m] = flushed + dropped + (DESC_W + 1)'(i_write_drop[m]);
    end
  end

  // ASSERTIONS
  logic [4:0] granted_total;
  logic after_fill;

  always_comb begin
    granted_total = '0;
    for (int m = 0; m < N_MODULES; m++) granted_total = granted_total + 5'(work_q[m].granted);
  end

  assign after_fill = i_run && (i_phase == PHASE_W'(PH_FILL + 1));

  a_extra_reads :
  assert property (@(posedge i_clk) !i_rst_n || !at_extra || (extra_count <= 3'd2));

  a_pool_kept :
  assert property (@(posedge i_clk) !i_rst_n || !after_fill || (granted_total <= 5'(pool)));

  for (genvar m = 0; m < N_MODULES; m++) begin : g_check
    // every taking-part module gets min(g, E) words
    a_guarantee :
    assert property (@(posedge i_clk) !i_rst_n || !after_fill || !taking_part[m]
        || (ELIG_W'(work_q[m].granted) >= ((elig_q[m] < ELIG_W'(i_out_cfg[m].guarantee))
        ? elig_q[m] : ELIG_W'(i_out_cfg[m].guarantee))));

    a_grant_limit :
    assert property (@(posedge i_clk) !i_rst_n || !after_fill
        || (ELIG_W'(work_q[m].granted) <= limit_q[m]));
  end

  // ALLOCATION STATE
  // Between the scan and the commit a queue changes only by a push at its
  // tail, and a fresh record is neither eligible nor expired, so the scan
  // results still match a scan of the current descriptors. A record pushed
  // after a mode leave shows a drop that the scan never saw, so the drop
  // check covers only records older than the crossing now on the input.
  logic after_scan;
  logic after_fetch;
  logic after_plan;
  logic lanes_checked;

  assign after_scan  = i_run && (i_phase >= PHASE_W'(PH_FETCH)) && (i_phase <= PHASE_W'(PH_COMMIT));
  assign after_fetch = i_run && (i_phase >= PHASE_W'(PH_PLAN)) && (i_phase <= PHASE_W'(PH_COMMIT));
  assign after_plan  = i_run && (i_phase > PHASE_W'(PH_PLAN)) && (i_phase <= PHASE_W'(PH_COMMIT));

  always_comb begin
    logic [5:0] lanes;
    lanes = 6'd1;
    for (int m = 0; m < N_MODULES; m++) begin
      lanes = lanes + 6'(fixed_words(i_out_cfg[m].mode, i_out_cfg[m].top_n));
      if (taking_part[m]) lanes = lanes + 6'(i_out_cfg[m].guarantee);
    end
    lanes_checked = 32'(lanes) <= N_LANES;
  end

  a_ptr_range :
  assert property (@(posedge i_clk) !i_rst_n
      || ((32'(ptr_q) < N_MODULES) && (32'(work_ptr_q) < N_MODULES)));

  a_pool_account :
  assert property (@(posedge i_clk) !i_rst_n || !after_fetch || !lanes_checked
      || ((granted_total + 5'(rest_q)) == 5'(pool)));

  for (genvar m = 0; m < N_MODULES; m++) begin : g_state_check
    logic [DESCRIPTORS-1:0] old;
    logic [CANDIDATES-1:0] fetched;
    logic [LIST_W-1:0] listed;
    logic [ELIG_W-1:0] guaranteed;

    always_comb begin
      for (int i = 0; i < DESCRIPTORS; i++) begin
        old[i] = $signed(building - i_desc[m][i].crossing) >= $signed(CROSS_W'(ELIGIBLE_AFTER));
      end
      listed = '0;
      for (int k = 0; k < CANDIDATES; k++) begin
        fetched[k] = cand_valid_q[m][k] ? (record_q[m][k] == record_d[m][k])
            : (record_q[m][k].remaining == '0);
        listed = listed + LIST_W'(record_q[m][k].remaining);
      end
      guaranteed = (elig_q[m] < ELIG_W'(i_out_cfg[m].guarantee)) ? elig_q[m]
          : ELIG_W'(i_out_cfg[m].guarantee);
    end

    a_scan_current :
    assert property (@(posedge i_clk) !i_rst_n || !after_scan
        || ((elig_q[m] == elig_words[m]) && (cand_index_q[m] == cand_index[m])
        && (cand_valid_q[m] == cand_valid[m]) && ((drop_q[m] & ~drop[m]) == '0)
        && ((drop[m] & old & ~drop_q[m]) == '0)));

    a_fetch_current :
    assert property (@(posedge i_clk) !i_rst_n || !after_fetch
        || ((&fetched) && (limit_q[m] == limit_d[m])));

    a_plan_current :
    assert property (@(posedge i_clk) !i_rst_n || !after_plan
        || ((words_q[m] == words_d[m]) && (first_start_q[m] == first_start_d[m])));

    // the first candidates always hold at least the words that can be granted
    a_list_cover :
    assert property (@(posedge i_clk) !i_rst_n || !after_fetch
        || (listed >= LIST_W'((elig_q[m] < ELIG_W'(POOL_MAX)) ? elig_q[m] : ELIG_W'(POOL_MAX))));

    a_grant_range :
    assert property (@(posedge i_clk) !i_rst_n || !after_fetch
        || ((ELIG_W'(work_q[m].granted) <= limit_q[m]) && (LIST_W'(work_q[m].granted) <= listed)
        && (!taking_part[m] || (ELIG_W'(work_q[m].granted) >= guaranteed))));
  end

endmodule
