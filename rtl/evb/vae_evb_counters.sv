// Error counters, interrupt status and interrupt line of the event buffer.
module vae_evb_counters
  import vae_pkg::*;
  import vae_evb_pkg::*;
  import vae_evb_cfg_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    // global events
    input  logic                                                          i_strobe_err,
    input  logic                                                          i_l1a,
    input  logic                                                          i_miss,
    input  logic                                                          i_l1a_err,
    input  logic [     RING_COUNT_W-1:0]                                  i_ring_corr,
    input  logic [     RING_COUNT_W-1:0]                                  i_ring_uncorr,
    input  logic [    STORE_COUNT_W-1:0]                                  i_store_corr,
    input  logic [    STORE_COUNT_W-1:0]                                  i_store_uncorr,
    input  logic                                                          i_relock_cut,
    input  logic                                                          i_glob_seu,
    // module events
    input  logic [        N_MODULES-1:0]                                  i_bx_mismatch,
    input  logic [        N_MODULES-1:0]                                  i_crc_err,
    input  logic [        N_MODULES-1:0]                                  i_lock_loss,
    input  logic [        N_MODULES-1:0]                                  i_mod_seu,
    // register access
    input  logic                                                          i_clear,
    input  logic [           WORD_W-1:0]                                  i_irq_w1c,
    input  logic                                                          i_irq_enable_write,
    input  logic [           WORD_W-1:0]                                  i_wdata,
    output logic [        N_MODULES-1:0][EVB_MOD_COUNTERS-1:0][CTR_W-1:0] o_mod_counters,
    output logic [EVB_GLOB_COUNTERS-1:0][           CTR_W-1:0]            o_glob_counters,
    output logic [           WORD_W-1:0]                                  o_irq_status,
    output logic [           WORD_W-1:0]                                  o_irq_enable,
    output logic                                                          o_irq
);

  localparam logic [WORD_W-1:0] IRQ_MASK = irq_mask(N_MODULES);
  localparam int unsigned STEP_W = STORE_COUNT_W;  // widest increment, a store row's errors
  localparam int unsigned COUNTERS = N_MODULES * EVB_MOD_COUNTERS + EVB_GLOB_COUNTERS;

  logic [N_MODULES-1:0][EVB_MOD_COUNTERS-1:0][STEP_W-1:0] mod_step;
  logic [EVB_GLOB_COUNTERS-1:0][STEP_W-1:0] glob_step;
  logic glob_seu;
  logic [WORD_W-1:0] irq_set;
  logic counter_mismatch;
  logic status_mismatch;

  // EVENTS
  // An upset in this unit's own counters and interrupt registers counts in the global group.
  assign glob_seu = i_glob_seu || counter_mismatch || status_mismatch;

  always_comb begin
    mod_step = '0;
    for (int m = 0; m < N_MODULES; m++) begin
      mod_step[m][EMCTR_SEU] = STEP_W'(i_mod_seu[m]);
      mod_step[m][EMCTR_CRC] = STEP_W'(i_crc_err[m]);
      mod_step[m][EMCTR_BX_MISMATCH] = STEP_W'(i_bx_mismatch[m]);
      mod_step[m][EMCTR_LOCK_LOSS] = STEP_W'(i_lock_loss[m]);
    end
  end

  always_comb begin
    glob_step = '0;
    glob_step[ECTR_L1A] = STEP_W'(i_l1a);
    glob_step[ECTR_MISS] = STEP_W'(i_miss);
    glob_step[ECTR_L1A_ERR] = STEP_W'(i_l1a_err);
    glob_step[ECTR_RING_CORR] = STEP_W'(i_ring_corr);
    glob_step[ECTR_RING_UNCORR] = STEP_W'(i_ring_uncorr);
    glob_step[ECTR_STORE_CORR] = i_store_corr;
    glob_step[ECTR_STORE_UNCORR] = i_store_uncorr;
    glob_step[ECTR_SEU] = STEP_W'(glob_seu);
    glob_step[ECTR_STROBE_ERR] = STEP_W'(i_strobe_err);
    glob_step[ECTR_RELOCK_CUT] = STEP_W'(i_relock_cut);
  end

  // COUNTERS
  // The module counters come first in the bank, module by module, then the global ones.
  vae_ctr_bank #(
      .COUNTERS (COUNTERS),
      .COUNTER_W(CTR_W),
      .STEP_W   (STEP_W)
  ) u_counter_bank (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_step    ({glob_step, mod_step}),
      .i_clear   (i_clear),
      .o_count   ({o_glob_counters, o_mod_counters}),
      .o_mismatch(counter_mismatch)
  );

  // INTERRUPT STATUS
  always_comb begin
    irq_set = '0;
    irq_set[EIRQ_STROBE] = i_strobe_err;
    irq_set[EIRQ_L1A_ERR] = i_l1a_err;
    irq_set[EIRQ_MISS] = i_miss;
    irq_set[EIRQ_RING_UNCORR] = i_ring_uncorr != '0;
    irq_set[EIRQ_STORE_UNCORR] = i_store_uncorr != '0;
    irq_set[EIRQ_SEU] = glob_seu || |i_mod_seu;
    for (int m = 0; m < N_MODULES; m++) begin
      irq_set[EIRQ_LOCK_LOSS+m] = i_lock_loss[m];
      irq_set[EIRQ_CRC+m] = i_crc_err[m];
      irq_set[EIRQ_BX_MISMATCH+m] = i_bx_mismatch[m];
    end
  end

  vae_status_bank #(
      .STATUS_W   (WORD_W),
      .STATUS_MASK(IRQ_MASK)
  ) u_status_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_set         (irq_set),
      .i_w1c         (i_irq_w1c),
      .i_enable_write(i_irq_enable_write),
      .i_enable_data (i_wdata),
      .o_status      (o_irq_status),
      .o_enable      (o_irq_enable),
      .o_irq         (o_irq),
      .o_mismatch    (status_mismatch)
  );

  // ASSERTIONS
  a_undefined_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (irq_set & ~IRQ_MASK) == '0);

endmodule
