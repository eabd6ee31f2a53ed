// Unit testbench of the configuration unit with a small APB master and a free-running timer.
module tb_cfg;
  import vae_pkg::*;

  parameter int N_MODULES = 3;
  parameter int N_LANES = 7;
  parameter int SEED = 1;

  localparam int WORDS = 163;
  localparam int PASS_CYCLES = 1304;
  localparam int WAIT_BOUND = 36;

  // CLOCK, RESET AND TIMER
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  longint cycle = 0;
  logic timer_start = 1'b0;
  logic run;
  logic [PHASE_W-1:0] phase;
  crossing_t crossing;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      run <= 1'b0;
      phase <= '0;
      crossing <= '0;
    end else if (!run) begin
      if (timer_start) begin
        run <= 1'b1;
        phase <= '0;
        crossing <= '0;
      end
    end else if (phase == PHASE_W'(PHASES - 1)) begin
      phase <= '0;
      crossing <= crossing + 1'b1;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  // A test can put the first strobe into a chosen cycle.
  longint strobe_cycle = -1;
  always @(negedge clk) if (cycle == strobe_cycle) timer_start = 1'b1;

  // DUT
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  mod_cfg_t [N_MODULES-1:0] mod_cfg;
  logic [N_MODULES-1:0][CELLS-1:0][CAL_W-1:0] cal;
  glob_cfg_t glob;
  logic bank;
  out_cfg_t [N_MODULES-1:0] out_cfg;
  logic [LAT_W-1:0] out_latency;
  logic [N_MODULES-1:0] realign;
  logic clear;
  logic [31:0] irq_w1c;
  logic [31:0] irq_enable;
  conv_wt_t [1:0] conv_wt;
  werr_t [1:0] conv_err;
  logic dense_req = 1'b0;
  logic dense_req_bank = 1'b0;
  logic [1:0] dense_req_slice = '0;
  logic [DENSE_SLICE_WEIGHTS-1:0][WEIGHT_W-1:0] dense_slice;
  werr_t dense_slice_err;
  dense_bias_t [1:0] dense_bias;
  werr_t [1:0] dense_bias_err;
  logic [N_MODULES-1:0] locked = '0;
  logic [N_MODULES-1:0] masked = '0;
  logic [N_MODULES-1:0] misaligned = '0;
  logic [N_MODULES-1:0][MOD_COUNTERS-1:0][CTR_W-1:0] mod_counters = '0;
  logic [GLOB_COUNTERS-1:0][CTR_W-1:0] glob_counters = '0;
  logic [31:0] irq_status = '0;
  logic scrub_fix;
  logic scrub_pass;
  logic scrub_dbe;
  logic swap_refused;
  logic [N_MODULES-1:0] seu;
  logic seu_global;

  vae_cfg #(
      .N_MODULES(N_MODULES),
      .N_LANES  (N_LANES)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .i_run            (run),
      .i_phase          (phase),
      .i_crossing       (crossing),
      .o_mod_cfg        (mod_cfg),
      .o_cal            (cal),
      .o_glob           (glob),
      .o_bank           (bank),
      .o_out_cfg        (out_cfg),
      .o_out_latency    (out_latency),
      .o_realign        (realign),
      .o_clear          (clear),
      .o_irq_w1c        (irq_w1c),
      .o_irq_enable     (irq_enable),
      .o_conv_wt        (conv_wt),
      .o_conv_err       (conv_err),
      .i_dense_req      (dense_req),
      .i_dense_req_bank (dense_req_bank),
      .i_dense_req_slice(dense_req_slice),
      .o_dense_slice    (dense_slice),
      .o_dense_slice_err(dense_slice_err),
      .o_dense_bias     (dense_bias),
      .o_dense_bias_err (dense_bias_err),
      .i_locked         (locked),
      .i_masked         (masked),
      .i_misaligned     (misaligned),
      .i_mod_counters   (mod_counters),
      .i_glob_counters  (glob_counters),
      .i_irq_status     (irq_status),
      .o_scrub_fix      (scrub_fix),
      .o_scrub_pass     (scrub_pass),
      .o_scrub_dbe      (scrub_dbe),
      .o_swap_refused   (swap_refused),
      .o_seu            (seu),
      .o_seu_global     (seu_global)
  );

  // CHECKING
  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check_eq(input logic [63:0] got, input logic [63:0] want, input string what);
    check(got === want, $sformatf("%s: got 0x%0h, want 0x%0h", what, got, want));
  endtask

  // WEIGHT WORDS
  // Generate-block indices must be constants, so every group of words is named in full. Word w
  // is word w mod 48 of group w div 48 in its bank, and the set words are group 3.
  function automatic logic [38:0] bank_word(input int b, input int w);
    case (4 * b + w / 48)
      0: return dut.u_wbank.g_bank[0].g_dense[0].u_words.mem_r[w%48];
      1: return dut.u_wbank.g_bank[0].g_dense[1].u_words.mem_r[w%48];
      2: return dut.u_wbank.g_bank[0].g_dense[2].u_words.mem_r[w%48];
      3: return dut.u_wbank.g_bank[0].u_set.u_words.mem_r[w%48];
      4: return dut.u_wbank.g_bank[1].g_dense[0].u_words.mem_r[w%48];
      5: return dut.u_wbank.g_bank[1].g_dense[1].u_words.mem_r[w%48];
      6: return dut.u_wbank.g_bank[1].g_dense[2].u_words.mem_r[w%48];
      7: return dut.u_wbank.g_bank[1].u_set.u_words.mem_r[w%48];
      default: return 'x;
    endcase
  endfunction

  task automatic set_bank_word(input int b, input int w, input logic [38:0] value);
    case (4 * b + w / 48)
      0: dut.u_wbank.g_bank[0].g_dense[0].u_words.mem_r[w%48] = value;
      1: dut.u_wbank.g_bank[0].g_dense[1].u_words.mem_r[w%48] = value;
      2: dut.u_wbank.g_bank[0].g_dense[2].u_words.mem_r[w%48] = value;
      3: dut.u_wbank.g_bank[0].u_set.u_words.mem_r[w%48] = value;
      4: dut.u_wbank.g_bank[1].g_dense[0].u_words.mem_r[w%48] = value;
      5: dut.u_wbank.g_bank[1].g_dense[1].u_words.mem_r[w%48] = value;
      6: dut.u_wbank.g_bank[1].g_dense[2].u_words.mem_r[w%48] = value;
      7: dut.u_wbank.g_bank[1].u_set.u_words.mem_r[w%48] = value;
      default: $fatal(1, "bank %0d word %0d does not exist", b, w);
    endcase
  endtask

  // SPECIFICATION VALUES
  function automatic logic [6:0] hsiao_check(input logic [31:0] data);
    logic [6:0] check_bits = '0;
    for (int i = 0; i < 32; i++) if (data[i]) check_bits ^= SECDED_COLUMN[i];
    return check_bits;
  endfunction

  function automatic logic [38:0] codeword(input logic [31:0] data);
    return {hsiao_check(data), data};
  endfunction

  function automatic logic [31:0] irq_bits();
    logic [31:0] mask = 32'h1F;
    for (int m = 0; m < N_MODULES; m++)
    mask |= (32'h1 << (8 + m)) | (32'h1 << (12 + m)) | (32'h1 << (16 + m)) | (32'h1 << (20 + m));
    return mask;
  endfunction

  function automatic logic [31:0] mode_reset(input int m);
    logic [1:0] mode = (1 + 2 * (m + 1) <= N_LANES) ? 2'd1 : 2'd0;
    return {5'd0, 3'd0, 4'd0, 4'd7, 8'd0, 4'd4, 2'd0, mode};
  endfunction

  function automatic logic [31:0] quota_reset();
    return {20'd0, 4'd1, 1'b0, 3'(N_LANES - 1), 1'b0, 3'd2};
  endfunction

  function automatic logic [11:0] page(input int m, input int offset);
    return 12'(32'h100 + 32'h100 * m + offset);
  endfunction

  // APB MASTER
  // Stimulus changes at falling edges and outputs are sampled at rising edges, before the design
  // registers update. A transfer called just after a rising edge starts in the next cycle.
  logic [31:0] last_rdata;
  logic last_err;
  int last_waits;
  longint last_setup_cycle;
  longint last_done_cycle;
  logic [PHASE_W-1:0] last_setup_phase;
  crossing_t last_setup_crossing;
  logic [PHASE_W-1:0] last_done_phase;
  crossing_t last_done_crossing;

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(posedge clk);
    last_setup_cycle = cycle;
    last_setup_phase = phase;
    last_setup_crossing = crossing;
    @(negedge clk);
    penable = 1'b1;
    last_waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      last_waits++;
    end
    last_done_cycle = cycle;
    last_done_phase = phase;
    last_done_crossing = crossing;
    last_rdata = prdata;
    last_err = pslverr;
    check(last_waits + 2 <= WAIT_BOUND, $sformatf(
          "access to 0x%03h took %0d cycles", addr, last_waits + 2));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data);
    check(!last_err, $sformatf("write to 0x%03h gave PSLVERR", addr));
  endtask

  task automatic write_err(input logic [11:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data);
    check(last_err, $sformatf("write to 0x%03h gave no PSLVERR", addr));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] want);
    apb(1'b0, addr, '0);
    check(!last_err, $sformatf("read of 0x%03h gave PSLVERR", addr));
    check(last_waits == 0, $sformatf("read of 0x%03h stalled", addr));
    check_eq(last_rdata, want, $sformatf("read of 0x%03h", addr));
  endtask

  task automatic read_err(input logic [11:0] addr);
    apb(1'b0, addr, '0);
    check(last_err, $sformatf("read of 0x%03h gave no PSLVERR", addr));
  endtask

  // Releases the reset with a read set up in the same cycle. PREADY stays low in that cycle and
  // the read completes in the next one.
  task automatic release_with_read(input logic [11:0] addr, input logic [31:0] want);
    @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    @(posedge clk);
    check(!pready, "PREADY in the first cycle after reset");
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready, $sformatf("read of 0x%03h set up in the first cycle after reset", addr));
    check(!pslverr, $sformatf("read of 0x%03h gave PSLVERR", addr));
    check_eq(prdata, want, $sformatf("read of 0x%03h", addr));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_boundary();
    do @(posedge clk); while (!(run && phase == '0));
  endtask

  task automatic wait_phase(input int p);
    do @(posedge clk); while (!(run && phase == PHASE_W'(p)));
  endtask

  // EVENT MONITORS
  int refused_pulses = 0;
  longint refused_cycle = -1;
  int fix_pulses = 0;
  int pass_pulses = 0;
  int dbe_pulses = 0;
  int clear_pulses = 0;
  int realign_pulses = 0;
  logic [31:0] w1c_seen = '0;
  logic bank_q;
  mod_cfg_t [N_MODULES-1:0] mod_cfg_q;
  glob_cfg_t glob_q;
  logic [LAT_W-1:0] out_latency_q;
  crossing_t bank_change_crossing;
  crossing_t cfg_change_crossing;
  crossing_t out_change_crossing;
  longint bank_change_cycle;
  longint cfg_change_cycle;
  longint out_change_cycle;
  int bank_changes = 0;
  int cfg_changes = 0;
  int out_changes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (swap_refused) begin
        refused_pulses++;
        refused_cycle = cycle;
      end
      if (scrub_fix) fix_pulses++;
      if (scrub_pass) pass_pulses++;
      if (scrub_dbe) dbe_pulses++;
      if (clear) clear_pulses++;
      if (realign != '0) realign_pulses++;
      w1c_seen |= irq_w1c;
      if (bank !== bank_q) begin
        bank_changes++;
        bank_change_crossing = crossing;
        bank_change_cycle = cycle;
        check(!run || phase == '0, "bank changed outside a boundary");
      end
      if (mod_cfg !== mod_cfg_q || glob !== glob_q) begin
        cfg_changes++;
        cfg_change_crossing = crossing;
        cfg_change_cycle = cycle;
        check(!run || phase == '0, "input-active settings changed outside a boundary");
      end
      if (out_latency !== out_latency_q) begin
        out_changes++;
        out_change_crossing = crossing;
        out_change_cycle = cycle;
        check(!run || phase == '0, "output-active latency changed outside a boundary");
      end
    end
    bank_q <= bank;
    mod_cfg_q <= mod_cfg;
    glob_q <= glob;
    out_latency_q <= out_latency;
  end

  // TESTS
  `include "tb_cfg_tests.svh"

  initial begin
    void'($urandom(SEED));
    repeat (5) @(posedge clk);
    release_with_read(12'h000, 32'h5641_4501);

    test_reset_values();
    test_access_types();
    test_errors();
    timer_start = 1'b1;
    wait_boundary();
    test_swap_lead();
    test_refusals();
    test_stalls();
    test_latency_switch();
    test_weights();
    test_scrubber();
    test_scrub_vs_apb();
    test_reset_mid();
    test_reset_access();
    test_swap_stopped();
    test_first_strobe();
    test_bank_hold_stopped();
    test_status_in_x();
    test_reset_held();

    $display("tb_cfg N_MODULES=%0d N_LANES=%0d: %0d checks, %0d errors", N_MODULES, N_LANES,
             checks, errors);
    if (errors != 0) $fatal(1, "FAILED");
    $display("PASSED");
    $finish;
  end

  initial begin
    #20_000_000;
    $fatal(1, "time-out");
  end

endmodule
