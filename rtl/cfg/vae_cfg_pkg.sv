// Register map, register targets and setting types of the configuration unit.
package vae_cfg_pkg;
  import vae_pkg::*;

  // GLOBAL REGISTERS
  parameter logic [31:0] ID_VALUE = 32'h5641_4501;
  parameter logic [7:0] OFFSET_ID = 8'h00;
  parameter logic [7:0] OFFSET_PARAMS = 8'h04;
  parameter logic [7:0] OFFSET_CTRL = 8'h08;
  parameter logic [7:0] OFFSET_SWAP_CMD = 8'h0C;
  parameter logic [7:0] OFFSET_SWAP_STATUS = 8'h10;
  parameter logic [7:0] OFFSET_STATUS = 8'h14;
  parameter logic [7:0] OFFSET_IRQ_STATUS = 8'h18;
  parameter logic [7:0] OFFSET_IRQ_ENABLE = 8'h1C;
  parameter logic [7:0] OFFSET_WERR_INFO = 8'h20;
  parameter logic [7:0] OFFSET_G_LATENCY = 8'h40;
  parameter logic [7:0] OFFSET_G_BCR = 8'h44;
  parameter logic [7:0] OFFSET_G_LINK = 8'h48;
  parameter logic [7:0] OFFSET_A_LATENCY = 8'h60;
  parameter logic [7:0] OFFSET_A_BCR = 8'h64;
  parameter logic [7:0] OFFSET_A_LINK = 8'h68;
  parameter logic [7:0] OFFSET_A_OUT_LATENCY = 8'h6C;
  parameter logic [7:0] OFFSET_GLOBAL_COUNTER = 8'h80;

  // MODULE PAGE
  parameter logic [7:0] OFFSET_MODE = 8'h00;
  parameter logic [7:0] OFFSET_QUOTA = 8'h04;
  parameter logic [7:0] OFFSET_CAL = 8'h40;
  parameter logic [7:0] OFFSET_A_MODE = 8'h80;
  parameter logic [7:0] OFFSET_A_QUOTA = 8'h84;
  parameter logic [7:0] OFFSET_A_OUT_MODE = 8'h88;
  parameter logic [7:0] OFFSET_A_CAL = 8'hC0;
  parameter logic [7:0] OFFSET_LOCK_LOSS = 8'h8C;
  parameter logic [7:0] OFFSET_MODULE_COUNTER = 8'hF0;
  parameter int unsigned CAL_WORDS = CELLS / 4;
  parameter int unsigned CAL_WORD_W = 4;

  // WINDOWS
  parameter logic [1:0] REGION_REGS = 2'd0;
  parameter logic [1:0] REGION_SHADOW = 2'd1;
  parameter logic [1:0] REGION_ACTIVE = 2'd2;

  // SWAP
  parameter int unsigned LEAD_W = 2;
  parameter int unsigned SWAP_SETTINGS_BIT = 0;
  parameter int unsigned SWAP_BANK_BIT = 1;
  parameter int unsigned GUAR_MIN = 2;
  parameter int unsigned HOLD_W = 2;

  typedef enum logic [2:0] {
    REASON_NONE = 3'd0,
    REASON_LANES = 3'd1,
    REASON_GUAR_MIN = 3'd2,
    REASON_GUAR_CAP = 3'd3,
    REASON_QUANTUM = 3'd4,
    REASON_TOPN = 3'd5,
    REASON_DELAY = 3'd6,
    REASON_LATENCY = 3'd7
  } reason_e;

  // swap controller state
  typedef struct packed {
    logic pending;
    logic [1:0] cmd;
    logic [LEAD_W-1:0] lead;  // cycles left before a boundary may take the swap
    logic busy;
    logic [LAT_W-1:0] out_wait;  // boundaries left before the output-side switch
    logic [HOLD_W-1:0] hold;  // boundaries left before shadow-bank writes resume
    logic bank;
    logic last_refused;
    reason_e reason;
  } swap_state_t;

  // SCRUBBER
  parameter int unsigned SCRUB_STEP_W = 2;
  parameter logic [SCRUB_STEP_W-1:0] SCRUB_READ = 2'd0;
  parameter logic [SCRUB_STEP_W-1:0] SCRUB_DECODE = 2'd1;
  parameter logic [SCRUB_STEP_W-1:0] SCRUB_WRITE = 2'd2;
  parameter logic [SCRUB_STEP_W-1:0] SCRUB_NEXT = 2'd3;

  typedef struct packed {
    logic [SCRUB_STEP_W-1:0] step;
    logic bank;
    logic [BANK_ADDR_W-1:0] word;
    logic dirty;  // APB wrote the word after the scrub read
    logic sbe;
    logic dbe;
  } scrub_state_t;

  // dense slice request in flight
  typedef struct packed {
    logic valid;
    logic bank;
    logic [1:0] slice;
  } slice_request_t;

  // scheduler quota of one module
  typedef struct packed {
    logic [GUAR_W-1:0] guarantee;
    logic [GUAR_W-1:0] cap;
    logic [QUANTUM_W-1:0] quantum;
  } quota_t;

  // first double-bit weight error
  typedef struct packed {
    logic valid;
    logic bank;
    logic [BANK_ADDR_W-1:0] word;
  } werr_info_t;

  // register addressed by an APB transfer
  typedef enum logic [4:0] {
    REG_ZERO,  // reads 0, no write action
    REG_ID,
    REG_PARAMS,
    REG_CTRL,
    REG_SWAP_CMD,
    REG_SWAP_STATUS,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_WERR_INFO,
    REG_G_LATENCY,
    REG_G_BCR,
    REG_G_LINK,
    REG_A_LATENCY,
    REG_A_BCR,
    REG_A_LINK,
    REG_A_OUT_LATENCY,
    REG_GLOBAL_COUNTER,
    REG_MODE,
    REG_QUOTA,
    REG_CAL,
    REG_A_MODE,
    REG_A_QUOTA,
    REG_A_OUT_MODE,
    REG_A_CAL,
    REG_MODULE_COUNTER,
    REG_SHADOW_WORD,
    REG_ACTIVE_WORD
  } target_e;

  // decoded transfer, held from the setup phase to the end of the access phase
  typedef struct packed {
    logic valid;
    logic write;
    logic error;
    target_e target;
    logic [MOD_W-1:0] module_index;
    logic [BANK_ADDR_W-1:0] index;
  } apb_decode_t;

  // REGISTER FIELDS
  function automatic logic [31:0] mode_word(input mod_cfg_t cfg);
    logic [31:0] word;
    word = '0;
    word[1:0] = cfg.mode;
    word[7:4] = cfg.top_n;
    word[15:8] = cfg.threshold;
    word[19:16] = cfg.cal_shift;
    word[26:24] = cfg.delay;
    return word;
  endfunction

  // Only the field bits of a written word are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mod_cfg_t mode_fields(input logic [31:0] word);
    mod_cfg_t cfg;
    cfg.mode = mode_e'(word[1:0]);
    cfg.top_n = word[7:4];
    cfg.threshold = word[15:8];
    cfg.cal_shift = word[19:16];
    cfg.delay = word[26:24];
    return cfg;
  endfunction

  function automatic logic [31:0] quota_word(input quota_t quota);
    logic [31:0] word;
    word = '0;
    word[2:0] = quota.guarantee;
    word[6:4] = quota.cap;
    word[11:8] = quota.quantum;
    return word;
  endfunction

  function automatic quota_t quota_fields(input logic [31:0] word);
    quota_t quota;
    quota.guarantee = word[2:0];
    quota.cap = word[6:4];
    quota.quantum = word[11:8];
    return quota;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] link_word(input logic [COUNT_W-1:0] lock_count,
                                            input logic [COUNT_W-1:0] unlock_count,
                                            input logic [COUNT_W-1:0] mismatch_count);
    return {20'd0, mismatch_count, unlock_count, lock_count};
  endfunction

  function automatic logic [31:0] out_mode_word(input mode_e mode, input logic [TOPN_W-1:0] top_n);
    return {24'd0, top_n, 2'd0, mode};
  endfunction

  // defined bits of IRQ_STATUS and IRQ_ENABLE
  function automatic logic [31:0] irq_mask(input int unsigned n_modules);
    logic [31:0] mask;
    mask = 32'h0000_001F;
    for (int m = 0; m < n_modules; m++) begin
      mask[IRQ_TRUNC+m] = 1'b1;
      mask[IRQ_LOCK_LOSS+m] = 1'b1;
      mask[IRQ_CRC+m] = 1'b1;
      mask[IRQ_MISALIGNED+m] = 1'b1;
    end
    return mask;
  endfunction

  // RESET VALUES
  function automatic mod_cfg_t mod_cfg_reset(input int unsigned module_index,
                                             input int unsigned n_lanes);
    mod_cfg_t cfg;
    cfg.mode = (1 + 2 * (module_index + 1) <= n_lanes) ? MODE_ENCODER : MODE_DISABLED;
    cfg.top_n = TOPN_W'(4);
    cfg.threshold = '0;
    cfg.cal_shift = SHIFT_W'(7);
    cfg.delay = '0;
    return cfg;
  endfunction

  function automatic quota_t quota_reset(input int unsigned n_lanes);
    quota_t quota;
    quota.guarantee = GUAR_W'(2);
    quota.cap = GUAR_W'(n_lanes - 1);
    quota.quantum = QUANTUM_W'(1);
    return quota;
  endfunction

  parameter logic [CAL_W-1:0] CAL_RESET = 8'd128;
  parameter glob_cfg_t GLOB_RESET = '{
      latency: LAT_W'(L_RESET),
      bcr_delay: '0,
      lock_count: COUNT_W'(3),
      unlock_count: COUNT_W'(3),
      mismatch_count: COUNT_W'(3)
  };

endpackage
