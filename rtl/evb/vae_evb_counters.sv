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
  localparam int unsigned REGS = N_MODULES * EVB_MOD_COUNTERS + EVB_GLOB_COUNTERS + 4;

  function automatic logic [CTR_W-1:0] count_next(input logic [CTR_W-1:0] count,
                                                  input logic [STEP_W-1:0] step, input logic clear);
    logic [CTR_W:0] sum;
    sum = {1'b0, count} + (CTR_W + 1)'(step);
    return clear ? '0 : sum[CTR_W] ? '1 : sum[CTR_W-1:0];
  endfunction

  logic [N_MODULES-1:0][EVB_MOD_COUNTERS-1:0][STEP_W-1:0] mod_step;
  logic [EVB_GLOB_COUNTERS-1:0][STEP_W-1:0] glob_step;
  logic [N_MODULES-1:0][EVB_MOD_COUNTERS-1:0][CTR_W-1:0] mod_count_nxt;
  logic [EVB_GLOB_COUNTERS-1:0][CTR_W-1:0] glob_count_nxt;
  logic glob_seu;
  logic [WORD_W-1:0] irq_set;
  logic [WORD_W-1:0] irq_status_nxt;
  logic [IRQ_GLOBAL_W-1:0] irq_global_r;
  logic [IRQ_GLOBAL_W-1:0] irq_global_nxt;
  logic [N_MODULES*IRQ_MODULE_W-1:0] irq_module_r;
  logic [N_MODULES*IRQ_MODULE_W-1:0] irq_module_nxt;
  logic [WORD_W-1:0] irq_enable_r;
  logic [REGS-1:0] mismatch;

  // EVENTS
  // An upset in this unit's own counters and interrupt registers counts in the global group.
  assign glob_seu = i_glob_seu || |mismatch;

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
  always_comb begin
    for (int m = 0; m < N_MODULES; m++) begin
      for (int counter = 0; counter < EVB_MOD_COUNTERS; counter++) begin
        mod_count_nxt[m][counter] =
            count_next(o_mod_counters[m][counter], mod_step[m][counter], i_clear);
      end
    end
    for (int counter = 0; counter < EVB_GLOB_COUNTERS; counter++) begin
      glob_count_nxt[counter] = count_next(o_glob_counters[counter], glob_step[counter], i_clear);
    end
  end

  for (genvar m = 0; m < N_MODULES; m++) begin : g_module
    for (genvar counter = 0; counter < EVB_MOD_COUNTERS; counter++) begin : g_counter
      vae_tmr_reg #(
          .WIDTH(CTR_W)
      ) u_count (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_load    (1'b1),
          .i_d       (mod_count_nxt[m][counter]),
          .o_q       (o_mod_counters[m][counter]),
          .o_mismatch(mismatch[m*EVB_MOD_COUNTERS+counter])
      );
    end
  end

  for (genvar counter = 0; counter < EVB_GLOB_COUNTERS; counter++) begin : g_global
    vae_tmr_reg #(
        .WIDTH(CTR_W)
    ) u_count (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (1'b1),
        .i_d       (glob_count_nxt[counter]),
        .o_q       (o_glob_counters[counter]),
        .o_mismatch(mismatch[N_MODULES*EVB_MOD_COUNTERS+counter])
    );
  end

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

  // The status bits are kept in two registers, the global bits and three per module, so that no
  // flop is spent on the bits of modules that do not exist.
  assign irq_status_nxt = (o_irq_status & ~i_irq_w1c) | irq_set;

  always_comb begin
    irq_global_nxt = irq_status_nxt[IRQ_GLOBAL_W-1:0];
    for (int m = 0; m < N_MODULES; m++) begin
      irq_module_nxt[m*IRQ_MODULE_W+:IRQ_MODULE_W] = {
        irq_status_nxt[EIRQ_BX_MISMATCH+m],
        irq_status_nxt[EIRQ_CRC+m],
        irq_status_nxt[EIRQ_LOCK_LOSS+m]
      };
    end
  end

  always_comb begin
    o_irq_status = '0;
    o_irq_status[IRQ_GLOBAL_W-1:0] = irq_global_r;
    for (int m = 0; m < N_MODULES; m++) begin
      o_irq_status[EIRQ_LOCK_LOSS+m] = irq_module_r[m*IRQ_MODULE_W+0];
      o_irq_status[EIRQ_CRC+m] = irq_module_r[m*IRQ_MODULE_W+1];
      o_irq_status[EIRQ_BX_MISMATCH+m] = irq_module_r[m*IRQ_MODULE_W+2];
    end
  end

  vae_tmr_reg #(
      .WIDTH(IRQ_GLOBAL_W)
  ) u_irq_global (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (irq_global_nxt),
      .o_q       (irq_global_r),
      .o_mismatch(mismatch[REGS-4])
  );

  vae_tmr_reg #(
      .WIDTH(N_MODULES * IRQ_MODULE_W)
  ) u_irq_module (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (irq_module_nxt),
      .o_q       (irq_module_r),
      .o_mismatch(mismatch[REGS-3])
  );

  // INTERRUPT ENABLE AND LINE
  vae_tmr_reg #(
      .WIDTH(WORD_W)
  ) u_irq_enable (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_irq_enable_write),
      .i_d       (i_wdata & IRQ_MASK),
      .o_q       (irq_enable_r),
      .o_mismatch(mismatch[REGS-2])
  );

  assign o_irq_enable = irq_enable_r;

  vae_tmr_reg #(
      .WIDTH(1)
  ) u_irq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (|(o_irq_status & irq_enable_r)),
      .o_q       (o_irq),
      .o_mismatch(mismatch[REGS-1])
  );

  // ASSERTIONS
  // verilog_format: off
  a_irq_delay: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || o_irq == $past(|(o_irq_status & irq_enable_r)));
  a_irq_reset: assert property (@(posedge i_clk)
      !i_rst_n || $past(i_rst_n) || !o_irq);
  // verilog_format: on
  a_enable_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (irq_enable_r & ~IRQ_MASK) == '0);

  for (genvar irq_bit = 0; irq_bit < WORD_W; irq_bit++) begin : g_irq_check
    if (IRQ_MASK[irq_bit]) begin : g_defined
      a_set_wins :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          irq_set[irq_bit] |=> o_irq_status[irq_bit]);
      a_w1c :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_irq_w1c[irq_bit] && !irq_set[irq_bit] |=> !o_irq_status[irq_bit]);
    end
  end

  for (genvar counter = 0; counter < EVB_GLOB_COUNTERS; counter++) begin : g_global_check
    a_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_clear |=> o_glob_counters[counter] == '0);
    a_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_clear && &o_glob_counters[counter] |=> &o_glob_counters[counter]);
  end

  for (genvar m = 0; m < N_MODULES; m++) begin : g_module_check
    for (genvar counter = 0; counter < EVB_MOD_COUNTERS; counter++) begin : g_counter_check
      a_clear :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_clear |=> o_mod_counters[m][counter] == '0);
      a_saturate :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !i_clear && &o_mod_counters[m][counter] |=> &o_mod_counters[m][counter]);
    end
  end

endmodule
