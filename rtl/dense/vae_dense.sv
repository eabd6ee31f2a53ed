// Dense layer over three activation rows, latent rounding and saturation.
module vae_dense
  import vae_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_flush,
    input  tag_t                                                i_tag,
    input  werr_t                                               i_werr,
    input  logic        [    CELLS_PER_CYCLE-1:0][  CELL_W-1:0] i_act,
    output logic                                                o_wt_req,
    output logic                                                o_wt_req_bank,
    output logic        [                    1:0]               o_wt_req_slice,
    input  logic        [DENSE_SLICE_WEIGHTS-1:0][WEIGHT_W-1:0] i_wt_slice,
    input  werr_t                                               i_wt_slice_err,
    input  dense_bias_t [                    1:0]               i_bias,
    input  werr_t       [                    1:0]               i_bias_err,
    output tag_t                                                o_rec_tag,
    output werr_t                                               o_rec_werr,
    output logic        [            LATENTS-1:0][LATENT_W-1:0] o_latents,
    output logic                                                o_seu_global
);

  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_SIZE = CELLS_PER_CYCLE / GROUPS;
  localparam int unsigned PARTIAL_W = WEIGHT_PRODUCT_W + 2;
  localparam int unsigned START_W = BIAS_W + 1;

  // stage holding each step, the record register is the last
  localparam int unsigned ST_WEIGHT = DENSE_WT_LAT;
  localparam int unsigned ST_PRODUCT = ST_WEIGHT + 1;
  localparam int unsigned ST_PARTIAL = ST_PRODUCT + 1;
  localparam int unsigned ST_ACC = ST_PARTIAL + 1;
  localparam int unsigned ST_RECORD = ST_ACC + 1;

  if (ST_RECORD != T_DENSE) begin : g_latency_check
    $error("vae_dense: pipeline depth %0d differs from T_DENSE", ST_RECORD);
  end

  // WEIGHT REQUEST
  assign o_wt_req = i_tag.valid;
  assign o_wt_req_bank = i_tag.bank;
  assign o_wt_req_slice = i_tag.slot_cycle;

  // TAG PIPELINE
  tag_t  [ST_RECORD:1] stage_tag;
  werr_t [ST_RECORD:1] stage_werr;
  logic  [ST_RECORD:1] stage_keep;
  werr_t [ST_RECORD:1] stage_join;
  logic                record_last;

  assign record_last = stage_tag[ST_ACC].valid
      && stage_tag[ST_ACC].slot_cycle == 2'(SLOT_CYCLES - 1);

  // The slice and bias flags of the bank join where the slice arrives. The accumulate stage ORs
  // its own flags back in after the first beat, so the record carries those of all three beats.
  always_comb begin
    stage_keep = '1;
    stage_keep[1] = i_tag.valid;
    stage_keep[ST_PRODUCT] = stage_tag[ST_WEIGHT].valid;
    stage_keep[ST_ACC] = stage_tag[ST_PARTIAL].valid;
    stage_keep[ST_RECORD] = record_last;

    stage_join = '0;
    stage_join[1] = i_werr;
    stage_join[ST_PRODUCT] = i_wt_slice_err | i_bias_err[stage_tag[ST_WEIGHT].bank];
    if (stage_tag[ST_PARTIAL].slot_cycle != 2'd0) stage_join[ST_ACC] = stage_werr[ST_ACC];
  end

  vae_tag_pipe #(
      .DEPTH(ST_RECORD)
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

  assign o_rec_tag  = stage_tag[ST_RECORD];
  assign o_rec_werr = stage_werr[ST_RECORD];

  // ACTIVATION DELAY
  // The activations wait here for the slice requested on their arrival.
  logic [ST_WEIGHT:1][CELLS_PER_CYCLE-1:0][CELL_W-1:0] act_r;

  always_ff @(posedge i_clk) begin
    act_r[1] <= i_act;
    for (int unsigned s = 2; s <= ST_WEIGHT; s++) begin
      act_r[s] <= act_r[s-1];
    end
  end

  // MULTIPLY
  logic signed [WEIGHT_PRODUCT_W-1:0] product_r[LATENTS][CELLS_PER_CYCLE];
  logic signed [START_W-1:0] start_product_r[LATENTS];
  logic [SHIFT_W-1:0] shift_product_r;
  dense_bias_t bias;

  assign bias = i_bias[stage_tag[ST_WEIGHT].bank];

  always_ff @(posedge i_clk) begin
    for (int unsigned o = 0; o < LATENTS; o++) begin
      for (int unsigned p = 0; p < CELLS_PER_CYCLE; p++) begin
        product_r[o][p] <= weight_product(i_wt_slice[CELLS_PER_CYCLE*o+p], act_r[ST_WEIGHT][p]);
      end
      start_product_r[o] <= $signed(
          {bias.bias[o][BIAS_W-1], bias.bias[o]} + START_W'(round_offset(bias.shift))
      );
    end
    shift_product_r <= bias.shift;
  end

  // PARTIAL SUMS
  logic signed [PARTIAL_W-1:0] partial_r[LATENTS][GROUPS];
  logic signed [START_W-1:0] start_partial_r[LATENTS];
  logic [SHIFT_W-1:0] shift_partial_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned o = 0; o < LATENTS; o++) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        partial_r[o][g] <= PARTIAL_W'(product_r[o][GROUP_SIZE*g])
            + PARTIAL_W'(product_r[o][GROUP_SIZE*g+1]) + PARTIAL_W'(product_r[o][GROUP_SIZE*g+2])
            + PARTIAL_W'(product_r[o][GROUP_SIZE*g+3]);
      end
    end
    start_partial_r <= start_product_r;
    shift_partial_r <= shift_product_r;
  end

  // ACCUMULATE
  logic signed [DENSE_ACC_W-1:0] acc_r[LATENTS];
  logic [SHIFT_W-1:0] shift_acc_r;

  always_ff @(posedge i_clk) begin
    if (stage_tag[ST_PARTIAL].valid) begin
      for (int unsigned o = 0; o < LATENTS; o++) begin
        acc_r[o] <= ((stage_tag[ST_PARTIAL].slot_cycle == 2'd0) ?
            DENSE_ACC_W'(start_partial_r[o]) : acc_r[o]) + DENSE_ACC_W'(partial_r[o][0])
            + DENSE_ACC_W'(partial_r[o][1]) + DENSE_ACC_W'(partial_r[o][2])
            + DENSE_ACC_W'(partial_r[o][3]);
      end
      shift_acc_r <= shift_partial_r;
    end
  end

  // LATENTS
  // The rounding offset started the sum, so only the shift and the clamp remain.
  logic signed [DENSE_ACC_W-1:0] shifted[LATENTS];
  logic [LATENTS-1:0] in_range;
  logic keep;

  assign keep = stage_tag[ST_ACC].mode == MODE_ENCODER && !stage_tag[ST_ACC].masked
      && !stage_werr[ST_ACC].dbe;

  always_comb begin
    for (int unsigned o = 0; o < LATENTS; o++) begin
      shifted[o] = acc_r[o] >>> shift_acc_r;
      in_range[o] = shifted[o][DENSE_ACC_W-1:LATENT_W-1] == '0
          || shifted[o][DENSE_ACC_W-1:LATENT_W-1] == '1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (record_last) begin
      for (int unsigned o = 0; o < LATENTS; o++) begin
        if (!keep) o_latents[o] <= '0;
        else if (in_range[o]) o_latents[o] <= shifted[o][LATENT_W-1:0];
        else
          o_latents[o] <= {
            shifted[o][DENSE_ACC_W-1], {(LATENT_W - 1) {!shifted[o][DENSE_ACC_W-1]}}
          };
      end
    end
  end

  // ASSERTIONS
  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tag.valid && i_tag.slot_cycle != 2'd0 |-> stage_tag[1].valid
      && stage_tag[1].mod == i_tag.mod && stage_tag[1].slot_cycle == i_tag.slot_cycle - 2'd1);
  a_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wt_req |-> o_wt_req_slice < 2'(SLOT_CYCLES));
  a_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush |=> !stage_tag[1].valid && !o_rec_tag.valid);
  a_record_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_tag.valid |-> o_rec_tag.slot_cycle == 2'(SLOT_CYCLES - 1));
  a_record_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_tag.valid && i_tag.slot_cycle == 2'(SLOT_CYCLES - 1) |-> ##T_DENSE
      o_rec_tag == $past(
      i_tag, T_DENSE
  ));
  a_record_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_tag.valid |=> !o_rec_tag.valid);
  a_latents_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_tag.valid && (o_rec_tag.mode != MODE_ENCODER || o_rec_tag.masked || o_rec_werr.dbe)
      |-> o_latents == '0);
  a_record_werr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rec_tag.valid |-> o_rec_werr == '0);

endmodule
