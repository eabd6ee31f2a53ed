// Zero suppression, packing and CRC of one event per crossing.
module vae_evb_pack
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_copy_start,  // boundary P1
    input evb_mod_cfg_t [N_MODULES-1:0] i_mod_cfg,  // active at P1
    input evb_thresholds_t [N_MODULES-1:0] i_threshold,  // active at P1
    input logic i_result_valid,  // P1 + T_RESULT
    input evb_copy_t i_result_copy,
    input logic i_result_cut,
    input bx_t i_event_bx,
    input logic i_bx_bad,
    input evb_result_t [N_MODULES-1:0] i_result,
    output logic o_st_we,  // P1 + T_STORE_WRITE + r
    output logic [EVB_SLOT_W-1:0] o_st_slot,
    output logic [STORE_ROW_W-1:0] o_st_row,
    output logic [STORE_MACROS-1:0][WORD_W-1:0] o_st_data,
    output logic o_done,  // with the last row write
    output logic [EVB_SLOT_W-1:0] o_done_slot,
    output logic [LENGTH_W-1:0] o_done_length,
    output logic o_seu
);

  localparam int unsigned SUB_WORDS = 1 + BITMAP_WORDS + CODE_WORDS;
  localparam int unsigned SUB_LEN_W = $clog2(SUB_WORDS + 1);
  localparam int unsigned TAIL_WORDS = 2 * SUB_WORDS;
  localparam int unsigned DATA_WORDS = PACKET_WORDS_MAX - 1;
  localparam int unsigned BODY_WORDS = DATA_WORDS - EVENT_HEADER_WORDS;
  localparam int unsigned ZS_STAGES = 4;
  localparam int unsigned STAGES = 5;  // registered stages from P1 + 11 to P1 + 15
  localparam int unsigned SETTING_SLOTS = 2;
  localparam int unsigned MODE_W = $bits(evb_mode_e);
  localparam int unsigned WORD_SHIFT = $clog2(WORD_W);

  // Results at P1 + 10, four zero-suppression stages, two assembly stages and the row writer's
  // fetch and CRC stages put row 0 on the store port at P1 + 18.
  if (T_STORE_WRITE - T_RESULT != STAGES + 3) begin : g_schedule_check
    $error("pack pipeline does not match the copy schedule");
  end

  // SETTINGS OF THE COPIES IN FLIGHT
  // Two slots are enough. Copies less than nine cycles apart need a relock at the later start, and
  // relocks come at least 19 cycles apart, so a slot is written again at P1 + 10 or later.
  logic set_write;
  logic set_read;
  logic pointer_seu;

  vae_tmr_reg #(
      .WIDTH(2)
  ) u_pointer (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       ({set_write ^ i_copy_start, set_read ^ i_result_valid}),
      .o_q       ({set_write, set_read}),
      .o_mismatch(pointer_seu)
  );

  logic [N_MODULES-1:0][MODE_W-1:0] start_mode;
  logic [SETTING_SLOTS-1:0][N_MODULES-1:0][MODE_W-1:0] slot_mode;
  evb_thresholds_t [SETTING_SLOTS-1:0][N_MODULES-1:0] slot_threshold;
  logic [SETTING_SLOTS-1:0] slot_seu;

  always_comb begin
    for (int m = 0; m < N_MODULES; m++) start_mode[m] = i_mod_cfg[m].mode;
  end

  for (genvar s = 0; s < SETTING_SLOTS; s++) begin : g_slot
    logic mode_seu;
    logic threshold_seu;

    vae_tmr_reg #(
        .WIDTH(N_MODULES * MODE_W)
    ) u_mode (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (i_copy_start && (set_write == 1'(s))),
        .i_d       (start_mode),
        .o_q       (slot_mode[s]),
        .o_mismatch(mode_seu)
    );

    vae_tmr_reg #(
        .WIDTH(N_MODULES * $bits(evb_thresholds_t))
    ) u_threshold (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (i_copy_start && (set_write == 1'(s))),
        .i_d       (i_threshold),
        .o_q       (slot_threshold[s]),
        .o_mismatch(threshold_seu)
    );

    assign slot_seu[s] = mode_seu | threshold_seu;
  end

  // STAGE CONTROL
  // The crossing, latency and start count of the copy are the ring's business.
  /* verilator lint_off UNUSEDSIGNAL */
  evb_copy_t copy;
  /* verilator lint_on UNUSEDSIGNAL */
  assign copy = i_result_copy;

  logic [STAGES-1:0] stage_valid;
  logic [STAGES-1:0][EVB_SLOT_W-1:0] stage_slot;
  logic stage_seu;

  vae_tmr_reg #(
      .WIDTH(STAGES * (1 + EVB_SLOT_W))
  ) u_stage (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       ({stage_valid[STAGES-2:0], i_result_valid, stage_slot[STAGES-2:0], copy.slot}),
      .o_q       ({stage_valid, stage_slot}),
      .o_mismatch(stage_seu)
  );

  // EVENT HEADER
  logic [N_MODULES-1:0] active;
  logic [N_MODULES-1:0] raw;
  logic [N_MODULES-1:0] no_frame;
  logic plain;
  logic [EVENT_HEADER_WORDS-1:0][WORD_W-1:0] head_nxt;
  logic [STAGES-1:0][EVENT_HEADER_WORDS-1:0][WORD_W-1:0] head_r;

  always_comb begin
    for (int m = 0; m < N_MODULES; m++) begin
      active[m] = !i_result_cut && ((slot_mode[set_read][m] == EVB_RAW)
          || (slot_mode[set_read][m] == EVB_ZS));
      raw[m] = slot_mode[set_read][m] == EVB_RAW;
      no_frame[m] = i_result[m].flags.no_frame;
    end
  end

  // event BX and BX bad only for a copy that read the ring
  assign plain = !i_result_cut && !copy.before_start;

  always_comb begin
    head_nxt = '0;
    head_nxt[0] = {EVENT_MARKER, copy.event_number};
    head_nxt[1] = (WORD_W'(copy.miss) << EH_MISS_LSB)
        | (WORD_W'(active) << EH_MASK_LSB)
        | (WORD_W'(i_result_cut) << EH_RELOCK_BIT)
        | (WORD_W'(copy.before_start) << EH_BEFORE_START_BIT);
    if (plain && i_bx_bad) head_nxt[1][EH_BX_BAD_BIT] = 1'b1;
    else if (plain) head_nxt[1] = head_nxt[1] | (WORD_W'(i_event_bx) << EH_BX_LSB);
  end

  always_ff @(posedge i_clk) begin
    if (i_result_valid) head_r[0] <= head_nxt;
    for (int s = 1; s < STAGES; s++) begin
      if (stage_valid[s-1]) head_r[s] <= head_r[s-1];
    end
  end

  // ZERO SUPPRESSION
  logic [MAX_MODULES-1:0][SUB_WORDS-1:0][WORD_W-1:0] sub_words;
  logic [MAX_MODULES-1:0][SUB_LEN_W-1:0] sub_length;
  logic [MAX_MODULES-1:0] zs_seu;

  for (genvar m = 0; m < MAX_MODULES; m++) begin : g_module
    if (m < N_MODULES) begin : g_zs
      vae_evb_zs #(
          .MODULE(m)
      ) u_zs (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_load     ({stage_valid[ZS_STAGES-2:0], i_result_valid}),
          .i_active   (active[m]),
          .i_raw      (raw[m]),
          .i_threshold(slot_threshold[set_read][m]),
          .i_result   (i_result[m]),
          .o_words    (sub_words[m]),
          .o_length   (sub_length[m]),
          .o_seu      (zs_seu[m])
      );
    end else begin : g_absent
      assign sub_words[m]  = '0;
      assign sub_length[m] = '0;
      assign zs_seu[m]     = 1'b0;
    end
  end

  // TAIL
  logic [TAIL_WORDS-1:0][WORD_W-1:0] tail_nxt;
  logic [LENGTH_W-1:0] length_nxt;
  logic [TAIL_WORDS-1:0][WORD_W-1:0] tail_r;
  logic [SUB_WORDS-1:0][WORD_W-1:0] first_r;
  logic [SUB_LEN_W-1:0] first_length_r;

  assign tail_nxt = (TAIL_WORDS * WORD_W)'(sub_words[1])
      | ((TAIL_WORDS * WORD_W)'(sub_words[2]) << {sub_length[1], WORD_SHIFT'(0)});
  assign length_nxt = LENGTH_W'(EVENT_HEADER_WORDS + 1) + LENGTH_W'(sub_length[0])
      + LENGTH_W'(sub_length[1]) + LENGTH_W'(sub_length[2]);

  always_ff @(posedge i_clk) begin
    if (stage_valid[ZS_STAGES-1]) begin
      tail_r  <= tail_nxt;
      first_r <= sub_words[0];
    end
  end

  logic [LENGTH_W-1:0] length;
  logic length_seu;

  vae_tmr_reg #(
      .WIDTH(LENGTH_W + SUB_LEN_W)
  ) u_length (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (stage_valid[ZS_STAGES-1]),
      .i_d       ({length_nxt, sub_length[0]}),
      .o_q       ({length, first_length_r}),
      .o_mismatch(length_seu)
  );

  // PACKET
  logic [BODY_WORDS-1:0][WORD_W-1:0] body;
  logic [DATA_WORDS-1:0][WORD_W-1:0] packet;
  logic crc_seu;

  assign body = (BODY_WORDS * WORD_W)'(first_r)
      | ((BODY_WORDS * WORD_W)'(tail_r) << {first_length_r, WORD_SHIFT'(0)});
  assign packet = {
    body, head_r[STAGES-1][1] | (WORD_W'(length) << EH_LENGTH_LSB), head_r[STAGES-1][0]
  };

  vae_evb_crc u_crc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (stage_valid[STAGES-1]),
      .i_slot       (stage_slot[STAGES-1]),
      .i_length     (length),
      .i_words      (packet),
      .o_st_we      (o_st_we),
      .o_st_slot    (o_st_slot),
      .o_st_row     (o_st_row),
      .o_st_data    (o_st_data),
      .o_done       (o_done),
      .o_done_slot  (o_done_slot),
      .o_done_length(o_done_length),
      .o_seu        (crc_seu)
  );

  assign o_seu = pointer_seu | (|slot_seu) | stage_seu | (|zs_seu) | length_seu | crc_seu;

  // ASSERTIONS
  logic [DATA_WORDS-1:0] word_inside;

  always_comb begin
    for (int w = 0; w < DATA_WORDS; w++) begin
      word_inside[w] = (w < 32'(length) - 1) || (packet[w] == '0);
    end
  end

  // A copy that reads the ring has no other copy start before its P1 + 9, which a packet of more
  // than one row needs from the single packet buffer. Cut and before-start copies write one row.
  // verilog_format: off
  a_result_after_start: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid |-> $past(i_copy_start, T_RESULT));
  a_copy_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && !i_result_cut && !copy.before_start |-> !$past(i_copy_start, 2)
      && !$past(i_copy_start, 3) && !$past(i_copy_start, 4) && !$past(i_copy_start, 5)
      && !$past(i_copy_start, 6) && !$past(i_copy_start, 7) && !$past(i_copy_start, 8)
      && !$past(i_copy_start, 9));
  // verilog_format: on
  a_cut_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && i_result_cut |-> !copy.before_start);
  a_before_start_no_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && copy.before_start |-> (active & ~no_frame) == '0);
  a_packet_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid[STAGES-1] |-> (32'(length) >= EVENT_HEADER_WORDS + 1)
      && (32'(length) <= PACKET_WORDS_MAX));
  a_packet_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid[STAGES-1] |-> &word_inside);

endmodule
