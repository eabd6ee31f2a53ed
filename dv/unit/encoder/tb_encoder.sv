// Convolution and dense stages against an integer model of the encoder.
module tb_encoder;
  import vae_pkg::*;

  localparam int CROSSINGS = 4000;
  localparam int MIN_RECORDS = 2000;
  localparam int MAX_ERRORS = 10;
  localparam int DRAIN = 32;  // cycles before an idle bank may be rewritten

  // WEIGHT KINDS, 0 is uniform
  localparam int W_MAX = 1;
  localparam int W_MIN = 2;
  localparam int W_EXTREME = 3;
  localparam int W_SMALL = 4;
  localparam int W_SPARSE = 5;

  // CELL KINDS
  localparam int C_UNIFORM = 0;
  localparam int C_FULL = 1;
  localparam int C_ZERO = 2;
  localparam int C_SPARSE = 3;
  localparam int C_SMALL = 4;
  localparam int C_EXTREME = 5;
  localparam int C_SINGLE = 6;

  logic clk;
  logic rst_n;
  logic flush;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // DUT
  tag_t cell_tag;
  logic [CELLS_PER_CYCLE-1:0][CELL_W-1:0] cells;
  conv_wt_t [1:0] conv_wt;
  werr_t [1:0] conv_err;
  tag_t act_tag;
  werr_t act_werr;
  logic [CELLS_PER_CYCLE-1:0][CELL_W-1:0] act;
  logic conv_seu;
  logic slice_req;
  logic slice_req_bank;
  logic [1:0] slice_req_index;
  logic [DENSE_SLICE_WEIGHTS-1:0][WEIGHT_W-1:0] slice;
  werr_t slice_err;
  dense_bias_t [1:0] dense_bias;
  werr_t [1:0] bias_err;
  tag_t rec_tag;
  werr_t rec_werr;
  logic [LATENTS-1:0][LATENT_W-1:0] latents;
  logic dense_seu;

  vae_conv u_conv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_tag       (cell_tag),
      .i_cells     (cells),
      .i_wt        (conv_wt),
      .i_wt_err    (conv_err),
      .o_tag       (act_tag),
      .o_werr      (act_werr),
      .o_act       (act),
      .o_seu_global(conv_seu)
  );

  vae_dense u_dense (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_tag         (act_tag),
      .i_werr        (act_werr),
      .i_act         (act),
      .o_wt_req      (slice_req),
      .o_wt_req_bank (slice_req_bank),
      .o_wt_req_slice(slice_req_index),
      .i_wt_slice    (slice),
      .i_wt_slice_err(slice_err),
      .i_bias        (dense_bias),
      .i_bias_err    (bias_err),
      .o_rec_tag     (rec_tag),
      .o_rec_werr    (rec_werr),
      .o_latents     (latents),
      .o_seu_global  (dense_seu)
  );

  // BANK CONTENT
  int wc[2][FILTERS][3][3];
  int bc[2][FILTERS];
  int sc[2];
  int wd[2][LATENTS][ACTS];
  int bd[2][LATENTS];
  int sd[2];
  logic [DENSE_SLICE_WEIGHTS-1:0][WEIGHT_W-1:0] slice_mem[2][SLOT_CYCLES];
  werr_t slice_err_mem[2][SLOT_CYCLES];
  bit extreme_bank[2];

  // SLICE PORT STAND-IN
  // Two register stages, as the configuration unit answers a request two cycles later. Without a
  // request the port carries noise so that a missed request shows up in the latents.
  logic req_r;
  logic req_bank_r;
  logic [1:0] req_index_r;

  always @(posedge clk) begin
    req_r <= slice_req;
    req_bank_r <= slice_req_bank;
    req_index_r <= slice_req_index;
    if (req_r && req_index_r < 2'(SLOT_CYCLES)) begin
      slice <= slice_mem[req_bank_r][req_index_r];
      slice_err <= slice_err_mem[req_bank_r][req_index_r];
    end else begin
      for (int t = 0; t < DENSE_SLICE_WEIGHTS; t++) slice[t] <= WEIGHT_W'($urandom);
      slice_err <= werr_t'(2'($urandom_range(3)));
    end
  end

  function automatic int pick_weight(int kind);
    case (kind)
      W_MAX: return 31;
      W_MIN: return -32;
      W_EXTREME: return ($urandom_range(1) != 0) ? 31 : -32;
      W_SMALL: return $urandom_range(6) - 3;
      W_SPARSE: return ($urandom_range(3) == 0) ? $urandom_range(63) - 32 : 0;
      default: return $urandom_range(63) - 32;
    endcase
  endfunction

  function automatic int pick_bias(int kind);
    case (kind)
      0: return ($urandom_range(1) != 0) ? 32767 : -32768;
      1: return $urandom_range(512) - 256;
      default: return $urandom_range(65535) - 32768;
    endcase
  endfunction

  function automatic werr_t pick_err();
    int roll;
    roll = $urandom_range(99);
    if (roll < 3) return '{sbe: 1'b0, dbe: 1'b1};
    if (roll < 5) return '{sbe: 1'b1, dbe: 1'b1};
    if (roll < 10) return '{sbe: 1'b1, dbe: 1'b0};
    return '0;
  endfunction

  task automatic write_bank(int b);
    int conv_kind;
    int dense_kind;
    int bias_kind;
    conv_kind  = $urandom_range(5);
    dense_kind = $urandom_range(5);
    bias_kind  = $urandom_range(3);
    for (int f = 0; f < FILTERS; f++) begin
      for (int u = 0; u < 3; u++) begin
        for (int v = 0; v < 3; v++) begin
          wc[b][f][u][v] = pick_weight(conv_kind);
          conv_wt[b].weight[f][3*u+v] = WEIGHT_W'(wc[b][f][u][v]);
        end
      end
      bc[b][f] = pick_bias(bias_kind);
      conv_wt[b].bias[f] = BIAS_W'(bc[b][f]);
    end
    sc[b] = $urandom_range(15);
    conv_wt[b].shift = SHIFT_W'(sc[b]);
    for (int o = 0; o < LATENTS; o++) begin
      for (int k = 0; k < ACTS; k++) wd[b][o][k] = pick_weight(dense_kind);
      bd[b][o] = pick_bias(bias_kind);
      dense_bias[b].bias[o] = BIAS_W'(bd[b][o]);
    end
    sd[b] = $urandom_range(15);
    dense_bias[b].shift = SHIFT_W'(sd[b]);

    // slice k, weight t = 16o + 4f + j holds wd[o][12f + 4k + j]
    for (int k = 0; k < SLOT_CYCLES; k++) begin
      for (int o = 0; o < LATENTS; o++) begin
        for (int f = 0; f < FILTERS; f++) begin
          for (int j = 0; j < CONV_OUT_COLS; j++) begin
            slice_mem[b][k][16*o+4*f+j] = WEIGHT_W'(wd[b][o][12*f+4*k+j]);
          end
        end
      end
      slice_err_mem[b][k] = pick_err();
    end
    conv_err[b] = pick_err();
    bias_err[b] = pick_err();
    extreme_bank[b] = conv_kind inside {W_MAX, W_MIN, W_EXTREME}
        && dense_kind inside {W_MAX, W_MIN, W_EXTREME} && bias_kind == 0;
  endtask

  // REFERENCE MODEL
  function automatic int rounded_shift_up(int value, int shift);
    int half;
    half = (shift > 0) ? (1 << (shift - 1)) : 0;
    return (value + half) >>> shift;
  endfunction

  task automatic encode(input int b, input int grid[CELLS], output int a[ACTS],
                        output int z[LATENTS]);
    for (int f = 0; f < FILTERS; f++) begin
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 4; j++) begin
          int acc;
          acc = bc[b][f];
          for (int u = 0; u < 3; u++) begin
            for (int v = 0; v < 3; v++) begin
              int row;
              int col;
              row = 2 * i + u - 1;
              col = 2 * j + v - 1;
              if (row >= 0 && row < ROWS && col >= 0 && col < COLS) begin
                acc += wc[b][f][u][v] * grid[COLS*row+col];
              end
            end
          end
          a[12*f+4*i+j] = rounded_shift_up((acc < 0) ? 0 : acc, sc[b]);
          if (a[12*f+4*i+j] > 255) a[12*f+4*i+j] = 255;
        end
      end
    end
    for (int o = 0; o < LATENTS; o++) begin
      int acc;
      acc = bd[b][o];
      for (int k = 0; k < ACTS; k++) acc += wd[b][o][k] * a[k];
      z[o] = rounded_shift_up(acc, sd[b]);
      if (z[o] < -8) z[o] = -8;
      if (z[o] > 7) z[o] = 7;
    end
  endtask

  // SCOREBOARD
  typedef struct {
    int first;
    int due;
    tag_t tag;
    werr_t werr;
    logic [CELLS_PER_CYCLE-1:0][CELL_W-1:0] act;
  } conv_item_t;

  typedef struct {
    int first;
    int due;
    tag_t tag;
    werr_t werr;
    logic [LATENTS-1:0][LATENT_W-1:0] latents;
  } rec_item_t;

  conv_item_t conv_q[$];
  rec_item_t rec_q[$];
  int cycle = 0;
  int errors = 0;
  int conv_checked = 0;
  int rec_checked = 0;
  int rec_live = 0;
  int rec_dbe_zeroed = 0;
  int rec_full_scale = 0;
  int rec_extreme = 0;
  int latent_saturated = 0;
  int latent_inner = 0;
  int flushes = 0;
  logic [15:0] sc_seen = '0;
  logic [15:0] sd_seen = '0;

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endtask

  task automatic check_outputs();
    if (conv_seu || dense_seu) fail("copy mismatch without an upset");
    if (conv_q.size() != 0 && conv_q[0].due == cycle) begin
      conv_item_t item;
      item = conv_q.pop_front();
      if (act_tag != item.tag) fail($sformatf("conv tag %h, expected %h", act_tag, item.tag));
      if (act_werr != item.werr) fail($sformatf("conv werr %b, expected %b", act_werr, item.werr));
      if (act != item.act) fail($sformatf("conv act %h, expected %h", act, item.act));
      conv_checked++;
    end else if (act_tag.valid) begin
      fail("unexpected conv beat");
    end
    if (rec_q.size() != 0 && rec_q[0].due == cycle) begin
      rec_item_t item;
      item = rec_q.pop_front();
      if (rec_tag != item.tag) fail($sformatf("record tag %h, expected %h", rec_tag, item.tag));
      if (rec_werr != item.werr)
        fail($sformatf("record werr %b, expected %b", rec_werr, item.werr));
      if (latents != item.latents) begin
        fail($sformatf("latents %h, expected %h", latents, item.latents));
      end
      rec_checked++;
    end else if (rec_tag.valid) begin
      fail("unexpected record beat");
    end
  endtask

  // A flush or reset in cycle n drops every beat that entered by cycle n and has not left yet.
  task automatic drop_in_flight();
    for (int n = conv_q.size() - 1; n >= 0; n--) begin
      if (conv_q[n].first <= cycle) conv_q.delete(n);
    end
    for (int n = rec_q.size() - 1; n >= 0; n--) begin
      if (rec_q[n].first <= cycle) rec_q.delete(n);
    end
  endtask

  function automatic int pick_cell(int kind, int index, int hot);
    case (kind)
      C_FULL: return 255;
      C_ZERO: return 0;
      C_SPARSE: return ($urandom_range(9) < 3) ? $urandom_range(255) : 0;
      C_SMALL: return $urandom_range(15);
      C_EXTREME: return ($urandom_range(1) != 0) ? 255 : 0;
      C_SINGLE: return (index == hot) ? 255 : 0;
      default: return $urandom_range(255);
    endcase
  endfunction

  // STIMULUS
  int grid[CELLS];
  int exp_act[ACTS];
  int exp_z[LATENTS];
  tag_t module_tag;
  int module_first;
  bit module_full;

  task automatic start_module(int m, int b, crossing_t crossing, bx_t bx, crossing_t due);
    int kind;
    int roll;
    int hot;
    roll = $urandom_range(99);
    hot  = $urandom_range(CELLS - 1);
    if (roll < 40) kind = C_UNIFORM;
    else if (roll < 55) kind = C_FULL;
    else if (roll < 60) kind = C_ZERO;
    else if (roll < 75) kind = C_SPARSE;
    else if (roll < 85) kind = C_SMALL;
    else if (roll < 95) kind = C_EXTREME;
    else kind = C_SINGLE;

    module_tag = '0;
    module_tag.valid = 1'b1;
    module_tag.mod = MOD_W'(m);
    module_tag.crossing = crossing;
    module_tag.bx = bx;
    module_tag.bank = 1'(b);
    module_tag.masked = ($urandom_range(9) == 0);
    module_tag.due = due;
    roll = $urandom_range(99);
    module_tag.mode = (roll < 75) ? MODE_ENCODER : mode_e'($urandom_range(3));
    module_tag.top_n = TOPN_W'($urandom);
    module_tag.threshold = CELL_W'($urandom);

    // Masked modules come with zero cells, but some carry data to prove the latents are gated.
    if (module_tag.masked && $urandom_range(2) != 0) kind = C_ZERO;
    for (int n = 0; n < CELLS; n++) grid[n] = pick_cell(kind, n, hot);
    module_full = (kind == C_FULL);
    encode(b, grid, exp_act, exp_z);
  endtask

  task automatic send_beat(int k);
    conv_item_t conv_item;
    module_tag.slot_cycle = 2'(k);
    cell_tag = module_tag;
    for (int n = 0; n < CELLS_PER_CYCLE; n++) cells[n] = CELL_W'(grid[CELLS_PER_CYCLE*k+n]);
    if (k == 0) module_first = cycle;

    conv_item.first = cycle;
    conv_item.due   = cycle + T_CONV;
    conv_item.tag   = module_tag;
    conv_item.werr  = conv_err[module_tag.bank];
    for (int f = 0; f < FILTERS; f++) begin
      for (int j = 0; j < CONV_OUT_COLS; j++) begin
        conv_item.act[4*f+j] = CELL_W'(exp_act[12*f+4*k+j]);
      end
    end
    conv_q.push_back(conv_item);

    if (k == SLOT_CYCLES - 1) begin
      rec_item_t rec_item;
      int b;
      bit keep;
      b = int'(module_tag.bank);
      rec_item.first = module_first;
      rec_item.due = cycle + T_CONV + T_DENSE;
      rec_item.tag = module_tag;
      rec_item.werr = conv_err[b] | bias_err[b] | slice_err_mem[b][0] | slice_err_mem[b][1]
          | slice_err_mem[b][2];
      keep = module_tag.mode == MODE_ENCODER && !module_tag.masked && !rec_item.werr.dbe;
      for (int o = 0; o < LATENTS; o++) begin
        rec_item.latents[o] = keep ? LATENT_W'(exp_z[o]) : '0;
      end
      rec_q.push_back(rec_item);

      // coverage
      if (module_tag.mode == MODE_ENCODER && !module_tag.masked) begin
        if (rec_item.werr.dbe) begin
          for (int o = 0; o < LATENTS; o++) begin
            if (exp_z[o] != 0) begin
              rec_dbe_zeroed++;
              break;
            end
          end
        end else begin
          rec_live++;
          sc_seen[sc[b]] = 1'b1;
          sd_seen[sd[b]] = 1'b1;
          if (module_full) rec_full_scale++;
          if (extreme_bank[b]) rec_extreme++;
          for (int o = 0; o < LATENTS; o++) begin
            if (exp_z[o] == -8 || exp_z[o] == 7) latent_saturated++;
            else if (exp_z[o] != 0) latent_inner++;
          end
        end
      end
    end
  endtask

  task automatic idle();
    cell_tag = '0;
    for (int n = 0; n < CELLS_PER_CYCLE; n++) cells[n] = CELL_W'($urandom);
  endtask

  // MAIN
  initial begin
    int seed;
    int active;
    int swap_after;
    int last_use[2];
    bit rewritten;
    int modules;
    crossing_t crossing;
    bx_t bx;
    crossing_t due;
    int reset_crossing;

    rst_n = 1'b0;
    flush = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_encoder: seed %0d", seed);

    write_bank(0);
    write_bank(1);
    active = 0;
    swap_after = 4;
    last_use[0] = 0;
    last_use[1] = 0;
    rewritten = 1'b1;
    modules = 3;
    crossing = CROSS_W'($urandom);
    reset_crossing = CROSSINGS / 2;
    idle();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < CROSSINGS; c++) begin
      bit abandoned;
      int flush_phase;
      abandoned   = 1'b0;
      flush_phase = ($urandom_range(39) == 0) ? $urandom_range(PHASES - 1) : -1;

      // Rewrite the idle bank once nothing in flight reads it, then swap a few crossings later.
      if (!rewritten && cycle > last_use[1-active] + DRAIN) begin
        write_bank(1 - active);
        rewritten = 1'b1;
      end
      swap_after--;
      if (rewritten && swap_after <= 0) begin
        active = 1 - active;
        rewritten = 1'b0;
        swap_after = 3 + $urandom_range(4);
      end
      if ($urandom_range(49) == 0) modules = 1 + $urandom_range(2);
      bx  = BX_W'($urandom);
      due = crossing + CROSS_W'(L_MIN + $urandom_range(L_MAX - L_MIN));

      for (int phase = 0; phase < PHASES; phase++) begin
        int m;
        int k;
        m = phase / SLOT_CYCLES;
        k = phase % SLOT_CYCLES;
        @(negedge clk);
        check_outputs();

        if (c == reset_crossing && phase == 4) rst_n = 1'b0;
        if (c == reset_crossing && phase == 7) rst_n = 1'b1;
        flush = (phase == flush_phase);
        if (k == 0) abandoned = 1'b0;
        if (m < modules && rst_n && !abandoned) begin
          if (k == 0) start_module(m, active, crossing, bx, due);
          send_beat(k);
          last_use[active] = cycle;
        end else begin
          idle();
        end
        if (flush || !rst_n) begin
          drop_in_flight();
          abandoned = 1'b1;
          if (flush) flushes++;
        end
        cycle++;
      end
      crossing++;
    end

    // drain
    repeat (DRAIN) begin
      @(negedge clk);
      check_outputs();
      flush = 1'b0;
      idle();
      cycle++;
    end

    $display("tb_encoder: %0d conv beats, %0d records checked, %0d flushes", conv_checked,
             rec_checked, flushes);
    $display("tb_encoder: %0d live encoder records, %0d zeroed by dbe, %0d full scale, %0d extreme",
             rec_live, rec_dbe_zeroed, rec_full_scale, rec_extreme);
    $display("tb_encoder: latents %0d saturated, %0d inside, shifts sc %h sd %h", latent_saturated,
             latent_inner, sc_seen, sd_seen);
    if (conv_q.size() != 0 || rec_q.size() != 0) fail("expected beats never came out");
    if (rec_checked < MIN_RECORDS) fail("too few records checked");
    if (rec_dbe_zeroed == 0) fail("no record was zeroed by a double-bit error");
    if (rec_full_scale == 0) fail("no full-scale module");
    if (rec_extreme == 0) fail("no module on extreme weights");
    if (latent_inner == 0 || latent_saturated == 0) fail("latents never inside or at the limits");
    if (sc_seen != '1 || sd_seen != '1) fail("not every shift value was used");
    if (errors != 0) $fatal(1, "tb_encoder: FAILED with %0d errors", errors);
    $display("tb_encoder: PASSED");
    $finish;
  end

endmodule
