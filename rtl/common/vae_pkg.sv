// Shared parameters, field widths, formats and stream types of Veronica-AE.
package vae_pkg;

  // SIZE
  parameter int unsigned MAX_MODULES = 3;
  parameter int unsigned MAX_LANES = 8;
  parameter int unsigned CELLS = 48;
  parameter int unsigned ROWS = 6;
  parameter int unsigned COLS = 8;
  parameter int unsigned CELLS_PER_CYCLE = 16;
  parameter int unsigned SLOT_CYCLES = 3;
  parameter int unsigned PHASES = 9;
  parameter int unsigned FRAME_WORDS = 6;
  parameter int unsigned LATENTS = 16;
  parameter int unsigned FILTERS = 4;
  parameter int unsigned CONV_OUT_COLS = 4;
  parameter int unsigned ACTS = 48;

  // WIDTHS
  parameter int unsigned MOD_W = 2;
  parameter int unsigned PHASE_W = 4;
  parameter int unsigned CROSS_W = 16;
  parameter int unsigned BX_W = 12;
  parameter int unsigned BX_MAX = 3563;
  parameter int unsigned CODE_W = 7;
  parameter int unsigned LIN_W = 22;
  parameter int unsigned CELL_W = 8;
  parameter int unsigned CAL_W = 8;
  parameter int unsigned SHIFT_W = 4;
  parameter int unsigned WEIGHT_W = 6;
  parameter int unsigned BIAS_W = 16;
  parameter int unsigned CONV_ACC_W = 18;
  parameter int unsigned DENSE_ACC_W = 20;
  parameter int unsigned LATENT_W = 4;
  parameter int unsigned ADDR_W = 6;
  parameter int unsigned ENTRY_W = ADDR_W + CODE_W;
  parameter int unsigned SUM_W = 14;
  parameter int unsigned LANE_W = 32;
  parameter int unsigned LINK_W = 64;
  parameter int unsigned TOPN_W = 4;
  parameter int unsigned TOPN_MAX = 12;
  parameter int unsigned FIXED_WORDS_MAX = 5;
  parameter int unsigned FIXED_WORDS_W = 3;
  parameter int unsigned LAT_W = 5;
  parameter int unsigned DELAY_W = 3;
  parameter int unsigned DELAY_MAX = 6;
  parameter int unsigned GUAR_W = 3;
  parameter int unsigned QUANTUM_W = 4;
  parameter int unsigned DEFICIT_W = 5;
  parameter int unsigned COUNT_W = 4;
  parameter int unsigned AGE_W = 5;
  parameter int unsigned CTR_W = 16;

  // LATENCY AND SCHEDULE
  parameter int unsigned L_MIN = 6;
  parameter int unsigned L_MAX = 16;
  parameter int unsigned L_RESET = 8;
  parameter int unsigned TRUNC_SLACK = 4;
  parameter int unsigned ELIGIBLE_AFTER = 3;
  parameter int unsigned RECORD_BUDGET = 27;
  parameter int unsigned SWAP_LEAD = 3;
  parameter int unsigned BANK_HOLD_CROSSINGS = 2;
  parameter int unsigned STROBE_RELOCK = 3;
  parameter int unsigned DELAY_SLOTS = 8;
  parameter int unsigned RING_DEPTH = 16;

  // cycle of each stream relative to the datapath boundary, module m adds 3m, slot cycle k adds k
  parameter int unsigned T_CELL = 3;
  parameter int unsigned T_ENTRIES = 9;

  // THRESHOLD BUFFER
  parameter int unsigned REGION_ENTRIES = 256;
  parameter int unsigned REGION_W = 8;
  parameter int unsigned TBUF_BANKS = 16;
  parameter int unsigned DESCRIPTORS = 16;
  parameter int unsigned DESC_W = 4;
  parameter int unsigned RECORD_WORDS_W = 5;

  // WEIGHT BANKS
  parameter int unsigned WORD_W = 32;
  parameter int unsigned CHECK_W = 7;
  parameter int unsigned CODEWORD_W = WORD_W + CHECK_W;
  parameter int unsigned BANK_WORDS = 163;
  parameter int unsigned BANK_ADDR_W = 8;
  parameter int unsigned DENSE_SLICE_WORDS = 48;
  parameter int unsigned DENSE_SLICE_WEIGHTS = 256;
  parameter int unsigned CONV_WEIGHTS = 36;
  parameter int unsigned WORD_DENSE_BASE = 0;
  parameter int unsigned WORD_CONV_BASE = 144;
  parameter int unsigned CONV_WEIGHT_WORDS = 8;
  parameter int unsigned CONV_WEIGHTS_PER_WORD = 5;
  parameter int unsigned WORD_CONV_BIAS = 152;
  parameter int unsigned WORD_DENSE_BIAS = 154;
  parameter int unsigned WORD_SHIFTS = 162;
  parameter int unsigned DENSE_WT_LAT = 2;
  parameter int unsigned SCRUB_INTERVAL = 4;

  // LINK FRAME
  parameter logic [15:0] SYNC_PATTERN = 16'hA5C3;
  parameter logic [7:0] CRC_POLY = 8'h07;

  // COUNTERS
  parameter int unsigned MOD_COUNTERS = 5;
  parameter int unsigned CTR_SEU = 0;
  parameter int unsigned CTR_CRC = 1;
  parameter int unsigned CTR_TRUNC = 2;
  parameter int unsigned CTR_BX_MISMATCH = 3;
  parameter int unsigned CTR_LOCK_LOSS = 4;

  parameter int unsigned GLOB_COUNTERS = 9;
  parameter int unsigned GCTR_SEU = 0;
  parameter int unsigned GCTR_WERR_CORR = 1;
  parameter int unsigned GCTR_WERR_UNCORR = 2;
  parameter int unsigned GCTR_SCRUB_FIX = 3;
  parameter int unsigned GCTR_SCRUB_PASS = 4;
  parameter int unsigned GCTR_WATCHDOG = 5;
  parameter int unsigned GCTR_STROBE_ERR = 6;
  parameter int unsigned GCTR_SWAP_REFUSED = 7;
  parameter int unsigned GCTR_FIXED_DISCARD = 8;

  // interrupt status bits, per-module groups add the module index
  parameter int unsigned IRQ_WATCHDOG = 0;
  parameter int unsigned IRQ_STROBE = 1;
  parameter int unsigned IRQ_WERR = 2;
  parameter int unsigned IRQ_SWAP_REFUSED = 3;
  parameter int unsigned IRQ_SEU = 4;
  parameter int unsigned IRQ_TRUNC = 8;
  parameter int unsigned IRQ_LOCK_LOSS = 12;
  parameter int unsigned IRQ_CRC = 16;
  parameter int unsigned IRQ_MISALIGNED = 20;

  // LANE FORMATS
  parameter logic [1:0] HEADER_MARKER = 2'b10;

  typedef enum logic [1:0] {
    MODE_DISABLED = 2'd0,
    MODE_ENCODER = 2'd1,
    MODE_TOPN = 2'd2,
    MODE_THRESHOLD = 2'd3
  } mode_e;

  typedef logic [CROSS_W-1:0] crossing_t;
  typedef logic [BX_W-1:0] bx_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  // per-module settings, input side
  typedef struct packed {
    mode_e mode;
    logic [TOPN_W-1:0] top_n;
    logic [CELL_W-1:0] threshold;
    logic [SHIFT_W-1:0] cal_shift;
    logic [DELAY_W-1:0] delay;
  } mod_cfg_t;

  // per-module settings, output side
  typedef struct packed {
    mode_e mode;
    logic [TOPN_W-1:0] top_n;
    logic [GUAR_W-1:0] guarantee;
    logic [GUAR_W-1:0] cap;
    logic [QUANTUM_W-1:0] quantum;
  } out_cfg_t;

  typedef struct packed {
    logic [LAT_W-1:0]   latency;
    logic [COUNT_W-1:0] bcr_delay;
    logic [COUNT_W-1:0] lock_count;
    logic [COUNT_W-1:0] unlock_count;
    logic [COUNT_W-1:0] mismatch_count;
  } glob_cfg_t;

  // tag carried by every stream beat, held in triplicated registers at each stage
  typedef struct packed {
    logic valid;
    logic [MOD_W-1:0] mod;
    logic [1:0] slot_cycle;
    crossing_t crossing;
    bx_t bx;
    logic bank;
    logic masked;
    crossing_t due;
    mode_e mode;
    logic [TOPN_W-1:0] top_n;
    logic [CELL_W-1:0] threshold;
  } tag_t;

  typedef struct packed {
    logic sbe;
    logic dbe;
  } werr_t;

  // decoded weights
  typedef struct packed {
    logic [FILTERS-1:0][8:0][WEIGHT_W-1:0] weight;
    logic [FILTERS-1:0][BIAS_W-1:0] bias;
    logic [SHIFT_W-1:0] shift;
  } conv_wt_t;

  typedef struct packed {
    logic [LATENTS-1:0][BIAS_W-1:0] bias;
    logic [SHIFT_W-1:0] shift;
  } dense_bias_t;

  // crossing header fields of one module
  typedef struct packed {
    logic [2:0] words;
    logic masked;
    logic werr;
    logic truncated;
  } head_mod_t;

  parameter int unsigned HEAD_MOD_W = $bits(head_mod_t);

  // threshold record header word 0 fields
  parameter int unsigned TH_KIND_BIT = 30;
  parameter int unsigned TH_COUNT_LSB = 24;
  parameter int unsigned TH_SUM_LSB = 10;
  parameter int unsigned TH_AGE_LSB = 5;
  parameter int unsigned TH_CUT_BIT = 4;

  function automatic logic [FIXED_WORDS_W-1:0] fixed_words(input mode_e mode,
                                                           input logic [TOPN_W-1:0] top_n);
    logic [7:0] bits;
    bits = 8'(top_n) * 8'(ENTRY_W);
    case (mode)
      MODE_ENCODER: return FIXED_WORDS_W'(2);
      MODE_TOPN: return FIXED_WORDS_W'((bits + 8'd31) >> 5);
      default: return '0;
    endcase
  endfunction

  function automatic logic [CODE_W-1:0] encode_cell(input logic [CELL_W-1:0] value);
    logic [3:0] exponent;
    logic [2:0] mantissa;
    exponent = '0;
    mantissa = value[2:0];
    for (int bit_index = 3; bit_index < CELL_W; bit_index++) begin
      if (value[bit_index]) begin
        exponent = 4'(bit_index - 2);
        mantissa = 3'(value >> (bit_index - 3));
      end
    end
    return {exponent, mantissa};
  endfunction

  // SECDED CODE
  // Hsiao (39,32) column of each data bit: 32 of the 35 weight-3 patterns, leaving out 7'h07,
  // 7'h38 and 7'h43 so that every check bit covers 13 or 14 data bits.
  // verilog_format: off
  parameter logic [CHECK_W-1:0] SECDED_COLUMN[WORD_W] = '{
      7'h0B, 7'h0D, 7'h0E, 7'h13, 7'h15, 7'h16, 7'h19, 7'h1A,
      7'h1C, 7'h23, 7'h25, 7'h26, 7'h29, 7'h2A, 7'h2C, 7'h31,
      7'h32, 7'h34, 7'h45, 7'h46, 7'h49, 7'h4A, 7'h4C, 7'h51,
      7'h52, 7'h54, 7'h58, 7'h61, 7'h62, 7'h64, 7'h68, 7'h70
  };
  // verilog_format: on

  // INPUT UNIT
  parameter int unsigned CRC_W = 8;
  parameter int unsigned FRAME_WORD_W = 3;
  parameter int unsigned SLOT_W = 3;
  parameter int unsigned PRODUCT_W = LIN_W + CAL_W;

  // aligner control of one module
  typedef struct packed {
    logic locked;
    logic [FRAME_WORD_W-1:0] word;  // index of the next word within the frame
    logic [COUNT_W-1:0] streak;  // good frames while searching, bad frames while locked
    logic sync_ok;
    logic [CRC_W-1:0] crc;
    logic [CRC_W-1:0] crc_rx;
    logic crc_err;
    logic lock_loss;
  } align_state_t;

  // delay-line control and BX check of one module
  typedef struct packed {
    logic [DELAY_SLOTS-1:0] valid;
    logic [COUNT_W-1:0] mismatches;
    logic misaligned;
    logic masked;
    logic bx_mismatch;
  } line_state_t;

  // ENCODER
  parameter int unsigned T_CONV = 5;  // cell beat to activation beat
  parameter int unsigned T_DENSE = 6;  // last activation beat to record beat
  parameter int unsigned WEIGHT_PRODUCT_W = CELL_W + WEIGHT_W;

  // signed weight times unsigned cell or activation, exact in WEIGHT_PRODUCT_W bits
  function automatic logic signed [WEIGHT_PRODUCT_W-1:0] weight_product(
      input logic [WEIGHT_W-1:0] weight, input logic [CELL_W-1:0] value);
    logic signed [WEIGHT_PRODUCT_W-1:0] weight_ext;
    logic signed [WEIGHT_PRODUCT_W-1:0] value_ext;
    weight_ext = $signed({{CELL_W{weight[WEIGHT_W-1]}}, weight});
    value_ext  = $signed({{WEIGHT_W{1'b0}}, value});
    return weight_ext * value_ext;
  endfunction

  // half of the rounding step before a right shift, zero for no shift
  function automatic logic [BIAS_W-2:0] round_offset(input logic [SHIFT_W-1:0] shift);
    logic [BIAS_W-2:0] offset;
    offset = '0;
    if (shift != '0) offset[shift-1'b1] = 1'b1;
    return offset;
  endfunction

  // OUTPUT SCHEDULER
  parameter int unsigned POOL_MAX = MAX_LANES - 1;
  parameter int unsigned POOL_W = 3;
  parameter int unsigned RING_IDX_W = 4;
  parameter int unsigned PTR_W = REGION_W + 1;  // region pointer with wrap bit
  parameter int unsigned QUEUE_W = DESC_W + 1;  // descriptor pointer with wrap bit
  parameter int unsigned ENTRY_COUNT_W = 6;
  parameter int unsigned BANK_SEL_W = 4;
  parameter int unsigned BANK_ROWS = REGION_ENTRIES / TBUF_BANKS;
  parameter int unsigned CANDIDATES = 4;
  parameter int unsigned CAND_W = 2;
  parameter int unsigned PAYLOAD_W = 5;
  parameter int unsigned READ_SRC_W = 2;

  // build phases of the crossing being prepared
  parameter int unsigned PH_SCAN = 0;
  parameter int unsigned PH_FETCH = 1;
  parameter int unsigned PH_PLAN = 2;
  parameter int unsigned PH_FILL = 4;
  parameter int unsigned PH_EXTRA = 5;
  parameter int unsigned PH_READ_FIRST = 3;  // module m reads its window in phase 3 + m
  parameter int unsigned PH_READ_EXTRA = 6;  // extra reads in phases 6 and 7
  parameter int unsigned PH_COMMIT = 8;

  typedef struct packed {
    logic valid;
    crossing_t due;
    crossing_t crossing;
    logic masked;
    logic werr;
    mode_e mode;
  } ring_ctrl_t;

  typedef struct packed {
    logic valid;
    crossing_t due;
    crossing_t crossing;
    bx_t bx;
  } xring_t;

  // threshold record descriptor, the module sum is kept beside it as data
  typedef struct packed {
    logic [PTR_W-1:0] start;
    logic [ENTRY_COUNT_W-1:0] count;
    crossing_t crossing;
    bx_t bx;
    crossing_t deadline;
    logic [RECORD_WORDS_W-1:0] remaining;
  } th_desc_t;

  typedef enum logic [1:0] {
    TH_NONE = 2'd0,
    TH_HEAD0 = 2'd1,
    TH_HEAD1 = 2'd2,
    TH_PAYLOAD = 2'd3
  } th_kind_e;

  // one threshold word of a module's send list
  typedef struct packed {
    th_kind_e kind;
    logic [CAND_W-1:0] record;
    logic [PAYLOAD_W-1:0] payload;
    logic [REGION_W-1:0] offset;
  } th_word_t;

  // DRR state of one module while a crossing is allocated
  typedef struct packed {
    logic [POOL_W-1:0] granted;
    logic [DEFICIT_W-1:0] deficit;
    logic in_turn;
  } drr_mod_t;

  function automatic logic [RECORD_WORDS_W-1:0] record_words(input logic [ENTRY_COUNT_W-1:0] count);
    return RECORD_WORDS_W'(2) + RECORD_WORDS_W'((7'(count) + 7'd1) >> 1);
  endfunction

endpackage
