// Lane formatter: slot map, crossing header, fixed words, pool words and watchdog report.
module vae_format
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned N_LANES   = 7
) (
    input  logic                                                             i_clk,
    input  logic                                                             i_rst_n,
    input  logic                                                             i_run,
    input  logic                                                             i_flush,
    input  logic       [   PHASE_W-1:0]                                      i_phase,
    input  crossing_t                                                        i_crossing,
    input  out_cfg_t   [ N_MODULES-1:0]                                      i_out_cfg,
    input  logic       [     LAT_W-1:0]                                      i_out_latency,
    input  logic                                                             i_bound,
    input  bx_t                                                              i_bound_bx,
    input  logic       [ N_MODULES-1:0]                                      i_present,
    input  ring_ctrl_t [ N_MODULES-1:0]                                      i_entry,
    input  logic       [ N_MODULES-1:0][FIXED_WORDS_MAX-1:0][    LANE_W-1:0] i_fixed_words,
    input  logic       [ N_MODULES-1:0][         POOL_W-1:0]                 i_granted,
    input  logic       [ N_MODULES-1:0]                                      i_truncated,
    input  logic       [ N_MODULES-1:0]                                      i_cut,
    input  th_word_t   [ N_MODULES-1:0][       POOL_MAX-1:0]                 i_words,
    input  th_desc_t   [ N_MODULES-1:0][     CANDIDATES-1:0]                 i_record,
    input  logic       [ N_MODULES-1:0][     CANDIDATES-1:0][     SUM_W-1:0] i_record_sum,
    input  logic       [ N_MODULES-1:0][     CANDIDATES-1:0][READ_SRC_W-1:0] i_source,
    input  entry_t     [TBUF_BANKS-1:0]                                      i_read_data,
    output logic       [   N_LANES-1:0][         LANE_W-1:0]                 o_lane_data,
    output logic                                                             o_lane_strobe,
    output logic                                                             o_rpt_valid,
    output logic       [ N_MODULES-1:0]                                      o_rpt_fixed_late,
    output logic       [ N_MODULES-1:0]                                      o_rpt_fixed_missing,
    output logic       [ N_MODULES-1:0]                                      o_rpt_th_overdue,
    output logic                                                             o_seu_global
);

  crossing_t building;
  logic at_commit;

  assign building  = i_crossing + CROSS_W'(1);
  assign at_commit = i_run && (i_phase == PHASE_W'(PH_COMMIT));

  // READ WINDOWS
  // Windows are kept in bank order, entry at region offset o sits at o mod 16.
  entry_t [N_MODULES-1:0][TBUF_BANKS-1:0] window_r;
  entry_t [TBUF_BANKS-1:0] extra_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < N_MODULES; m++) begin
      if (i_run && (i_phase == PHASE_W'(PH_READ_FIRST + 1 + m))) window_r[m] <= i_read_data;
    end
    if (i_run && (i_phase == PHASE_W'(PH_READ_EXTRA + 1))) extra_r <= i_read_data;
  end

  // THRESHOLD WORDS
  logic [N_MODULES-1:0][POOL_MAX-1:0][LANE_W-1:0] th_word;
  logic [N_MODULES-1:0] overdue;

  always_comb begin
    for (int m = 0; m < N_MODULES; m++) begin
      logic cut_left;
      cut_left   = i_cut[m];
      overdue[m] = 1'b0;
      for (int w = 0; w < POOL_MAX; w++) begin
        th_word_t word;
        // start and remaining are the allocator's business
        /* verilator lint_off UNUSEDSIGNAL */
        th_desc_t record;
        /* verilator lint_on UNUSEDSIGNAL */
        entry_t [TBUF_BANKS-1:0] source;
        logic [BANK_SEL_W-1:0] bank;
        entry_t low;
        entry_t high;
        logic [AGE_W-1:0] age;

        word   = i_words[m][w];
        record = i_record[m][word.record];
        case (i_source[m][word.record])
          READ_SRC_W'(1): source = extra_r;
          READ_SRC_W'(2): source = i_read_data;
          default: source = window_r[m];
        endcase
        bank = word.offset[BANK_SEL_W-1:0];
        low = source[bank];
        high = (ENTRY_COUNT_W'({word.payload, 1'b1}) < record.count)
            ? source[bank+BANK_SEL_W'(1)] : '0;
        age = AGE_W'(building - record.crossing);

        case (word.kind)
          TH_HEAD0: begin
            th_word[m][w] = {
              1'b1, 1'b0, record.count, i_record_sum[m][word.record], age, cut_left, 4'b0
            };
            cut_left = 1'b0;
          end
          TH_HEAD1: th_word[m][w] = {2'b11, 18'b0, record.bx};
          TH_PAYLOAD: th_word[m][w] = {6'b0, high, low};
          default: th_word[m][w] = '0;
        endcase

        if ((w < 32'(i_granted[m])) && (word.kind != TH_NONE) && ($signed(
                record.deadline - building
            ) < 0))
          overdue[m] = 1'b1;
      end
    end
  end

  // SLOT MAP AND LANES
  logic [N_MODULES-1:0][FIXED_WORDS_W-1:0] fixed_count;
  logic [N_MODULES-1:0] fixed_ok;
  logic [LANE_W-1:0] header;
  logic [N_LANES-1:0][LANE_W-1:0] lanes;

  always_comb begin
    logic [3:0] fixed_base;
    logic [3:0] pool_base;
    logic [MAX_MODULES-1:0][HEAD_MOD_W-1:0] fields;

    fields = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      fixed_count[m] = fixed_words(i_out_cfg[m].mode, i_out_cfg[m].top_n);
      fixed_ok[m] = i_present[m] && !i_entry[m].masked;
      fields[MAX_MODULES-1-m] = {
        i_granted[m],
        !i_present[m] || i_entry[m].masked,
        i_present[m] && (i_entry[m].mode == MODE_ENCODER) && i_entry[m].werr,
        i_truncated[m]
      };
    end
    header = {HEADER_MARKER, i_bound ? i_bound_bx : bx_t'(0), fields};

    lanes = '0;
    lanes[0] = header;
    fixed_base = 4'd1;
    for (int m = 0; m < N_MODULES; m++) begin
      for (int f = 0; f < FIXED_WORDS_MAX; f++) begin
        if ((f < 32'(fixed_count[m])) && (32'(fixed_base) + f < N_LANES)) begin
          lanes[32'(fixed_base)+f] = fixed_ok[m] ? i_fixed_words[m][f] : '0;
        end
      end
      fixed_base = fixed_base + 4'(fixed_count[m]);
    end
    pool_base = fixed_base;
    for (int m = 0; m < N_MODULES; m++) begin
      for (int w = 0; w < POOL_MAX; w++) begin
        if ((w < 32'(i_granted[m])) && (32'(pool_base) + w < N_LANES)) begin
          lanes[32'(pool_base)+w] = th_word[m][w];
        end
      end
      pool_base = pool_base + 4'(i_granted[m]);
    end
  end

  // LANE REGISTERS
  // A relock boundary has no commit before it, so it gets no strobe. The lanes are cleared in
  // the cycle after it to avoid sending the old words twice.
  logic [N_LANES-1:0][LANE_W-1:0] lane_r;
  logic strobe_mismatch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lane_r <= '0;
    else if (at_commit) lane_r <= lanes;
    else if (i_flush) lane_r <= '0;
  end

  vae_tmr_reg #(
      .WIDTH(1)
  ) u_strobe (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (at_commit),
      .o_q       (o_lane_strobe),
      .o_mismatch(strobe_mismatch)
  );

  assign o_lane_data = lane_r;

  // REPORT
  logic [N_MODULES-1:0] late_d;
  logic [N_MODULES-1:0] missing_d;
  logic report_mismatch;

  always_comb begin
    for (int m = 0; m < N_MODULES; m++) begin
      late_d[m] = (fixed_count[m] != '0) && i_present[m]
          && (building - i_entry[m].crossing != CROSS_W'(i_out_latency));
      missing_d[m] = (fixed_count[m] != '0) && i_bound && !i_present[m];
    end
  end

  vae_tmr_reg #(
      .WIDTH(3 * N_MODULES)
  ) u_report (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (at_commit),
      .i_d       ({late_d, missing_d, overdue}),
      .o_q       ({o_rpt_fixed_late, o_rpt_fixed_missing, o_rpt_th_overdue}),
      .o_mismatch(report_mismatch)
  );

  assign o_rpt_valid  = o_lane_strobe;
  assign o_seu_global = report_mismatch || strobe_mismatch;

  // ASSERTIONS
  logic [3:0] fixed_end;
  logic [3:0] granted_total;

  always_comb begin
    fixed_end = 4'd1;
    granted_total = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      fixed_end = fixed_end + 4'(fixed_count[m]);
      granted_total = granted_total + 4'(i_granted[m]);
    end
  end

  a_pool_fits :
  assert property (@(posedge i_clk) !i_rst_n || !at_commit
      || (32'(fixed_end) + 32'(granted_total) <= N_LANES));

  a_no_overdue :
  assert property (@(posedge i_clk) !i_rst_n || !at_commit || (overdue == '0));

  a_no_strobe_at_relock :
  assert property (@(posedge i_clk) !i_rst_n || !i_flush || !o_lane_strobe);

endmodule
