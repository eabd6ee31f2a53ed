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
    logic [LAT_W-1:0] latency;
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

endpackage
