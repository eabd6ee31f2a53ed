// Register map, transfer decode and register fields of the event buffer configuration unit.
package vae_evb_cfg_pkg;

  import vae_pkg::*;
  import vae_evb_pkg::*;

  // GLOBAL PAGE
  parameter logic [7:0] OFFSET_ID = 8'h00;
  parameter logic [7:0] OFFSET_PARAMS = 8'h04;
  parameter logic [7:0] OFFSET_CTRL = 8'h08;
  parameter logic [7:0] OFFSET_APPLY = 8'h0C;
  parameter logic [7:0] OFFSET_APPLY_STATUS = 8'h10;
  parameter logic [7:0] OFFSET_STATUS = 8'h14;
  parameter logic [7:0] OFFSET_IRQ_STATUS = 8'h18;
  parameter logic [7:0] OFFSET_IRQ_ENABLE = 8'h1C;
  parameter logic [7:0] OFFSET_EVENT_COUNT = 8'h20;
  parameter logic [7:0] OFFSET_G_L1_LATENCY = 8'h40;
  parameter logic [7:0] OFFSET_G_BCR = 8'h44;
  parameter logic [7:0] OFFSET_G_LINK = 8'h48;
  parameter logic [7:0] OFFSET_G_BUSY = 8'h4C;
  parameter logic [7:0] OFFSET_A_L1_LATENCY = 8'h60;
  parameter logic [7:0] OFFSET_A_BCR = 8'h64;
  parameter logic [7:0] OFFSET_A_LINK = 8'h68;
  parameter logic [7:0] OFFSET_A_BUSY = 8'h6C;
  parameter logic [7:0] OFFSET_GLOBAL_COUNTER = 8'h80;

  // MODULE PAGE
  parameter logic [7:0] OFFSET_MODE = 8'h00;
  parameter logic [7:0] OFFSET_THRESHOLD = 8'h40;
  parameter logic [7:0] OFFSET_A_MODE = 8'h80;
  parameter logic [7:0] OFFSET_A_THRESHOLD = 8'hC0;
  parameter logic [7:0] OFFSET_MODULE_COUNTER = 8'hF0;
  parameter int unsigned PAGE_W = 4;
  parameter int unsigned THRESHOLD_WORDS = CELLS / 4;
  parameter int unsigned THRESHOLD_WORD_W = 4 * CODE_W;
  parameter int unsigned INDEX_W = 4;

  // FIELDS
  parameter int unsigned CTRL_CLEAR_BIT = 8;
  parameter int unsigned STATUS_RUN_BIT = 12;
  parameter int unsigned STATUS_BUSY_BIT = 13;
  parameter int unsigned STATUS_OCCUPANCY_LSB = 16;
  parameter int unsigned PARAMS_EVENTS_LSB = 8;
  parameter int unsigned MODE_DELAY_LSB = 4;
  parameter int unsigned LINK_UNLOCK_LSB = 4;
  parameter int unsigned IRQ_GLOBAL_W = EIRQ_SEU + 1;

  // APPLY
  parameter int unsigned APPLY_LEAD = 3;

  // register addressed by an APB transfer
  typedef enum logic [4:0] {
    REG_ZERO,  // reads 0, no write action
    REG_ID,
    REG_PARAMS,
    REG_CTRL,
    REG_APPLY,
    REG_APPLY_STATUS,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_EVENT_COUNT,
    REG_G_L1_LATENCY,
    REG_G_BCR,
    REG_G_LINK,
    REG_G_BUSY,
    REG_A_L1_LATENCY,
    REG_A_BCR,
    REG_A_LINK,
    REG_A_BUSY,
    REG_GLOBAL_COUNTER,
    REG_MODE,
    REG_THRESHOLD,
    REG_A_MODE,
    REG_A_THRESHOLD,
    REG_MODULE_COUNTER
  } evb_target_e;

  // decoded register, held from the setup phase to the end of the access phase
  typedef struct packed {
    evb_target_e target;
    logic [MOD_W-1:0] module_index;
    logic [INDEX_W-1:0] index;  // threshold word or counter
  } evb_decode_t;

  // REGISTER WORDS
  function automatic logic [WORD_W-1:0] mode_word(input evb_mod_cfg_t cfg);
    logic [WORD_W-1:0] word;
    word = '0;
    word[1:0] = cfg.mode;
    word[MODE_DELAY_LSB+:DELAY_W] = cfg.delay;
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] link_word(input logic [COUNT_W-1:0] lock_count,
                                                  input logic [COUNT_W-1:0] unlock_count);
    logic [WORD_W-1:0] word;
    word = '0;
    word[COUNT_W-1:0] = lock_count;
    word[LINK_UNLOCK_LSB+:COUNT_W] = unlock_count;
    return word;
  endfunction

  // cell 4w + b of word w sits in bits 8b + 6 : 8b
  function automatic logic [WORD_W-1:0] threshold_word(input logic [THRESHOLD_WORD_W-1:0] cells);
    logic [WORD_W-1:0] word;
    word = '0;
    for (int b = 0; b < 4; b++) word[8*b+:CODE_W] = cells[CODE_W*b+:CODE_W];
    return word;
  endfunction

  function automatic logic [THRESHOLD_WORD_W-1:0] threshold_cells(input logic [WORD_W-1:0] word);
    logic [THRESHOLD_WORD_W-1:0] cells;
    for (int b = 0; b < 4; b++) cells[CODE_W*b+:CODE_W] = word[8*b+:CODE_W];
    return cells;
  endfunction

  // defined bits of IRQ_STATUS and IRQ_ENABLE
  function automatic logic [WORD_W-1:0] irq_mask(input int unsigned n_modules);
    logic [WORD_W-1:0] mask;
    mask = WORD_W'((1 << IRQ_GLOBAL_W) - 1);
    for (int m = 0; m < n_modules; m++) begin
      mask[EIRQ_LOCK_LOSS+m] = 1'b1;
      mask[EIRQ_CRC+m] = 1'b1;
      mask[EIRQ_BX_MISMATCH+m] = 1'b1;
    end
    return mask;
  endfunction

  // RESET VALUES
  parameter evb_mod_cfg_t MOD_CFG_RESET = '{mode: EVB_ZS, delay: '0};

  function automatic evb_glob_cfg_t glob_cfg_reset(input logic [BUSY_W-1:0] events);
    evb_glob_cfg_t cfg;
    cfg.l1_latency = L1_LAT_W'(L1_LAT_RESET);
    cfg.bcr_delay = '0;
    cfg.lock_count = COUNT_W'(3);
    cfg.unlock_count = COUNT_W'(3);
    cfg.busy_level = events;
    return cfg;
  endfunction

endpackage
