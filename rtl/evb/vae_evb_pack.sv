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
    input evb_result_t [N_MODULES-1:0] i_result,  // module m taken at P1 + T_RESULT + m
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
  localparam int unsigned DATA_WORDS = PACKET_WORDS_MAX - 1;
  localparam int unsigned BODY_WORDS = DATA_WORDS - EVENT_HEADER_WORDS;
  localparam int unsigned FILL_W = $clog2(BODY_WORDS + 1);
  localparam int unsigned ZS_STAGES = 4;
  localparam int unsigned STEPS = ZS_STAGES + MAX_MODULES;  // P1 + 10 to the CRC load
  localparam int unsigned STEP_W = $clog2(STEPS + 1);
  localparam int unsigned CONTEXTS = 2;
  localparam int unsigned SETTING_SLOTS = 2;
  localparam int unsigned COPY_SPACING = 9;
  localparam int unsigned NEAR_W = $clog2(COPY_SPACING);
  localparam int unsigned MODE_W = $bits(evb_mode_e);
  localparam int unsigned WORD_SHIFT = $clog2(WORD_W);

  // Results at P1 + 10, one module a cycle into the four zero-suppression stages, the body at
  // P1 + 17 and the row writer's fetch and CRC stages put row 0 on the store port at P1 + 20.
  if (T_STORE_WRITE - T_RESULT != STEPS + 3) begin : g_schedule_check
    $error("pack pipeline does not match the copy schedule");
  end

  // SLOT POINTERS
  // Module m takes its thresholds at P1 + 10 + m. With the two slots used in turn, a copy that a
  // relock starts at P1 + 10 or P1 + 11 of a copy that reads the ring would overwrite that copy's
  // thresholds before its last module. A start less than nine cycles after the previous one comes
  // with a relock that cuts the previous copy, or follows a copy before the start, and neither
  // has cell data, so such a start reuses the previous copy's threshold slot. Results come ten
  // cycles after their starts, so the read side follows the same rule.
  typedef struct packed {
    logic start_turn;  // mode slot of the next start
    logic result_turn;  // mode slot and context of the next results
    logic threshold_write;  // slot of the latest start
    logic threshold_read;  // slot of the latest results
    logic [NEAR_W-1:0] start_near;  // cycles in which a start still counts as close
    logic [NEAR_W-1:0] result_near;
  } pointer_t;

  pointer_t pointer_r;
  pointer_t pointer_nxt;
  logic start_slot;
  logic result_slot;
  logic pointer_seu;

  function automatic logic [NEAR_W-1:0] near_count(input logic restart,
                                                   input logic [NEAR_W-1:0] count);
    if (restart) return NEAR_W'(COPY_SPACING - 1);
    return (count != '0) ? count - 1'b1 : '0;
  endfunction

  assign start_slot = (pointer_r.start_near != '0) ? pointer_r.threshold_write
      : !pointer_r.threshold_write;
  assign result_slot = (pointer_r.result_near != '0) ? pointer_r.threshold_read
      : !pointer_r.threshold_read;

  always_comb begin
    pointer_nxt.start_turn = pointer_r.start_turn ^ i_copy_start;
    pointer_nxt.result_turn = pointer_r.result_turn ^ i_result_valid;
    pointer_nxt.threshold_write = i_copy_start ? start_slot : pointer_r.threshold_write;
    pointer_nxt.threshold_read = i_result_valid ? result_slot : pointer_r.threshold_read;
    pointer_nxt.start_near = near_count(i_copy_start, pointer_r.start_near);
    pointer_nxt.result_near = near_count(i_result_valid, pointer_r.result_near);
  end

  vae_tmr_reg #(
      .WIDTH($bits(pointer_t))
  ) u_pointer (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (pointer_nxt),
      .o_q       (pointer_r),
      .o_mismatch(pointer_seu)
  );

  // SETTINGS OF THE COPIES IN FLIGHT
  // Modes are read at P1 + 10 alone. Copies less than nine cycles apart need a relock at the
  // later start, and relocks come at least 19 cycles apart, so a mode slot is written again at
  // P1 + 10 or later.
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
        .i_load    (i_copy_start && (pointer_r.start_turn == 1'(s))),
        .i_d       (start_mode),
        .o_q       (slot_mode[s]),
        .o_mismatch(mode_seu)
    );

    vae_tmr_reg #(
        .WIDTH(N_MODULES * $bits(evb_thresholds_t))
    ) u_threshold (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (i_copy_start && (start_slot == 1'(s))),
        .i_d       (i_threshold),
        .o_q       (slot_threshold[s]),
        .o_mismatch(threshold_seu)
    );

    assign slot_seu[s] = mode_seu | threshold_seu;
  end

  // COPY AT P1 + 10
  // The crossing, latency and start count of the copy are the ring's business.
  /* verilator lint_off UNUSEDSIGNAL */
  evb_copy_t copy;
  /* verilator lint_on UNUSEDSIGNAL */
  assign copy = i_result_copy;

  logic [MAX_MODULES-1:0] active;
  logic [MAX_MODULES-1:0] raw;
  logic [MAX_MODULES-1:0] no_frame;
  logic headers_only;
  logic plain;
  logic [EVENT_HEADER_WORDS-1:0][WORD_W-1:0] head_nxt;

  always_comb begin
    active   = '0;
    raw      = '0;
    no_frame = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      active[m] = !i_result_cut && ((slot_mode[pointer_r.result_turn][m] == EVB_RAW)
          || (slot_mode[pointer_r.result_turn][m] == EVB_ZS));
      raw[m] = slot_mode[pointer_r.result_turn][m] == EVB_RAW;
      no_frame[m] = i_result[m].flags.no_frame;
    end
  end

  // A cut copy or one before the start has no cell data, so its subpackets are header words built
  // here. It stays out of the zero-suppression pipeline, which a copy that starts one to eight
  // cycles later may need.
  assign headers_only = i_result_cut || copy.before_start;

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

  // COPY CONTEXTS
  // Two copies are in flight at most from P1 + 10 to P1 + 17, because three starts need at least
  // ten cycles.
  typedef struct packed {
    logic busy;
    logic [STEP_W-1:0] step;  // cycles since P1 + 10
    logic [EVB_SLOT_W-1:0] slot;
    logic headers_only;
    logic [MAX_MODULES-1:0] active;
    logic [MAX_MODULES-1:0] raw;
  } context_state_t;

  typedef struct packed {
    logic [EVENT_HEADER_WORDS-1:0][WORD_W-1:0] head;
    evb_flags_t [MAX_MODULES-1:0] flags;
    bx_t [MAX_MODULES-1:0] frame_bx;
  } context_data_t;

  context_state_t [CONTEXTS-1:0] state_r;
  context_data_t [CONTEXTS-1:0] data_r;
  logic [CONTEXTS-1:0] load;
  logic [CONTEXTS-1:0] busy;
  logic [CONTEXTS-1:0] finishing;
  logic [CONTEXTS-1:0] context_seu;
  evb_flags_t [MAX_MODULES-1:0] result_flags;
  bx_t [MAX_MODULES-1:0] result_frame_bx;

  always_comb begin
    result_flags = '0;
    result_frame_bx = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      result_flags[m] = i_result[m].flags;
      result_frame_bx[m] = i_result[m].frame_bx;
    end
  end

  for (genvar x = 0; x < CONTEXTS; x++) begin : g_context
    context_state_t state_nxt;

    assign load[x] = i_result_valid && (pointer_r.result_turn == 1'(x));
    assign busy[x] = state_r[x].busy;
    assign finishing[x] = busy[x] && state_r[x].step == STEP_W'(STEPS);

    always_comb begin
      state_nxt = state_r[x];
      if (load[x]) begin
        state_nxt.busy = 1'b1;
        state_nxt.step = STEP_W'(1);
        state_nxt.slot = copy.slot;
        state_nxt.headers_only = headers_only;
        state_nxt.active = active;
        state_nxt.raw = raw;
      end else if (state_r[x].busy) begin
        state_nxt.busy = !finishing[x];
        state_nxt.step = state_r[x].step + 1'b1;
      end
    end

    vae_tmr_reg #(
        .WIDTH($bits(context_state_t))
    ) u_state (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (1'b1),
        .i_d       (state_nxt),
        .o_q       (state_r[x]),
        .o_mismatch(context_seu[x])
    );

    always_ff @(posedge i_clk) begin
      if (load[x]) begin
        data_r[x] <= '{head: head_nxt, flags: result_flags, frame_bx: result_frame_bx};
      end
    end
  end

  // MODULE SEQUENCE
  // A copy that reads the ring has the pipeline to itself, because no copy starts in the eight
  // cycles after it. Its step 0 is the cycle of its results.
  logic zs_busy;
  logic [STEP_W-1:0] zs_step;
  logic [MAX_MODULES-1:0] zs_active;
  logic [MAX_MODULES-1:0] zs_raw;

  always_comb begin
    zs_busy   = i_result_valid && !headers_only;
    zs_step   = '0;
    zs_active = active;
    zs_raw    = raw;
    for (int x = 0; x < CONTEXTS; x++) begin
      if (state_r[x].busy && !state_r[x].headers_only) begin
        zs_busy   = 1'b1;
        zs_step   = state_r[x].step;
        zs_active = state_r[x].active;
        zs_raw    = state_r[x].raw;
      end
    end
  end

  // ZERO SUPPRESSION
  logic [ZS_STAGES-1:0] zs_load;
  logic [MOD_W-1:0] feed_module;
  logic feed_active;
  logic feed_raw;
  evb_thresholds_t feed_threshold;
  evb_result_t feed_result;
  logic feed_slot;
  logic [SUB_WORDS-1:0][WORD_W-1:0] sub_words;
  logic [SUB_LEN_W-1:0] sub_length;
  logic zs_seu;

  always_comb begin
    for (int k = 0; k < ZS_STAGES; k++) begin
      zs_load[k] = zs_busy && 32'(zs_step) >= k && 32'(zs_step) < k + N_MODULES;
    end
  end

  // module 0 reads the slot picked with the results, the later modules the registered pointer
  assign feed_module = MOD_W'(zs_step);
  assign feed_slot   = (zs_step == '0) ? result_slot : pointer_r.threshold_read;

  always_comb begin
    feed_active = 1'b0;
    feed_raw = 1'b0;
    feed_threshold = '0;
    feed_result = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      if (feed_module == MOD_W'(m)) begin
        feed_active = zs_active[m];
        feed_raw = zs_raw[m];
        feed_threshold = slot_threshold[feed_slot][m];
        feed_result = i_result[m];
      end
    end
  end

  vae_evb_zs u_zs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (zs_load),
      .i_module   (feed_module),
      .i_active   (feed_active),
      .i_raw      (feed_raw),
      .i_threshold(feed_threshold),
      .i_result   (feed_result),
      .o_words    (sub_words),
      .o_length   (sub_length),
      .o_seu      (zs_seu)
  );

  // BODY
  // Each subpacket is ORed into the body at the count of the words before it.
  logic assemble;
  logic assemble_first;
  logic [FILL_W-1:0] offset;
  logic [FILL_W-1:0] fill;
  logic [BODY_WORDS-1:0][WORD_W-1:0] body_r;
  logic [BODY_WORDS-1:0][WORD_W-1:0] body_nxt;
  logic fill_seu;

  assign assemble = zs_busy && 32'(zs_step) >= ZS_STAGES && 32'(zs_step) < ZS_STAGES + N_MODULES;
  assign assemble_first = zs_step == STEP_W'(ZS_STAGES);
  assign offset = assemble_first ? '0 : fill;
  assign body_nxt = (assemble_first ? '0 : body_r)
      | ((BODY_WORDS * WORD_W)'(sub_words) << {offset, WORD_SHIFT'(0)});

  always_ff @(posedge i_clk) begin
    if (assemble) body_r <= body_nxt;
  end

  vae_tmr_reg #(
      .WIDTH(FILL_W)
  ) u_fill (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (assemble),
      .i_d       (offset + FILL_W'(sub_length)),
      .o_q       (fill),
      .o_mismatch(fill_seu)
  );

  // PACKET
  logic [EVB_SLOT_W-1:0] finish_slot;
  logic finish_headers_only;
  logic [MAX_MODULES-1:0] finish_active;
  logic [MAX_MODULES-1:0] finish_raw;
  context_data_t finish_data;
  logic [MAX_MODULES-1:0][WORD_W-1:0] header_words;
  logic [FILL_W-1:0] header_count;
  logic [LENGTH_W-1:0] length;
  logic [EVENT_HEADER_WORDS-1:0][WORD_W-1:0] finish_head;

  always_comb begin
    finish_slot = '0;
    finish_headers_only = 1'b0;
    finish_active = '0;
    finish_raw = '0;
    finish_data = '0;
    for (int x = 0; x < CONTEXTS; x++) begin
      if (finishing[x]) begin
        finish_slot = state_r[x].slot;
        finish_headers_only = state_r[x].headers_only;
        finish_active = state_r[x].active;
        finish_raw = state_r[x].raw;
        finish_data = data_r[x];
      end
    end
  end

  // subpacket headers of a copy without cell data, kept count 0
  always_comb begin
    header_words = '0;
    header_count = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      if (finish_active[m]) begin
        header_words[header_count] = (WORD_W'(m) << SH_MODULE_LSB)
            | (WORD_W'(finish_data.frame_bx[m]) << SH_BX_LSB)
            | (WORD_W'(finish_raw[m] ? EVB_RAW : EVB_ZS) << SH_MODE_LSB)
            | WORD_W'(finish_data.flags[m]);
        header_count = header_count + 1'b1;
      end
    end
  end

  assign length = LENGTH_W'(EVENT_HEADER_WORDS + 1)
      + LENGTH_W'(finish_headers_only ? header_count : fill);
  assign finish_head = {
    finish_data.head[1] | (WORD_W'(length) << EH_LENGTH_LSB), finish_data.head[0]
  };

  // ROW FETCH
  // The row writer reads the packet in place. The body register holds until the last row,
  // because the next copy that reads the ring fills it from its own P1 + 14, at least nine
  // cycles later. A cut or before-start packet takes one row, so only the body words of the
  // first row are replaced by its header words and zeros.
  logic packet_headers_only;
  logic [MAX_MODULES-1:0][WORD_W-1:0] packet_short_r;
  logic [EVENT_HEADER_WORDS-1:0][WORD_W-1:0] packet_head_r;
  logic [DATA_WORDS-1:0][WORD_W-1:0] packet;
  logic packet_seu;
  logic crc_seu;

  function automatic logic [DATA_WORDS-1:0][WORD_W-1:0] packet_of(
      input logic short, input logic [MAX_MODULES-1:0][WORD_W-1:0] short_words,
      input logic [EVENT_HEADER_WORDS-1:0][WORD_W-1:0] head,
      input logic [BODY_WORDS-1:0][WORD_W-1:0] long_body);
    logic [BODY_WORDS-1:0][WORD_W-1:0] body;
    body = long_body;
    if (short) begin
      for (int w = 0; w < STORE_MACROS - EVENT_HEADER_WORDS; w++) begin
        body[w] = (w < MAX_MODULES) ? short_words[w] : '0;
      end
    end
    return {body, head};
  endfunction

  vae_tmr_reg #(
      .WIDTH(1)
  ) u_packet (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (|finishing),
      .i_d       (finish_headers_only),
      .o_q       (packet_headers_only),
      .o_mismatch(packet_seu)
  );

  always_ff @(posedge i_clk) begin
    if (|finishing) begin
      packet_short_r <= header_words;
      packet_head_r  <= finish_head;
    end
  end

  assign packet = packet_of(packet_headers_only, packet_short_r, packet_head_r, body_r);

  vae_evb_crc u_crc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (|finishing),
      .i_slot       (finish_slot),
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

  assign o_seu = pointer_seu | (|slot_seu) | (|context_seu) | zs_seu | fill_seu | packet_seu
      | crc_seu;

  // ASSERTIONS
  logic [DATA_WORDS-1:0][WORD_W-1:0] finish_packet;
  logic [DATA_WORDS-1:0] word_inside;
  logic body_load;

  assign finish_packet = packet_of(finish_headers_only, header_words, finish_head, body_r);
  assign body_load = |finishing && !finish_headers_only;

  // words of the packet's rows from the trailer on are zero
  always_comb begin
    for (int w = 0; w < DATA_WORDS; w++) begin
      word_inside[w] = (w < 32'(length) - 1) || (finish_packet[w] == '0)
          || (w >= (32'(length) + STORE_MACROS - 1) / STORE_MACROS * STORE_MACROS);
    end
  end

  // A copy that reads the ring has no other copy start before its P1 + 9, which its modules need
  // from the pipeline and a packet of more than one row needs from the body register. Cut and
  // before-start copies write one row.
  // verilog_format: off
  a_result_after_start: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid |-> $past(i_copy_start, T_RESULT));
  a_copy_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && !i_result_cut && !copy.before_start |-> !$past(i_copy_start, 2)
      && !$past(i_copy_start, 3) && !$past(i_copy_start, 4) && !$past(i_copy_start, 5)
      && !$past(i_copy_start, 6) && !$past(i_copy_start, 7) && !$past(i_copy_start, 8)
      && !$past(i_copy_start, 9));
  a_body_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      assemble_first |-> !body_load && !$past(body_load, 1) && !$past(body_load, 2)
      && !$past(body_load, 3) && !$past(body_load, 4));
  // verilog_format: on
  a_cut_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && i_result_cut |-> !copy.before_start);
  a_before_start_no_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && copy.before_start |-> (active & ~no_frame) == '0);
  a_context_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid |-> (load & busy & ~finishing) == '0);
  a_module_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      assemble && sub_length != '0 |-> sub_words[0][SH_MODULE_LSB+:MOD_W]
      == MOD_W'(zs_step - STEP_W'(ZS_STAGES)));
  a_packet_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |finishing |-> (32'(length) >= EVENT_HEADER_WORDS + 1)
      && (32'(length) <= PACKET_WORDS_MAX));
  a_packet_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |finishing |-> &word_inside);

endmodule
