// Error counters, latency watchdog and interrupt.
module vae_health
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    // per-module events
    input  logic  [    N_MODULES-1:0]                              i_seu,
    input  logic  [    N_MODULES-1:0]                              i_crc_err,
    input  logic  [    N_MODULES-1:0][        DESC_W:0]            i_trunc,
    input  logic  [    N_MODULES-1:0]                              i_bx_mismatch,
    input  logic  [    N_MODULES-1:0]                              i_lock_loss,
    input  logic  [    N_MODULES-1:0]                              i_misaligned,
    // global events
    input  logic                                                   i_seu_global,
    // only the valid bit and the mode of the record tag are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  tag_t                                                   i_rec_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  werr_t                                                  i_rec_werr,
    input  logic                                                   i_scrub_fix,
    input  logic                                                   i_scrub_pass,
    input  logic                                                   i_scrub_dbe,
    input  logic                                                   i_strobe_err,
    input  logic                                                   i_swap_refused,
    input  logic  [              2:0]                              i_fixed_discard,
    // watchdog report from the formatter
    input  logic                                                   i_rpt_valid,
    input  logic  [    N_MODULES-1:0]                              i_rpt_fixed_late,
    input  logic  [    N_MODULES-1:0]                              i_rpt_fixed_missing,
    input  logic  [    N_MODULES-1:0]                              i_rpt_th_overdue,
    // register access
    input  logic                                                   i_clear,
    input  logic  [             31:0]                              i_irq_w1c,
    input  logic  [             31:0]                              i_irq_enable,
    output logic  [    N_MODULES-1:0][MOD_COUNTERS-1:0][CTR_W-1:0] o_mod_counters,
    output logic  [GLOB_COUNTERS-1:0][       CTR_W-1:0]            o_glob_counters,
    output logic  [             31:0]                              o_irq_status,
    output logic                                                   o_irq,
    output logic                                                   o_seu_global
);

  localparam int unsigned STEP_W = DESC_W + 1;  // widest increment, a truncation count
  localparam int unsigned IRQ_GLOBAL_W = IRQ_SEU + 1;
  localparam int unsigned IRQ_MODULE_W = 4;  // truncation, lock loss, CRC, misaligned set
  localparam int unsigned REGS = N_MODULES * MOD_COUNTERS + GLOB_COUNTERS + 3;

  function automatic logic [CTR_W-1:0] count_next(input logic [CTR_W-1:0] count,
                                                  input logic [STEP_W-1:0] step, input logic clear);
    logic [CTR_W:0] sum;
    sum = {1'b0, count} + (CTR_W + 1)'(step);
    return clear ? '0 : sum[CTR_W] ? '1 : sum[CTR_W-1:0];
  endfunction

  logic [N_MODULES-1:0][MOD_COUNTERS-1:0][STEP_W-1:0] mod_step;
  logic [GLOB_COUNTERS-1:0][STEP_W-1:0] glob_step;
  logic [N_MODULES-1:0][MOD_COUNTERS-1:0][CTR_W-1:0] mod_count_nxt;
  logic [GLOB_COUNTERS-1:0][CTR_W-1:0] glob_count_nxt;
  logic [N_MODULES-1:0] watchdog_flags;
  logic rec_encoder;
  logic rec_corr;
  logic rec_uncorr;
  logic [N_MODULES-1:0] misaligned_r;
  logic [31:0] irq_set;
  logic [31:0] irq_status_nxt;
  logic [IRQ_GLOBAL_W-1:0] irq_global_r;
  logic [IRQ_GLOBAL_W-1:0] irq_global_nxt;
  logic [N_MODULES*IRQ_MODULE_W-1:0] irq_module_r;
  logic [N_MODULES*IRQ_MODULE_W-1:0] irq_module_nxt;
  logic [REGS-1:0] mismatch;

  // EVENTS
  assign rec_encoder = i_rec_tag.valid && i_rec_tag.mode == MODE_ENCODER;
  assign rec_corr = rec_encoder && i_rec_werr.sbe && !i_rec_werr.dbe;
  assign rec_uncorr = rec_encoder && i_rec_werr.dbe;

  assign watchdog_flags = i_rpt_valid ? i_rpt_fixed_late | i_rpt_fixed_missing | i_rpt_th_overdue
      : '0;

  always_comb begin
    mod_step = '0;
    for (int unsigned module_index = 0; module_index < N_MODULES; module_index++) begin
      mod_step[module_index][CTR_SEU] = STEP_W'(i_seu[module_index]);
      mod_step[module_index][CTR_CRC] = STEP_W'(i_crc_err[module_index]);
      mod_step[module_index][CTR_TRUNC] = i_trunc[module_index];
      mod_step[module_index][CTR_BX_MISMATCH] = STEP_W'(i_bx_mismatch[module_index]);
      mod_step[module_index][CTR_LOCK_LOSS] = STEP_W'(i_lock_loss[module_index]);
    end
  end

  always_comb begin
    glob_step = '0;
    glob_step[GCTR_SEU] = STEP_W'(i_seu_global);
    glob_step[GCTR_WERR_CORR] = STEP_W'(rec_corr);
    glob_step[GCTR_WERR_UNCORR] = STEP_W'(rec_uncorr);
    glob_step[GCTR_SCRUB_FIX] = STEP_W'(i_scrub_fix);
    glob_step[GCTR_SCRUB_PASS] = STEP_W'(i_scrub_pass);
    glob_step[GCTR_STROBE_ERR] = STEP_W'(i_strobe_err);
    glob_step[GCTR_SWAP_REFUSED] = STEP_W'(i_swap_refused);
    glob_step[GCTR_FIXED_DISCARD] = STEP_W'(i_fixed_discard);
    if (i_rpt_valid) begin
      for (int unsigned module_index = 0; module_index < N_MODULES; module_index++) begin
        glob_step[GCTR_WATCHDOG] += STEP_W'(i_rpt_fixed_late[module_index])
            + STEP_W'(i_rpt_fixed_missing[module_index]) + STEP_W'(i_rpt_th_overdue[module_index]);
      end
    end
  end

  // COUNTERS
  always_comb begin
    for (int unsigned module_index = 0; module_index < N_MODULES; module_index++) begin
      for (int unsigned counter = 0; counter < MOD_COUNTERS; counter++) begin
        mod_count_nxt[module_index][counter] = count_next(o_mod_counters[module_index][counter],
                                                          mod_step[module_index][counter], i_clear);
      end
    end
    for (int unsigned counter = 0; counter < GLOB_COUNTERS; counter++) begin
      glob_count_nxt[counter] = count_next(o_glob_counters[counter], glob_step[counter], i_clear);
    end
  end

  for (genvar module_index = 0; module_index < N_MODULES; module_index++) begin : g_module
    for (genvar counter = 0; counter < MOD_COUNTERS; counter++) begin : g_counter
      vae_tmr_reg #(
          .WIDTH(CTR_W)
      ) u_count (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_load    (1'b1),
          .i_d       (mod_count_nxt[module_index][counter]),
          .o_q       (o_mod_counters[module_index][counter]),
          .o_mismatch(mismatch[module_index*MOD_COUNTERS+counter])
      );
    end
  end

  for (genvar counter = 0; counter < GLOB_COUNTERS; counter++) begin : g_global
    vae_tmr_reg #(
        .WIDTH(CTR_W)
    ) u_count (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (1'b1),
        .i_d       (glob_count_nxt[counter]),
        .o_q       (o_glob_counters[counter]),
        .o_mismatch(mismatch[N_MODULES*MOD_COUNTERS+counter])
    );
  end

  // INTERRUPT STATUS
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_WATCHDOG] = |watchdog_flags;
    irq_set[IRQ_STROBE] = i_strobe_err;
    irq_set[IRQ_WERR] = i_scrub_dbe || rec_uncorr;
    irq_set[IRQ_SWAP_REFUSED] = i_swap_refused;
    irq_set[IRQ_SEU] = |i_seu || i_seu_global;
    for (int unsigned module_index = 0; module_index < N_MODULES; module_index++) begin
      irq_set[IRQ_TRUNC+module_index] = |i_trunc[module_index];
      irq_set[IRQ_LOCK_LOSS+module_index] = i_lock_loss[module_index];
      irq_set[IRQ_CRC+module_index] = i_crc_err[module_index];
      irq_set[IRQ_MISALIGNED+module_index] = i_misaligned[module_index]
          && !misaligned_r[module_index];
    end
  end

  assign irq_status_nxt = (o_irq_status & ~i_irq_w1c) | irq_set;

  always_comb begin
    irq_global_nxt = irq_status_nxt[IRQ_GLOBAL_W-1:0];
    for (int unsigned module_index = 0; module_index < N_MODULES; module_index++) begin
      irq_module_nxt[module_index*IRQ_MODULE_W+:IRQ_MODULE_W] = {
        irq_status_nxt[IRQ_MISALIGNED+module_index],
        irq_status_nxt[IRQ_CRC+module_index],
        irq_status_nxt[IRQ_LOCK_LOSS+module_index],
        irq_status_nxt[IRQ_TRUNC+module_index]
      };
    end
  end

  always_comb begin
    o_irq_status = '0;
    o_irq_status[IRQ_GLOBAL_W-1:0] = irq_global_r;
    for (int unsigned module_index = 0; module_index < N_MODULES; module_index++) begin
      o_irq_status[IRQ_TRUNC+module_index] = irq_module_r[module_index*IRQ_MODULE_W+0];
      o_irq_status[IRQ_LOCK_LOSS+module_index] = irq_module_r[module_index*IRQ_MODULE_W+1];
      o_irq_status[IRQ_CRC+module_index] = irq_module_r[module_index*IRQ_MODULE_W+2];
      o_irq_status[IRQ_MISALIGNED+module_index] = irq_module_r[module_index*IRQ_MODULE_W+3];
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
      .o_mismatch(mismatch[REGS-3])
  );

  vae_tmr_reg #(
      .WIDTH(N_MODULES * IRQ_MODULE_W)
  ) u_irq_module (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (irq_module_nxt),
      .o_q       (irq_module_r),
      .o_mismatch(mismatch[REGS-2])
  );

  vae_tmr_reg #(
      .WIDTH(N_MODULES)
  ) u_misaligned (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (i_misaligned),
      .o_q       (misaligned_r),
      .o_mismatch(mismatch[REGS-1])
  );

  // OUTPUTS
  logic irq_mismatch;

  vae_tmr_reg #(
      .WIDTH(1)
  ) u_irq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (|(o_irq_status & i_irq_enable)),
      .o_q       (o_irq),
      .o_mismatch(irq_mismatch)
  );

  assign o_seu_global = |mismatch || irq_mismatch;

  // ASSERTIONS
  // verilog_format: off
  a_irq_delay: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || o_irq == $past(|(o_irq_status & i_irq_enable)));
  // verilog_format: on

  for (genvar irq_bit = 0; irq_bit < 32; irq_bit++) begin : g_irq_check
    a_set_wins :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        irq_set[irq_bit] |=> o_irq_status[irq_bit]);
    a_w1c :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_irq_w1c[irq_bit] && !irq_set[irq_bit] |=> !o_irq_status[irq_bit]);
  end

  for (genvar module_index = 0; module_index < N_MODULES; module_index++) begin : g_module_check
    for (genvar counter = 0; counter < MOD_COUNTERS; counter++) begin : g_counter_check
      a_clear :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_clear |=> o_mod_counters[module_index][counter] == '0);
      a_saturate :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !i_clear && &o_mod_counters[module_index][counter]
          |=> &o_mod_counters[module_index][counter]);
    end
  end

  for (genvar counter = 0; counter < GLOB_COUNTERS; counter++) begin : g_global_check
    a_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_clear |=> o_glob_counters[counter] == '0);
    a_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_clear && &o_glob_counters[counter] |=> &o_glob_counters[counter]);
  end

endmodule
