// Health counters and interrupt status against a cycle model, with upsets and clears.
module tb_health;
  import vae_pkg::*;

  localparam int unsigned N_MODULES = 3;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_AT[2] = '{24000, 36000};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [N_MODULES-1:0] seu;
  logic [N_MODULES-1:0] crc_err;
  logic [N_MODULES-1:0][DESC_W:0] trunc;
  logic [N_MODULES-1:0] bx_mismatch;
  logic [N_MODULES-1:0] lock_loss;
  logic [N_MODULES-1:0] misaligned;
  logic seu_global;
  tag_t rec_tag;
  werr_t rec_werr;
  logic scrub_fix;
  logic scrub_pass;
  logic scrub_dbe;
  logic strobe_err;
  logic swap_refused;
  logic [2:0] fixed_discard;
  logic rpt_valid;
  logic [N_MODULES-1:0] rpt_fixed_late;
  logic [N_MODULES-1:0] rpt_fixed_missing;
  logic [N_MODULES-1:0] rpt_th_overdue;
  logic clear;
  logic [31:0] irq_w1c;
  logic [31:0] irq_enable;
  logic [N_MODULES-1:0][MOD_COUNTERS-1:0][CTR_W-1:0] mod_counters;
  logic [GLOB_COUNTERS-1:0][CTR_W-1:0] glob_counters;
  logic [31:0] irq_status;
  logic irq;
  logic health_seu;

  always #5 clk = ~clk;

  vae_health #(
      .N_MODULES(N_MODULES)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_seu              (seu),
      .i_crc_err          (crc_err),
      .i_trunc            (trunc),
      .i_bx_mismatch      (bx_mismatch),
      .i_lock_loss        (lock_loss),
      .i_misaligned       (misaligned),
      .i_seu_global       (seu_global),
      .i_rec_tag          (rec_tag),
      .i_rec_werr         (rec_werr),
      .i_scrub_fix        (scrub_fix),
      .i_scrub_pass       (scrub_pass),
      .i_scrub_dbe        (scrub_dbe),
      .i_strobe_err       (strobe_err),
      .i_swap_refused     (swap_refused),
      .i_fixed_discard    (fixed_discard),
      .i_rpt_valid        (rpt_valid),
      .i_rpt_fixed_late   (rpt_fixed_late),
      .i_rpt_fixed_missing(rpt_fixed_missing),
      .i_rpt_th_overdue   (rpt_th_overdue),
      .i_clear            (clear),
      .i_irq_w1c          (irq_w1c),
      .i_irq_enable       (irq_enable),
      .o_mod_counters     (mod_counters),
      .o_glob_counters    (glob_counters),
      .o_irq_status       (irq_status),
      .o_irq              (irq),
      .o_seu_global       (health_seu)
  );

  // MODEL
  int exp_mod[N_MODULES][MOD_COUNTERS];
  int exp_glob[GLOB_COUNTERS];
  bit [31:0] exp_status;
  bit exp_irq;
  bit [N_MODULES-1:0] last_misaligned;
  int unsigned errors = 0;
  int unsigned saturated = 0;  // counter-cycles at 0xFFFF
  int unsigned irq_cycles = 0;
  int unsigned resets_with_irq = 0;
  bit upset_now = 1'b0;

  function automatic int add(input int count, input int step, input bit clear_now);
    if (clear_now) return 0;
    return count + step > 16'hFFFF ? 16'hFFFF : count + step;
  endfunction

  task automatic model_reset();
    foreach (exp_mod[m, c]) exp_mod[m][c] = 0;
    foreach (exp_glob[c]) exp_glob[c] = 0;
    exp_status = '0;
    exp_irq = 1'b0;
    last_misaligned = '0;
  endtask

  task automatic model_edge();
    bit [31:0] set = '0;
    bit encoder;
    int watchdog = 0;
    encoder = rec_tag.valid && rec_tag.mode == MODE_ENCODER;
    for (int m = 0; m < N_MODULES; m++) begin
      exp_mod[m][CTR_SEU] = add(exp_mod[m][CTR_SEU], seu[m], clear);
      exp_mod[m][CTR_CRC] = add(exp_mod[m][CTR_CRC], crc_err[m], clear);
      exp_mod[m][CTR_TRUNC] = add(exp_mod[m][CTR_TRUNC], int'(trunc[m]), clear);
      exp_mod[m][CTR_BX_MISMATCH] = add(exp_mod[m][CTR_BX_MISMATCH], bx_mismatch[m], clear);
      exp_mod[m][CTR_LOCK_LOSS] = add(exp_mod[m][CTR_LOCK_LOSS], lock_loss[m], clear);
      if (rpt_valid) watchdog += rpt_fixed_late[m] + rpt_fixed_missing[m] + rpt_th_overdue[m];
      if (trunc[m] != 0) set[8+m] = 1;
      if (lock_loss[m]) set[12+m] = 1;
      if (crc_err[m]) set[16+m] = 1;
      if (misaligned[m] && !last_misaligned[m]) set[20+m] = 1;
    end
    exp_glob[GCTR_SEU] = add(exp_glob[GCTR_SEU], seu_global, clear);
    exp_glob[GCTR_WERR_CORR] =
        add(exp_glob[GCTR_WERR_CORR], encoder && rec_werr.sbe && !rec_werr.dbe, clear);
    exp_glob[GCTR_WERR_UNCORR] = add(exp_glob[GCTR_WERR_UNCORR], encoder && rec_werr.dbe, clear);
    exp_glob[GCTR_SCRUB_FIX] = add(exp_glob[GCTR_SCRUB_FIX], scrub_fix, clear);
    exp_glob[GCTR_SCRUB_PASS] = add(exp_glob[GCTR_SCRUB_PASS], scrub_pass, clear);
    exp_glob[GCTR_WATCHDOG] = add(exp_glob[GCTR_WATCHDOG], watchdog, clear);
    exp_glob[GCTR_STROBE_ERR] = add(exp_glob[GCTR_STROBE_ERR], strobe_err, clear);
    exp_glob[GCTR_SWAP_REFUSED] = add(exp_glob[GCTR_SWAP_REFUSED], swap_refused, clear);
    exp_glob[GCTR_FIXED_DISCARD] = add(exp_glob[GCTR_FIXED_DISCARD], int'(fixed_discard), clear);
    set[0] = watchdog != 0;
    set[1] = strobe_err;
    set[2] = scrub_dbe || (encoder && rec_werr.dbe);
    set[3] = swap_refused;
    set[4] = seu != 0 || seu_global;
    exp_irq = |(exp_status & irq_enable);
    exp_status = (exp_status & ~irq_w1c) | set;
    last_misaligned = misaligned;
  endtask

  task automatic compare();
    bit bad = 0;
    foreach (exp_mod[m, c]) if (int'(mod_counters[m][c]) != exp_mod[m][c]) bad = 1;
    foreach (exp_glob[c]) if (int'(glob_counters[c]) != exp_glob[c]) bad = 1;
    if (irq_status != exp_status || irq !== exp_irq) bad = 1;
    if (health_seu != upset_now) bad = 1;
    if (bad) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR %0t: status %h exp %h irq %b exp %b seu %b exp %b", $time, irq_status,
                 exp_status, irq, exp_irq, health_seu, upset_now);
        foreach (exp_glob[c])
        $display("  global %0d: %0d exp %0d", c, glob_counters[c], exp_glob[c]);
        foreach (exp_mod[m, c])
        $display("  module %0d counter %0d: %0d exp %0d", m, c, mod_counters[m][c], exp_mod[m][c]);
      end
    end
  endtask

  // STIMULUS
  // A dense phase drives counters into saturation, a sparse phase checks single steps.
  task automatic drive(input int unsigned rate);
    seu = N_MODULES'($urandom) & N_MODULES'($urandom % rate == 0 ? '1 : '0);
    crc_err = N_MODULES'($urandom % rate == 0 ? $urandom : 0);
    for (int m = 0; m < N_MODULES; m++) trunc[m] = $urandom % rate == 0 ? 5'($urandom % 17) : '0;
    bx_mismatch = N_MODULES'($urandom % rate == 0 ? $urandom : 0);
    lock_loss   = N_MODULES'($urandom % rate == 0 ? $urandom : 0);
    if ($urandom % 8 == 0) misaligned = N_MODULES'($urandom);
    seu_global = $urandom % rate == 0;
    rec_tag = tag_t'({$urandom, $urandom, $urandom});
    rec_werr = werr_t'($urandom);
    scrub_fix = $urandom % rate == 0;
    scrub_pass = $urandom % rate == 0;
    scrub_dbe = $urandom % (4 * rate) == 0;
    strobe_err = $urandom % rate == 0;
    swap_refused = $urandom % rate == 0;
    fixed_discard = $urandom % rate == 0 ? 3'($urandom) : '0;
    rpt_valid = $urandom % 2 == 0;
    rpt_fixed_late = N_MODULES'($urandom % rate == 0 ? $urandom : 0);
    rpt_fixed_missing = N_MODULES'($urandom % rate == 0 ? $urandom : 0);
    rpt_th_overdue = N_MODULES'($urandom % rate == 0 ? $urandom : 0);
    clear = rate > 2 && $urandom % 3000 == 0;
    irq_w1c = $urandom % 4 == 0 ? $urandom : '0;
    if ($urandom % 64 == 0) irq_enable = $urandom;
  endtask

  task automatic inject();
    int unsigned copy = $urandom % 3;
    int unsigned bit_index = $urandom % CTR_W;
    case ($urandom % 5)
      0: dut.g_global[GCTR_SEU].u_count.copy_r[copy][bit_index] ^= 1'b1;
      1: dut.g_global[GCTR_WATCHDOG].u_count.copy_r[copy][bit_index] ^= 1'b1;
      2: dut.g_module[1].g_counter[CTR_TRUNC].u_count.copy_r[copy][bit_index] ^= 1'b1;
      3: dut.u_irq.copy_r[copy] ^= 1'b1;
      default: dut.u_irq_module.copy_r[copy][bit_index%(4*N_MODULES)] ^= 1'b1;
    endcase
  endtask

  initial begin
    model_reset();
    misaligned = '0;
    irq_enable = '0;
    drive(1000);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    if (irq_status != '0 || irq || glob_counters != '0 || mod_counters != '0) begin
      errors++;
      $display("ERROR: state after reset");
    end
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      drive(cycle < CYCLES / 2 ? 2 : 40);

      // Two reset cycles. The first one still shows the interrupt from before.
      rst_n = 1'b1;
      foreach (RESET_AT[r]) if (cycle == RESET_AT[r] || cycle == RESET_AT[r] + 1) rst_n = 1'b0;
      if (!rst_n && exp_irq) resets_with_irq++;

      upset_now = 1'b0;
      @(negedge clk);
      if (rst_n && $urandom % 11 == 0) begin
        inject();
        upset_now = 1'b1;
      end
      #1;
      compare();
      if (irq) irq_cycles++;
      @(posedge clk);
      if (rst_n) model_edge();
      else model_reset();
      foreach (exp_mod[m, c]) if (exp_mod[m][c] == 16'hFFFF) saturated++;
      #1;
    end
    $display("cycles %0d, saturated counter cycles %0d, interrupt cycles %0d, errors %0d", CYCLES,
             saturated, irq_cycles, errors);
    if (errors == 0 && saturated > 0 && irq_cycles > 0 && resets_with_irq > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
