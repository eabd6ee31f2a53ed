// Frame aligner and CRC check of one module link.
module vae_aligner
  import vae_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  logic [ LINK_W-1:0]             i_data,
    input  logic                           i_realign,
    input  logic [COUNT_W-1:0]             i_lock_count,
    input  logic [COUNT_W-1:0]             i_unlock_count,
    output logic                           o_store,
    output bx_t                            o_frame_bx,
    output logic [  CELLS-1:0][CODE_W-1:0] o_frame_codes,
    output logic                           o_locked,
    output logic                           o_crc_err,
    output logic                           o_lock_loss,
    output logic                           o_seu
);

  // HEADER WORD FIELDS
  localparam int unsigned SYNC_LSB = 48;
  localparam int unsigned BX_LSB = 36;
  localparam int unsigned RESERVED_LSB = 24;
  localparam int unsigned CRC_LSB = 16;
  localparam int unsigned HEAD_CODE_W = 16;
  localparam int unsigned LAST_WORD = FRAME_WORDS - 1;
  localparam int unsigned BODY_WORDS = FRAME_WORDS - 2;
  localparam int unsigned CODE_BITS = CELLS * CODE_W;
  localparam logic [COUNT_W-1:0] STREAK_MAX = '1;

  function automatic logic [CRC_W-1:0] crc_word(input logic [CRC_W-1:0] seed,
                                                input logic [LINK_W-1:0] data);
    logic [CRC_W-1:0] crc;
    crc = seed;
    for (int bit_index = LINK_W - 1; bit_index >= 0; bit_index--) begin
      crc = {crc[CRC_W-2:0], 1'b0} ^ ((crc[CRC_W-1] ^ data[bit_index]) ? CRC_POLY : '0);
    end
    return crc;
  endfunction

  align_state_t state_r;
  align_state_t state_nxt;
  logic state_mismatch;

  logic first;
  logic last;
  logic sync_hit;
  logic start;
  logic advance;
  logic complete;
  logic good;
  logic [LINK_W-1:0] crc_data;
  logic [CRC_W-1:0] crc_in;
  logic [CRC_W-1:0] crc_calc;
  logic [COUNT_W-1:0] streak_inc;
  logic [COUNT_W-1:0] lock_limit;
  logic [COUNT_W-1:0] unlock_limit;
  logic lock_now;

  bx_t head_bx_r;
  logic [HEAD_CODE_W-1:0] head_codes_r;
  logic [BODY_WORDS-1:0][LINK_W-1:0] body_r;
  logic [CODE_BITS-1:0] frame_bits;  // cell 0 in the top bits

  // WORD TRACKING
  assign first = state_r.word == '0;
  assign last = state_r.word == FRAME_WORD_W'(LAST_WORD);
  assign sync_hit = i_data[LINK_W-1:SYNC_LSB] == SYNC_PATTERN;
  assign start = i_valid && first && (state_r.locked || sync_hit);
  assign advance = i_valid && !first;
  assign complete = i_valid && last;

  // CRC
  // Word 0 skips its CRC field. Eight leading zeros leave a zero-initialised CRC at zero, so the
  // 56 covered bits are right-aligned and run through the same 64-bit step.
  assign crc_data = first ? {{CRC_W{1'b0}}, i_data[LINK_W-1:RESERVED_LSB], i_data[HEAD_CODE_W-1:0]}
      : i_data;
  assign crc_in = first ? '0 : state_r.crc;
  assign crc_calc = crc_word(crc_in, crc_data);
  assign good = state_r.sync_ok && crc_calc == state_r.crc_rx;

  // LOCK DECISION
  assign streak_inc = state_r.streak == STREAK_MAX ? STREAK_MAX : state_r.streak + 1'b1;
  assign lock_limit = i_lock_count == '0 ? COUNT_W'(1) : i_lock_count;
  assign unlock_limit = i_unlock_count == '0 ? COUNT_W'(1) : i_unlock_count;
  assign lock_now = !state_r.locked && streak_inc >= lock_limit;

  always_comb begin
    state_nxt = state_r;
    state_nxt.crc_err = 1'b0;
    state_nxt.lock_loss = 1'b0;

    if (start) begin
      state_nxt.word = FRAME_WORD_W'(1);
      state_nxt.crc = crc_calc;
      state_nxt.crc_rx = i_data[CRC_LSB+:CRC_W];
      state_nxt.sync_ok = sync_hit;
    end else if (advance) begin
      state_nxt.word = last ? '0 : state_r.word + 1'b1;
      state_nxt.crc  = crc_calc;
    end

    if (complete) begin
      if (state_r.locked) begin
        if (good) begin
          state_nxt.streak = '0;
        end else if (streak_inc >= unlock_limit) begin
          state_nxt.locked = 1'b0;
          state_nxt.streak = '0;
          state_nxt.crc_err = 1'b1;
          state_nxt.lock_loss = 1'b1;
        end else begin
          state_nxt.streak  = streak_inc;
          state_nxt.crc_err = 1'b1;
        end
      end else if (!good) begin
        state_nxt.streak = '0;
      end else if (lock_now) begin
        state_nxt.locked = 1'b1;
        state_nxt.streak = '0;
      end else begin
        state_nxt.streak = streak_inc;
      end
    end

    // The word that meets a realign command is dropped with the rest of the frame.
    if (i_realign) begin
      state_nxt = '0;
      state_nxt.lock_loss = 1'b1;
    end
  end

  vae_tmr_reg #(
      .WIDTH($bits(align_state_t))
  ) u_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (state_nxt),
      .o_q       (state_r),
      .o_mismatch(state_mismatch)
  );

  // FRAME BUFFER
  always_ff @(posedge i_clk) begin
    if (start) begin
      head_bx_r <= i_data[BX_LSB+:BX_W];
      head_codes_r <= i_data[HEAD_CODE_W-1:0];
    end
    for (int unsigned index = 0; index < BODY_WORDS; index++) begin
      if (advance && state_r.word == FRAME_WORD_W'(index + 1)) begin
        body_r[BODY_WORDS-1-index] <= i_data;
      end
    end
  end

  // OUTPUTS
  assign o_store = complete && good && (state_r.locked || lock_now) && !i_realign;
  assign o_frame_bx = head_bx_r;
  assign frame_bits = {head_codes_r, body_r, i_data};

  always_comb begin
    for (int unsigned n = 0; n < CELLS; n++) begin
      o_frame_codes[n] = frame_bits[CODE_BITS-1-CODE_W*n-:CODE_W];
    end
  end

  assign o_locked = state_r.locked;
  assign o_crc_err = state_r.crc_err;
  assign o_lock_loss = state_r.lock_loss;
  assign o_seu = state_mismatch;

  // ASSERTIONS
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r.word <= FRAME_WORD_W'(LAST_WORD));
  a_store_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_store |=> state_r.locked);
  a_crc_err_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_nxt.crc_err |-> state_r.locked);
  a_lock_loss_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock_loss |-> !o_locked);

endmodule
