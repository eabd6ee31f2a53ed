// Stride-2 3x3 convolution, ReLU and requantization, one output row per cycle.
module vae_conv
  import vae_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_flush,
    input  tag_t                                       i_tag,
    input  logic     [CELLS_PER_CYCLE-1:0][CELL_W-1:0] i_cells,
    input  conv_wt_t [                1:0]             i_wt,
    input  werr_t    [                1:0]             i_wt_err,
    output tag_t                                       o_tag,
    output werr_t                                      o_werr,
    output logic     [CELLS_PER_CYCLE-1:0][CELL_W-1:0] o_act,
    output logic                                       o_seu_global
);

  localparam int unsigned TAPS = 3;
  localparam int unsigned ROW_SUM_W = CONV_ACC_W;
  localparam int unsigned BIAS_SUM_W = BIAS_W + 1;

  // TAG PIPELINE
  tag_t  [T_CONV:1] stage_tag;
  werr_t [T_CONV:1] stage_werr;
  logic  [T_CONV:1] stage_keep;
  werr_t [T_CONV:1] stage_join;

  // first stage gating and flags
  always_comb begin
    stage_keep    = '1;
    stage_keep[1] = i_tag.valid;
    stage_join    = '0;
    stage_join[1] = i_wt_err[i_tag.bank];
  end

  vae_tag_pipe #(
      .DEPTH(T_CONV)
  ) u_tag_pipe (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_tag     (i_tag),
      .i_keep    (stage_keep),
      .i_werr    (stage_join),
      .o_tag     (stage_tag),
      .o_werr    (stage_werr),
      .o_mismatch(o_seu_global)
  );

  assign o_tag  = stage_tag[T_CONV];
  assign o_werr = stage_werr[T_CONV];

  // WINDOW AND WEIGHTS
  logic [TAPS-1:0][COLS-1:0][CELL_W-1:0] window_r;  // grid rows 2k-1, 2k, 2k+1
  conv_wt_t wt_r;

  // The top row is the bottom row of the previous beat, which belongs to the same module because
  // its three beats arrive back to back. Row -1 above the first beat is padding.
  always_ff @(posedge i_clk) begin
    if (i_tag.slot_cycle == 2'd0) window_r[0] <= '0;
    else window_r[0] <= window_r[TAPS-1];
    window_r[1] <= i_cells[COLS-1:0];
    window_r[2] <= i_cells[CELLS_PER_CYCLE-1:COLS];
    wt_r <= i_wt[i_tag.bank];
  end

  // MULTIPLY
  logic [TAPS-1:0][COLS:0][CELL_W-1:0] padded;  // column c of the grid at index c + 1
  logic signed [WEIGHT_PRODUCT_W-1:0] product_r[FILTERS][CONV_OUT_COLS][TAPS][TAPS];
  logic signed [BIAS_SUM_W-1:0] bias_round_r[FILTERS];
  logic [SHIFT_W-1:0] shift_product_r;

  always_comb begin
    for (int unsigned u = 0; u < TAPS; u++) begin
      padded[u][0] = '0;
      for (int unsigned c = 0; c < COLS; c++) begin
        padded[u][c+1] = window_r[u][c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned f = 0; f < FILTERS; f++) begin
      for (int unsigned j = 0; j < CONV_OUT_COLS; j++) begin
        for (int unsigned u = 0; u < TAPS; u++) begin
          for (int unsigned v = 0; v < TAPS; v++) begin
            product_r[f][j][u][v] <= weight_product(wt_r.weight[f][TAPS*u+v], padded[u][2*j+v]);
          end
        end
      end
      bias_round_r[f] <= $signed(
          {wt_r.bias[f][BIAS_W-1], wt_r.bias[f]} + BIAS_SUM_W'(round_offset(wt_r.shift))
      );
    end
    shift_product_r <= wt_r.shift;
  end

  // ROW SUMS
  logic signed [ROW_SUM_W-1:0] row_sum_r[FILTERS][CONV_OUT_COLS][TAPS];
  logic [SHIFT_W-1:0] shift_sum_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned f = 0; f < FILTERS; f++) begin
      for (int unsigned j = 0; j < CONV_OUT_COLS; j++) begin
        row_sum_r[f][j][0] <= ROW_SUM_W'(bias_round_r[f]) + ROW_SUM_W'(product_r[f][j][0][0])
            + ROW_SUM_W'(product_r[f][j][0][1]) + ROW_SUM_W'(product_r[f][j][0][2]);
        for (int unsigned u = 1; u < TAPS; u++) begin
          row_sum_r[f][j][u] <= ROW_SUM_W'(product_r[f][j][u][0])
              + ROW_SUM_W'(product_r[f][j][u][1]) + ROW_SUM_W'(product_r[f][j][u][2]);
        end
      end
    end
    shift_sum_r <= shift_product_r;
  end

  // ACCUMULATE
  logic signed [CONV_ACC_W-1:0] acc_r[FILTERS][CONV_OUT_COLS];
  logic [SHIFT_W-1:0] shift_acc_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned f = 0; f < FILTERS; f++) begin
      for (int unsigned j = 0; j < CONV_OUT_COLS; j++) begin
        acc_r[f][j] <= row_sum_r[f][j][0] + row_sum_r[f][j][1] + row_sum_r[f][j][2];
      end
    end
    shift_acc_r <= shift_sum_r;
  end

  // REQUANTIZE
  // The rounding offset already sits in the bias, so ReLU and the 8-bit limit reduce to a clamp
  // of the shifted sum: a negative sum plus the offset never reaches one step.
  logic signed [CONV_ACC_W-1:0] shifted[FILTERS][CONV_OUT_COLS];

  always_comb begin
    for (int unsigned f = 0; f < FILTERS; f++) begin
      for (int unsigned j = 0; j < CONV_OUT_COLS; j++) begin
        shifted[f][j] = acc_r[f][j] >>> shift_acc_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned f = 0; f < FILTERS; f++) begin
      for (int unsigned j = 0; j < CONV_OUT_COLS; j++) begin
        if (shifted[f][j][CONV_ACC_W-1]) o_act[CONV_OUT_COLS*f+j] <= '0;
        else if (|shifted[f][j][CONV_ACC_W-2:CELL_W]) o_act[CONV_OUT_COLS*f+j] <= '1;
        else o_act[CONV_OUT_COLS*f+j] <= shifted[f][j][CELL_W-1:0];
      end
    end
  end

  // ASSERTIONS
  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tag.valid && i_tag.slot_cycle != 2'd0 |-> stage_tag[1].valid
      && stage_tag[1].mod == i_tag.mod && stage_tag[1].slot_cycle == i_tag.slot_cycle - 2'd1);
  a_slot_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tag.valid |-> i_tag.slot_cycle < 2'(SLOT_CYCLES));
  a_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !stage_tag[1].valid);
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_tag.valid |-> ##T_CONV o_tag == $past(
      i_tag, T_CONV
  ));
  a_werr_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_tag.valid |-> o_werr == '0);

endmodule
