// Replays link and timer stimulus into vae_input and checks every cycle against the model.
module tb_input;
  import vae_pkg::*;

  parameter int unsigned N_MODULES = 3;
  parameter int unsigned SEU_PERIOD = 97;

  localparam int unsigned REPORT_LIMIT = 20;

  logic i_clk;
  logic i_rst_n;
  logic [N_MODULES-1:0] i_mod_valid;
  logic [N_MODULES-1:0][LINK_W-1:0] i_mod_data;
  logic i_run;
  logic [PHASE_W-1:0] i_phase;
  crossing_t i_crossing;
  bx_t i_bx;
  logic i_flush;
  mod_cfg_t [N_MODULES-1:0] i_mod_cfg;
  logic [N_MODULES-1:0][CELLS-1:0][CAL_W-1:0] i_cal;
  glob_cfg_t i_glob;
  logic i_bank;
  logic [N_MODULES-1:0] i_realign;
  tag_t o_tag;
  logic [CELLS_PER_CYCLE-1:0][CELL_W-1:0] o_cells;
  logic [N_MODULES-1:0] o_locked;
  logic [N_MODULES-1:0] o_masked;
  logic [N_MODULES-1:0] o_misaligned;
  logic [N_MODULES-1:0] o_crc_err;
  logic [N_MODULES-1:0] o_lock_loss;
  logic [N_MODULES-1:0] o_bx_mismatch;
  logic [N_MODULES-1:0] o_seu;
  logic o_seu_global;

  vae_input #(
      .N_MODULES(N_MODULES)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mod_valid  (i_mod_valid),
      .i_mod_data   (i_mod_data),
      .i_run        (i_run),
      .i_phase      (i_phase),
      .i_crossing   (i_crossing),
      .i_bx         (i_bx),
      .i_flush      (i_flush),
      .i_mod_cfg    (i_mod_cfg),
      .i_cal        (i_cal),
      .i_glob       (i_glob),
      .i_bank       (i_bank),
      .i_realign    (i_realign),
      .o_tag        (o_tag),
      .o_cells      (o_cells),
      .o_locked     (o_locked),
      .o_masked     (o_masked),
      .o_misaligned (o_misaligned),
      .o_crc_err    (o_crc_err),
      .o_lock_loss  (o_lock_loss),
      .o_bx_mismatch(o_bx_mismatch),
      .o_seu        (o_seu),
      .o_seu_global (o_seu_global)
  );

  initial i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  // STIMULUS AND EXPECTED FIELDS
  int stim_file;
  int expect_file;
  logic [31:0] rst_n_in, run_in, phase_in, crossing_in, bx_in, flush_in, valid_in;
  logic [31:0] realign_in, glob_in, bank_in;
  logic [LINK_W-1:0] data_in[MAX_MODULES];
  logic [31:0] mod_cfg_in[MAX_MODULES];
  logic [CELLS*CAL_W-1:0] cal_in[MAX_MODULES];
  logic [31:0] check, locked, masked, misaligned, crc_err, lock_loss, bx_mismatch;
  logic [31:0] tag_valid, mod, slot_cycle, crossing, bx, bank, tag_masked, due, mode, top_n;
  logic [31:0] threshold;
  logic [CELLS_PER_CYCLE*CELL_W-1:0] cells;

  int errors = 0;
  int beats = 0;
  int upsets = 0;
  int cycle = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= REPORT_LIMIT) $display("cycle %0d: %s", cycle, what);
  endtask

  task automatic compare();
    if (check == 0) return;
    if (o_locked != locked[N_MODULES-1:0])
      fail($sformatf("locked %b, expected %b", o_locked, locked[N_MODULES-1:0]));
    if (o_masked != masked[N_MODULES-1:0])
      fail($sformatf("masked %b, expected %b", o_masked, masked[N_MODULES-1:0]));
    if (o_misaligned != misaligned[N_MODULES-1:0])
      fail($sformatf("misaligned %b, expected %b", o_misaligned, misaligned[N_MODULES-1:0]));
    if (o_crc_err != crc_err[N_MODULES-1:0])
      fail($sformatf("crc_err %b, expected %b", o_crc_err, crc_err[N_MODULES-1:0]));
    if (o_lock_loss != lock_loss[N_MODULES-1:0])
      fail($sformatf("lock_loss %b, expected %b", o_lock_loss, lock_loss[N_MODULES-1:0]));
    if (o_bx_mismatch != bx_mismatch[N_MODULES-1:0])
      fail($sformatf("bx_mismatch %b, expected %b", o_bx_mismatch, bx_mismatch[N_MODULES-1:0]));
    if (o_tag.valid != tag_valid[0]) begin
      fail($sformatf("tag valid %b, expected %b", o_tag.valid, tag_valid[0]));
    end else if (o_tag.valid) begin
      beats++;
      if (o_tag.mod != MOD_W'(mod) || o_tag.slot_cycle != 2'(slot_cycle)
          || o_tag.crossing != CROSS_W'(crossing) || o_tag.bx != BX_W'(bx)
          || o_tag.bank != bank[0] || o_tag.masked != tag_masked[0]
          || o_tag.due != CROSS_W'(due) || o_tag.mode != mode_e'(mode)
          || o_tag.top_n != TOPN_W'(top_n) || o_tag.threshold != CELL_W'(threshold))
        fail($sformatf(
             "tag %p, expected mod %0d k %0d crossing %0h bx %0h bank %0d masked %0d due %0h mode %0d n %0d thr %0h",
             o_tag,
             mod,
             slot_cycle,
             crossing,
             bx,
             bank,
             tag_masked,
             due,
             mode,
             top_n,
             threshold
             ));
      if (o_cells != cells)
        fail($sformatf("module %0d k %0d cells %h, expected %h", mod, slot_cycle, o_cells, cells));
    end
    if (o_seu != '0 || o_seu_global) fail("SEU flag without an upset");
  endtask

  task automatic apply();
    int fields;
    fields = $fscanf(
        stim_file,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
        rst_n_in,
        run_in,
        phase_in,
        crossing_in,
        bx_in,
        flush_in,
        valid_in,
        data_in[0],
        data_in[1],
        data_in[2],
        realign_in,
        glob_in,
        bank_in,
        mod_cfg_in[0],
        mod_cfg_in[1],
        mod_cfg_in[2],
        cal_in[0],
        cal_in[1],
        cal_in[2]
    );
    if (fields != 19) $fatal(1, "stimulus line %0d has %0d fields", cycle, fields);
    i_rst_n = rst_n_in[0];
    i_run = run_in[0];
    i_phase = PHASE_W'(phase_in);
    i_crossing = CROSS_W'(crossing_in);
    i_bx = BX_W'(bx_in);
    i_flush = flush_in[0];
    i_mod_valid = valid_in[N_MODULES-1:0];
    i_realign = realign_in[N_MODULES-1:0];
    i_glob = glob_cfg_t'(glob_in[$bits(glob_cfg_t)-1:0]);
    i_bank = bank_in[0];
    for (int unsigned m = 0; m < N_MODULES; m++) begin
      i_mod_data[m] = data_in[m];
      i_mod_cfg[m] = mod_cfg_t'(mod_cfg_in[m][$bits(mod_cfg_t)-1:0]);
      i_cal[m] = cal_in[m];
    end
  endtask

  // One copy of one triplicated register is flipped, then the SEU flag of its group must rise
  // while the outputs keep matching the model.
  task automatic upset();
    int unsigned target;
    int unsigned copy;
    int unsigned position;
    target = $urandom_range(3);
    copy = $urandom_range(2);
    position = $urandom_range(14);
    #1;
    case (target)
      0: u_dut.u_calib.u_decode_tag.copy_r[copy][position] ^= 1'b1;
      1: u_dut.u_calib.u_cell_tag.copy_r[copy][position] ^= 1'b1;
      2: u_dut.g_module[0].u_aligner.u_state.copy_r[copy][position] ^= 1'b1;
      default: u_dut.g_module[0].u_delay_line.u_state.copy_r[copy][position] ^= 1'b1;
    endcase
    #1;
    if (target < 2 && !o_seu_global) fail("global SEU flag missing after an upset");
    if (target >= 2 && !o_seu[0]) fail("module 0 SEU flag missing after an upset");
    upsets++;
  endtask

  initial begin
    string stim_path;
    string expect_path;
    int fields;
    logic inject;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "missing +stim=");
    if (!$value$plusargs("expect=%s", expect_path)) $fatal(1, "missing +expect=");
    inject = $test$plusargs("upsets");
    i_rst_n = 1'b0;
    i_run = 1'b0;
    i_flush = 1'b0;
    i_mod_valid = '0;
    i_realign = '0;
    stim_file = $fopen(stim_path, "r");
    expect_file = $fopen(expect_path, "r");
    if (stim_file == 0 || expect_file == 0) $fatal(1, "cannot open the case files");

    while (!$feof(
        expect_file
    )) begin
      fields = $fscanf(
          expect_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          check,
          locked,
          masked,
          misaligned,
          crc_err,
          lock_loss,
          bx_mismatch,
          tag_valid,
          mod,
          slot_cycle,
          crossing,
          bx,
          bank,
          tag_masked,
          due,
          mode,
          top_n,
          threshold,
          cells
      );
      if (fields != 19) $fatal(1, "expected line %0d has %0d fields", cycle, fields);
      @(negedge i_clk);
      compare();
      apply();
      if (inject && check != 0 && i_rst_n && cycle % SEU_PERIOD == 0) upset();
      cycle++;
    end

    $display("%0d cycles, %0d beats, %0d upsets, %0d errors", cycle, beats, upsets, errors);
    if (errors != 0 || beats == 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
