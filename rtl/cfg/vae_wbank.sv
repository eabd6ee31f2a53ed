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

  localparam int unsigned DENSE_SLICES = WORD_CONV_BASE / DENSE_SLICE_WORDS;
  localparam int unsigned GROUPS = DENSE_SLICES + 1;  // the dense slices, then the set words
  localparam int unsigned SLICE_INDEX_W = $clog2(DENSE_SLICE_WORDS);
  localparam logic [BANK_ADDR_W-1:0] LAST_WORD = BANK_ADDR_W'(BANK_WORDS - 1);

  logic [1:0] bank_write;
  logic [1:0] bank_scrub_write;
  logic [1:0][DENSE_SLICES-1:0][DENSE_SLICE_WORDS-1:0][CODEWORD_W-1:0] dense_words;
  logic [1:0][GROUPS-1:0][CODEWORD_W-1:0] group_setup_codeword;
  logic [1:0][GROUPS-1:0][CODEWORD_W-1:0] group_scrub_codeword;
  logic [1:0][CODEWORD_W-1:0] bank_setup_codeword;
  logic [1:0][CODEWORD_W-1:0] bank_scrub_codeword;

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

  logic [1:0] set_dbe_any_r;
  logic [1:0][BANK_ADDR_W-1:0] set_dbe_word_r;

  slice_request_t request_mux_r;
  slice_request_t request_decode_r;
  logic [1:0] slice_group;
  logic [DENSE_SLICE_WORDS-1:0][CODEWORD_W-1:0] slice_codeword;
  logic [DENSE_SLICE_WORDS-1:0] slice_dbe_r;
  logic [SLICE_INDEX_W-1:0] slice_dbe_index;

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

  // BANK GROUPS
  // Each bank is three groups of dense slice words and one of set words, and each group keeps its
  // words as flops. A scrub writeback goes only to the bank that the scrubber visits.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_write[b] = i_write && i_write_bank == 1'(b);
    assign bank_scrub_write[b] = scrub_write && scrub_r.bank == 1'(b);

    for (genvar k = 0; k < DENSE_SLICES; k++) begin : g_dense
      vae_wbank_words #(
          .BASE (k * DENSE_SLICE_WORDS),
          .WORDS(DENSE_SLICE_WORDS)
      ) u_words (
          .i_clk           (i_clk),
          .i_rst_n         (i_rst_n),
          .i_write         (bank_write[b]),
          .i_write_word    (i_write_word),
          .i_write_codeword(write_codeword_r),
          .i_scrub_write   (bank_scrub_write[b]),
          .i_scrub_word    (scrub_r.word),
          .i_scrub_codeword(scrub_fix_codeword),
          .i_setup_word    (setup_word),
          .o_setup_codeword(group_setup_codeword[b][k]),
          .o_scrub_codeword(group_scrub_codeword[b][k]),
          .o_words         (dense_words[b][k])
      );
    end

    vae_wbank_set u_set (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_write         (bank_write[b]),
        .i_write_word    (i_write_word),
        .i_write_codeword(write_codeword_r),
        .i_scrub_write   (bank_scrub_write[b]),
        .i_scrub_word    (scrub_r.word),
        .i_scrub_codeword(scrub_fix_codeword),
        .i_setup_word    (setup_word),
        .o_setup_codeword(group_setup_codeword[b][DENSE_SLICES]),
        .o_scrub_codeword(group_scrub_codeword[b][DENSE_SLICES]),
        .o_conv_wt       (o_conv_wt[b]),
        .o_conv_err      (o_conv_err[b]),
        .o_dense_bias    (o_dense_bias[b]),
        .o_dense_bias_err(o_dense_bias_err[b]),
        .o_dbe_any       (set_dbe_any_r[b]),
        .o_dbe_word      (set_dbe_word_r[b])
    );
  end

  // A group reads zero unless it holds the addressed word, so the groups of a bank are ORed.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_setup_codeword[b] = '0;
      bank_scrub_codeword[b] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        bank_setup_codeword[b] |= group_setup_codeword[b][g];
        bank_scrub_codeword[b] |= group_scrub_codeword[b][g];
      end
    end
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
      read_codeword_r  <= bank_setup_codeword[i_setup_bank];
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
    if (scrub_r.step == SCRUB_READ) scrub_codeword_r <= bank_scrub_codeword[scrub_r.bank];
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

  // Slice 3 is never requested (a_dense_slice), and like slice_start it falls back to slice 0.
  assign slice_group = i_dense_req_slice == 2'd3 ? 2'd0 : i_dense_req_slice;
  assign slice_codeword = dense_words[i_dense_req_bank][slice_group];

  vae_wbank_dense u_dense (
      .i_clk     (i_clk),
      .i_codeword(slice_codeword),
      .o_data    (o_dense_slice),
      .o_err     (o_dense_slice_err),
      .o_dbe     (slice_dbe_r)
  );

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
