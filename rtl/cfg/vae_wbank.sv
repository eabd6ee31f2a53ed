// Two SECDED weight banks with the datapath decoders, the APB port and the scrubber.
module vae_wbank
  import vae_pkg::*;
  import vae_cfg_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    // APB setup phase
    input  logic                                                i_setup,
    input  logic                                                i_setup_bank,
    input  logic        [        BANK_ADDR_W-1:0]               i_setup_word,
    input  logic        [             WORD_W-1:0]               i_setup_wdata,
    // APB write, access phase
    input  logic                                                i_write,
    input  logic                                                i_write_bank,
    input  logic        [        BANK_ADDR_W-1:0]               i_write_word,
    output logic        [             WORD_W-1:0]               o_read_data,
    // datapath
    output conv_wt_t    [                    1:0]               o_conv_wt,
    output werr_t       [                    1:0]               o_conv_err,
    input  logic                                                i_dense_req,
    input  logic                                                i_dense_req_bank,
    input  logic        [                    1:0]               i_dense_req_slice,
    output logic        [DENSE_SLICE_WEIGHTS-1:0][WEIGHT_W-1:0] o_dense_slice,
    output werr_t                                               o_dense_slice_err,
    output dense_bias_t [                    1:0]               o_dense_bias,
    output werr_t       [                    1:0]               o_dense_bias_err,
    // errors and scrubber
    input  logic                                                i_werr_clear,
    output werr_info_t                                          o_werr_info,
    output logic                                                o_scrub_fix,
    output logic                                                o_scrub_pass,
    output logic                                                o_scrub_dbe,
    output logic                                                o_mismatch
);

  localparam int unsigned SET_WORDS = WORD_SHIFTS - WORD_CONV_BASE + 1;
  localparam int unsigned SLICE_W = DENSE_SLICE_WORDS * WORD_W;
  localparam int unsigned SLICE_INDEX_W = $clog2(DENSE_SLICE_WORDS);
  localparam logic [BANK_ADDR_W-1:0] LAST_WORD = BANK_ADDR_W'(BANK_WORDS - 1);

  logic [1:0][BANK_WORDS-1:0][CODEWORD_W-1:0] mem_r;
  logic [1:0][BANK_WORDS-1:0][CODEWORD_W-1:0] mem_nxt;

  logic [CODEWORD_W-1:0] write_codeword_r;
  logic [CODEWORD_W-1:0] setup_codeword;
  logic [CODEWORD_W-1:0] read_codeword_r;
  logic [BANK_ADDR_W-1:0] setup_word;

  scrub_state_t scrub_r;
  scrub_state_t scrub_nxt;
  logic [CODEWORD_W-1:0] scrub_codeword_r;
  logic [WORD_W-1:0] scrub_data_r;
  logic [WORD_W-1:0] scrub_data_nxt;
  logic [CODEWORD_W-1:0] scrub_fix_codeword;
  logic scrub_sbe;
  logic scrub_dbe;
  logic scrub_hit;
  logic scrub_write;

  logic [1:0][SET_WORDS-1:0][WORD_W-1:0] set_data;
  logic [1:0][SET_WORDS-1:0] set_sbe;
  logic [1:0][SET_WORDS-1:0] set_dbe;
  conv_wt_t [1:0] conv_wt_nxt;
  dense_bias_t [1:0] dense_bias_nxt;
  werr_t [1:0] conv_err_nxt;
  werr_t [1:0] dense_bias_err_nxt;
  logic [1:0] set_dbe_any_r;
  logic [1:0][BANK_ADDR_W-1:0] set_dbe_word_r;
  logic [1:0][BANK_ADDR_W-1:0] set_dbe_word_nxt;

  slice_request_t request_mux_r;
  slice_request_t request_decode_r;
  logic [DENSE_SLICE_WORDS-1:0][CODEWORD_W-1:0] slice_codeword_r;
  logic [DENSE_SLICE_WORDS-1:0][WORD_W-1:0] slice_data;
  logic [DENSE_SLICE_WORDS-1:0] slice_sbe;
  logic [DENSE_SLICE_WORDS-1:0] slice_dbe;
  logic [SLICE_W-1:0] slice_data_r;
  werr_t slice_err_r;
  logic [DENSE_SLICE_WORDS-1:0] slice_dbe_r;
  logic [SLICE_INDEX_W-1:0] slice_dbe_index;
  logic [BANK_ADDR_W-1:0] slice_base;

  werr_info_t info_r;
  werr_info_t info_nxt;
  werr_info_t datapath_event;
  logic [3:0] mismatch;

  function automatic logic [BANK_ADDR_W-1:0] slice_start(input logic [1:0] slice);
    case (slice)
      2'd1: return BANK_ADDR_W'(DENSE_SLICE_WORDS);
      2'd2: return BANK_ADDR_W'(2 * DENSE_SLICE_WORDS);
      default: return '0;
    endcase
  endfunction

  // STORAGE
  // One enable per word, and an APB write wins over a scrub writeback to the same word. The banks
  // are a packed array, so synthesis keeps them as flops and never infers a memory.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < BANK_WORDS; w++) begin
        if (i_write && i_write_bank == 1'(b) && i_write_word == BANK_ADDR_W'(w)) begin
          mem_nxt[b][w] = write_codeword_r;
        end else if (scrub_write && scrub_r.bank == 1'(b) && scrub_r.word == BANK_ADDR_W'(w)) begin
          mem_nxt[b][w] = scrub_fix_codeword;
        end else begin
          mem_nxt[b][w] = mem_r[b][w];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mem_r <= {2 * BANK_WORDS{CODEWORD_W'(0)}};
    else mem_r <= mem_nxt;
  end

  // APB PORT
  // The codeword to write is encoded in the setup phase, and the word to read is picked there too,
  // so the access phase only decodes.
  assign setup_word = i_setup_word < BANK_ADDR_W'(BANK_WORDS) ? i_setup_word : '0;

  vae_secded_enc u_write_enc (
      .i_data    (i_setup_wdata),
      .o_codeword(setup_codeword)
  );

  always_ff @(posedge i_clk) begin
    if (i_setup) begin
      write_codeword_r <= setup_codeword;
      read_codeword_r  <= mem_r[i_setup_bank][setup_word];
    end
  end

  // APB reads return corrected data and report no error flags.
  /* verilator lint_off PINCONNECTEMPTY */
  vae_secded_dec u_read_dec (
      .i_codeword(read_codeword_r),
      .o_data    (o_read_data),
      .o_sbe     (),
      .o_dbe     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // SCRUBBER
  assign scrub_hit = i_write && i_write_bank == scrub_r.bank && i_write_word == scrub_r.word;

  always_ff @(posedge i_clk) begin
    if (scrub_r.step == SCRUB_READ) scrub_codeword_r <= mem_r[scrub_r.bank][scrub_r.word];
    if (scrub_r.step == SCRUB_DECODE) scrub_data_r <= scrub_data_nxt;
  end

  vae_secded_dec u_scrub_dec (
      .i_codeword(scrub_codeword_r),
      .o_data    (scrub_data_nxt),
      .o_sbe     (scrub_sbe),
      .o_dbe     (scrub_dbe)
  );

  vae_secded_enc u_scrub_enc (
      .i_data    (scrub_data_r),
      .o_codeword(scrub_fix_codeword)
  );

  assign scrub_write = scrub_r.step == SCRUB_WRITE && scrub_r.sbe && !scrub_r.dirty && !scrub_hit;

  always_comb begin
    scrub_nxt = scrub_r;
    scrub_nxt.step = scrub_r.step + 1'b1;
    case (scrub_r.step)
      SCRUB_READ: scrub_nxt.dirty = scrub_hit;
      SCRUB_DECODE: begin
        scrub_nxt.dirty = scrub_r.dirty || scrub_hit;
        scrub_nxt.sbe   = scrub_sbe;
        scrub_nxt.dbe   = scrub_dbe;
      end
      SCRUB_NEXT: begin
        scrub_nxt.word = scrub_r.word == LAST_WORD ? '0 : scrub_r.word + 1'b1;
        if (scrub_r.word == LAST_WORD) scrub_nxt.bank = !scrub_r.bank;
      end
      default: ;
    endcase
  end

  vae_tmr_reg #(
      .WIDTH($bits(scrub_state_t))
  ) u_scrub_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (scrub_nxt),
      .o_q       (scrub_r),
      .o_mismatch(mismatch[0])
  );

  assign o_scrub_fix  = scrub_write;
  assign o_scrub_dbe  = scrub_r.step == SCRUB_WRITE && scrub_r.dbe;
  assign o_scrub_pass = scrub_r.step == SCRUB_NEXT && scrub_r.bank && scrub_r.word == LAST_WORD;

  // CONV AND BIAS DECODERS
  for (genvar b = 0; b < 2; b++) begin : g_set_bank
    for (genvar w = 0; w < SET_WORDS; w++) begin : g_word
      vae_secded_dec u_dec (
          .i_codeword(mem_r[b][WORD_CONV_BASE+w]),
          .o_data    (set_data[b][w]),
          .o_sbe     (set_sbe[b][w]),
          .o_dbe     (set_dbe[b][w])
      );
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int n = 0; n < CONV_WEIGHTS; n++) begin
        conv_wt_nxt[b].weight[n/9][n%9] =
            set_data[b][n/CONV_WEIGHTS_PER_WORD][WEIGHT_W*(n%CONV_WEIGHTS_PER_WORD)+:WEIGHT_W];
      end
      for (int f = 0; f < FILTERS; f++) begin
        conv_wt_nxt[b].bias[f] =
            set_data[b][WORD_CONV_BIAS-WORD_CONV_BASE+f/2][BIAS_W*(f%2)+:BIAS_W];
      end
      conv_wt_nxt[b].shift = set_data[b][WORD_SHIFTS-WORD_CONV_BASE][3:0];
      for (int o = 0; o < LATENTS; o++) begin
        dense_bias_nxt[b].bias[o] =
            set_data[b][WORD_DENSE_BIAS-WORD_CONV_BASE+o/2][BIAS_W*(o%2)+:BIAS_W];
      end
      dense_bias_nxt[b].shift = set_data[b][WORD_SHIFTS-WORD_CONV_BASE][7:4];

      conv_err_nxt[b] = '0;
      dense_bias_err_nxt[b] = '0;
      for (int w = 0; w < SET_WORDS; w++) begin
        if (w + WORD_CONV_BASE < WORD_DENSE_BIAS || w + WORD_CONV_BASE == WORD_SHIFTS) begin
          conv_err_nxt[b].sbe |= set_sbe[b][w];
          conv_err_nxt[b].dbe |= set_dbe[b][w];
        end
        if (w + WORD_CONV_BASE >= WORD_DENSE_BIAS) begin
          dense_bias_err_nxt[b].sbe |= set_sbe[b][w];
          dense_bias_err_nxt[b].dbe |= set_dbe[b][w];
        end
      end

      set_dbe_word_nxt[b] = '0;
      for (int w = SET_WORDS - 1; w >= 0; w--) begin
        if (set_dbe[b][w]) set_dbe_word_nxt[b] = BANK_ADDR_W'(WORD_CONV_BASE + w);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_conv_wt <= conv_wt_nxt;
    o_conv_err <= conv_err_nxt;
    o_dense_bias <= dense_bias_nxt;
    o_dense_bias_err <= dense_bias_err_nxt;
    set_dbe_word_r <= set_dbe_word_nxt;
    for (int b = 0; b < 2; b++) set_dbe_any_r[b] <= |set_dbe[b];
  end

  // DENSE SLICE PORT
  // One stage selects the 48 codewords of the requested slice, the next decodes them.
  vae_tmr_reg #(
      .WIDTH($bits(slice_request_t))
  ) u_request_mux (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       ({i_dense_req, i_dense_req_bank, i_dense_req_slice}),
      .o_q       (request_mux_r),
      .o_mismatch(mismatch[1])
  );

  vae_tmr_reg #(
      .WIDTH($bits(slice_request_t))
  ) u_request_decode (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (request_mux_r),
      .o_q       (request_decode_r),
      .o_mismatch(mismatch[2])
  );

  assign slice_base = slice_start(i_dense_req_slice);

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DENSE_SLICE_WORDS; i++) begin
      slice_codeword_r[i] <= mem_r[i_dense_req_bank][slice_base+BANK_ADDR_W'(i)];
    end
  end

  for (genvar i = 0; i < DENSE_SLICE_WORDS; i++) begin : g_slice_dec
    vae_secded_dec u_dec (
        .i_codeword(slice_codeword_r[i]),
        .o_data    (slice_data[i]),
        .o_sbe     (slice_sbe[i]),
        .o_dbe     (slice_dbe[i])
    );
  end

  always_ff @(posedge i_clk) begin
    slice_data_r <= slice_data;
    slice_err_r.sbe <= |slice_sbe;
    slice_err_r.dbe <= |slice_dbe;
    slice_dbe_r <= slice_dbe;
  end

  assign o_dense_slice = slice_data_r;
  assign o_dense_slice_err = slice_err_r;

  // FIRST DOUBLE-BIT ERROR
  // A slice request reads the conv and bias words of its bank as well, and slice words always
  // come before them, so the lowest failing word is a slice word whenever one failed.
  always_comb begin
    slice_dbe_index = '0;
    for (int i = DENSE_SLICE_WORDS - 1; i >= 0; i--) begin
      if (slice_dbe_r[i]) slice_dbe_index = SLICE_INDEX_W'(i);
    end

    datapath_event.valid = request_decode_r.valid && (|slice_dbe_r || set_dbe_any_r[request_decode_r.bank]);
    datapath_event.bank = request_decode_r.bank;
    datapath_event.word = |slice_dbe_r ? slice_start(request_decode_r.slice) +
        BANK_ADDR_W'(slice_dbe_index) : set_dbe_word_r[request_decode_r.bank];

    info_nxt = i_werr_clear ? '0 : info_r;
    if (!info_nxt.valid) begin
      if (datapath_event.valid) info_nxt = datapath_event;
      else if (o_scrub_dbe) info_nxt = '{valid: 1'b1, bank: scrub_r.bank, word: scrub_r.word};
    end
  end

  vae_tmr_reg #(
      .WIDTH($bits(werr_info_t))
  ) u_info (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (info_nxt),
      .o_q       (info_r),
      .o_mismatch(mismatch[3])
  );

  assign o_werr_info = info_r;
  assign o_mismatch  = |mismatch;

  // ASSERTIONS
  a_scrub_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scrub_r.word <= LAST_WORD);
  a_write_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> i_write_word <= LAST_WORD);
  a_dense_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dense_req |-> i_dense_req_slice < 2'd3);
  a_no_writeback_over_apb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_hit && scrub_r.step != SCRUB_NEXT |-> !scrub_write);
  a_info_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      info_r.valid && !i_werr_clear |=> $stable(
      info_r
  ));

endmodule
