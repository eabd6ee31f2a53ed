// Decode and calibrate pipeline of the cell stream.
module vae_calib
  import vae_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_flush,
    input  tag_t                                   i_tag,
    input  logic [CELLS_PER_CYCLE-1:0][CODE_W-1:0] i_codes,
    input  logic [CELLS_PER_CYCLE-1:0][ CAL_W-1:0] i_cal,
    input  logic [        SHIFT_W-1:0]             i_cal_shift,
    output tag_t                                   o_tag,
    output logic [CELLS_PER_CYCLE-1:0][CELL_W-1:0] o_cells,
    output logic                                   o_seu
);

  localparam int unsigned EXP_W = 4;
  localparam int unsigned MANT_W = 3;
  localparam int unsigned TAG_W = $bits(tag_t);
  localparam int unsigned CTL_W = TAG_W + SHIFT_W;
  localparam logic [CELL_W-1:0] CELL_MAX = '1;

  function automatic logic [LIN_W-1:0] decode(input logic [CODE_W-1:0] code);
    logic [ EXP_W-1:0] exponent;
    logic [MANT_W-1:0] mantissa;
    exponent = code[CODE_W-1:MANT_W];
    mantissa = code[MANT_W-1:0];
    if (exponent == '0) return LIN_W'(mantissa);
    return LIN_W'({1'b1, mantissa}) << (exponent - 1'b1);
  endfunction

  tag_t decode_tag_r;
  tag_t product_tag_r;
  tag_t cell_tag_r;
  logic [SHIFT_W-1:0] decode_shift_r;
  logic [SHIFT_W-1:0] product_shift_r;
  tag_t product_tag_nxt;
  tag_t cell_tag_nxt;
  logic [2:0] stage_mismatch;

  logic [CELLS_PER_CYCLE-1:0][LIN_W-1:0] lin_r;
  logic [CELLS_PER_CYCLE-1:0][CAL_W-1:0] cal_r;
  logic [CELLS_PER_CYCLE-1:0][PRODUCT_W-1:0] product_r;
  logic [CELLS_PER_CYCLE-1:0][CELL_W-1:0] cells_nxt;
  logic [CELLS_PER_CYCLE-1:0][CELL_W-1:0] cells_r;
  logic [CELLS_PER_CYCLE-1:0][PRODUCT_W-1:0] shifted;

  // TAG PIPELINE
  // A flush drops the beats in flight but keeps the one read in the flush cycle, which is the
  // first beat of the crossing that starts there.
  assign product_tag_nxt = i_flush ? '0 : decode_tag_r;
  assign cell_tag_nxt = i_flush ? '0 : product_tag_r;

  vae_tmr_reg #(
      .WIDTH(CTL_W)
  ) u_decode_tag (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       ({i_tag, i_cal_shift}),
      .o_q       ({decode_tag_r, decode_shift_r}),
      .o_mismatch(stage_mismatch[0])
  );

  vae_tmr_reg #(
      .WIDTH(CTL_W)
  ) u_product_tag (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       ({product_tag_nxt, decode_shift_r}),
      .o_q       ({product_tag_r, product_shift_r}),
      .o_mismatch(stage_mismatch[1])
  );

  vae_tmr_reg #(
      .WIDTH(TAG_W)
  ) u_cell_tag (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (cell_tag_nxt),
      .o_q       (cell_tag_r),
      .o_mismatch(stage_mismatch[2])
  );

  // DECODE
  always_ff @(posedge i_clk) begin
    for (int unsigned n = 0; n < CELLS_PER_CYCLE; n++) begin
      lin_r[n] <= decode(i_codes[n]);
      cal_r[n] <= i_cal[n];
    end
  end

  // MULTIPLY
  always_ff @(posedge i_clk) begin
    for (int unsigned n = 0; n < CELLS_PER_CYCLE; n++) begin
      product_r[n] <= PRODUCT_W'(lin_r[n]) * PRODUCT_W'(cal_r[n]);
    end
  end

  // SHIFT AND SATURATE
  always_comb begin
    for (int unsigned n = 0; n < CELLS_PER_CYCLE; n++) begin
      shifted[n] = product_r[n] >> product_shift_r;
      if (!product_tag_r.valid || product_tag_r.masked) cells_nxt[n] = '0;
      else if (shifted[n][PRODUCT_W-1:CELL_W] != '0) cells_nxt[n] = CELL_MAX;
      else cells_nxt[n] = shifted[n][CELL_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    cells_r <= cells_nxt;
  end

  // OUTPUTS
  assign o_tag   = cell_tag_r;
  assign o_cells = cells_r;
  assign o_seu   = |stage_mismatch;

  // ASSERTIONS
  a_decode_to_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decode_tag_r.valid && !i_flush |=> product_tag_r.valid);
  a_product_to_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      product_tag_r.valid && !i_flush |=> cell_tag_r.valid);
  a_flush_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush |=> !product_tag_r.valid && !cell_tag_r.valid);
  a_masked_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag.masked |-> o_cells == '0);

endmodule
