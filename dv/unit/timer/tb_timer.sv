// Crossing timer against a cycle model: start, missing and wrong-phase strobes, relock, BCR.
module tb_timer;
  import vae_pkg::*;

  localparam int unsigned CYCLES = 60000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bx_strobe = 1'b0;
  logic bcr = 1'b0;
  logic [COUNT_W-1:0] bcr_delay = '0;
  logic run;
  logic [PHASE_W-1:0] phase;
  crossing_t crossing;
  bx_t bx;
  logic flush;
  logic strobe_err;
  logic seu;

  always #5 clk = ~clk;

  vae_timer dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_bx_strobe (bx_strobe),
      .i_bcr       (bcr),
      .i_bcr_delay (bcr_delay),
      .o_run       (run),
      .o_phase     (phase),
      .o_crossing  (crossing),
      .o_bx        (bx),
      .o_flush     (flush),
      .o_strobe_err(strobe_err),
      .o_seu       (seu)
  );

  // MODEL
  // State after the previous edge, and the values it predicts for the current cycle.
  bit model_run;
  int model_phase;
  int model_crossing;
  int model_bx;
  int wrong_phase;
  int wrong_count;
  bit bcr_target[int];  // crossings whose BX must be 0
  bit exp_run;
  int exp_phase;
  int exp_crossing;
  int exp_bx;
  bit exp_flush;
  bit exp_strobe_err;

  int unsigned errors = 0;
  int unsigned relocks = 0;
  int unsigned strobe_errors = 0;
  int unsigned bx_resets = 0;
  int unsigned upsets = 0;
  bit upset_now = 1'b0;

  function automatic int next_bx(input int crossing_number, input int bx_value);
    if (bcr_target.exists(crossing_number & 16'hFFFF)) return 0;
    return bx_value == int'(BX_MAX) ? 0 : bx_value + 1;
  endfunction

  task automatic model_reset();
    model_run = 0;
    model_phase = 0;
    model_crossing = 0;
    model_bx = 0;
    wrong_phase = 0;
    wrong_count = 0;
    bcr_target.delete();
  endtask

  // outputs of the current cycle from the state and the inputs of this cycle
  task automatic model_outputs();
    exp_flush = 0;
    exp_strobe_err = 0;
    if (!model_run && bx_strobe) begin
      model_run = 1;
      model_phase = 0;
      model_crossing = 0;
      model_bx = 0;
    end else if (model_run && bx_strobe) begin
      if (model_phase == 0) begin
        wrong_count = 0;
      end else begin
        exp_strobe_err = 1;
        if (wrong_count > 0 && wrong_phase == model_phase) wrong_count++;
        else begin
          wrong_count = 1;
          wrong_phase = model_phase;
        end
        if (wrong_count == int'(STROBE_RELOCK)) begin
          exp_flush = 1;
          wrong_count = 0;
          model_phase = 0;
          model_crossing = (model_crossing + 1) & 16'hFFFF;
          model_bx = next_bx(model_crossing, model_bx);
          bcr_target.delete(model_crossing);
        end
      end
    end
    exp_run = model_run;
    exp_phase = model_phase;
    exp_crossing = model_crossing;
    exp_bx = model_bx;
    if (model_run && bcr) bcr_target[(model_crossing+1+int'(bcr_delay))&16'hFFFF] = 1;
  endtask

  task automatic model_step();
    if (!model_run) return;
    if (model_phase == int'(PHASES) - 1) begin
      model_phase = 0;
      model_crossing = (model_crossing + 1) & 16'hFFFF;
      model_bx = next_bx(model_crossing, model_bx);
      bcr_target.delete(model_crossing);
    end else begin
      model_phase++;
    end
  endtask

  task automatic compare();
    if (run !== exp_run || (exp_run && (int'(phase) != exp_phase
        || int'(crossing) != exp_crossing || int'(bx) != exp_bx))
        || flush !== exp_flush || strobe_err !== exp_strobe_err || seu !== upset_now) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR %0t: got run %b phase %0d crossing %0d bx %0d flush %b err %b seu %b",
                 $time, run, phase, crossing, bx, flush, strobe_err, seu);
        $display("          exp run %b phase %0d crossing %0d bx %0d flush %b err %b seu %b",
                 exp_run, exp_phase, exp_crossing, exp_bx, exp_flush, exp_strobe_err, upset_now);
      end
    end
  endtask

  // STIMULUS
  // The strobe comes every nine cycles at a drifting offset, with gaps, strays and reset.
  int strobe_offset = 4;
  int cycle_count = 0;

  task automatic drive(input int cycle);
    int position = (cycle - strobe_offset) % int'(PHASES);
    if (position < 0) position += int'(PHASES);
    bx_strobe = position == 0 && ($urandom % 16) != 0;
    if (($urandom % 97) == 0) bx_strobe = 1'b1;
    bcr = ($urandom % 61) == 0;
    bcr_delay = COUNT_W'($urandom);
  endtask

  // one upset in one copy of a timer register, at the falling edge
  task automatic inject();
    int unsigned which = $urandom % 4;
    int unsigned copy = $urandom % 3;
    int unsigned bit_index = $urandom;
    case (which)
      0: dut.u_phase.copy_r[copy][bit_index%PHASE_W] ^= 1'b1;
      1: dut.u_crossing.copy_r[copy][bit_index%CROSS_W] ^= 1'b1;
      2: dut.u_bx.copy_r[copy][bit_index%BX_W] ^= 1'b1;
      default: dut.u_bcr_pending.copy_r[copy][bit_index%16] ^= 1'b1;
    endcase
    upsets++;
  endtask

  initial begin
    model_reset();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    for (cycle_count = 0; cycle_count < CYCLES; cycle_count++) begin
      #1;
      if (cycle_count == 20000 || cycle_count == 40000) begin
        rst_n = 1'b0;
        bx_strobe = 1'b0;
        @(posedge clk);
        #1;
        rst_n = 1'b1;
        model_reset();
      end
      if ((cycle_count % 5000) == 2500) strobe_offset += 1 + $urandom % 8;
      drive(cycle_count);
      upset_now = 1'b0;
      model_outputs();
      @(negedge clk);
      if (rst_n && ($urandom % 7) == 0) begin
        inject();
        upset_now = 1'b1;
      end
      #1;
      compare();
      if (exp_flush) relocks++;
      if (exp_strobe_err) strobe_errors++;
      if (exp_run && exp_phase == 0 && exp_bx == 0 && exp_crossing != 0) bx_resets++;
      @(posedge clk);
      model_step();
    end

    $display("cycles %0d, relocks %0d, strobe errors %0d, BX zeroes %0d, upsets %0d, errors %0d",
             CYCLES, relocks, strobe_errors, bx_resets, upsets, errors);
    if (errors == 0 && relocks > 3 && bx_resets > 10) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
