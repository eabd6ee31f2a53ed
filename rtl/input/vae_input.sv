// Module links, delay lines, BX check and the decode and calibrate stage.
module vae_input
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic      [      N_MODULES-1:0]                        i_mod_valid,
    input  logic      [      N_MODULES-1:0][LINK_W-1:0]            i_mod_data,
    input  logic                                                   i_run,
    input  logic      [        PHASE_W-1:0]                        i_phase,
    input  crossing_t                                              i_crossing,
    input  bx_t                                                    i_bx,
    input  logic                                                   i_flush,
    input  mod_cfg_t  [      N_MODULES-1:0]                        i_mod_cfg,
    input  logic      [      N_MODULES-1:0][ CELLS-1:0][CAL_W-1:0] i_cal,
    // The BCR delay field is used by the timer only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  glob_cfg_t                                              i_glob,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                   i_bank,
    input  logic      [      N_MODULES-1:0]                        i_realign,
    output tag_t                                                   o_tag,
    output logic      [CELLS_PER_CYCLE-1:0][CELL_W-1:0]            o_cells,
    output logic      [      N_MODULES-1:0]                        o_locked,
    output logic      [      N_MODULES-1:0]                        o_masked,
    output logic      [      N_MODULES-1:0]                        o_misaligned,
    output logic      [      N_MODULES-1:0]                        o_crc_err,
    output logic      [      N_MODULES-1:0]                        o_lock_loss,
    output logic      [      N_MODULES-1:0]                        o_bx_mismatch,
    output logic      [      N_MODULES-1:0]                        o_seu,
    output logic                                                   o_seu_global
);

  logic boundary;
  logic [MOD_W-1:0] read_mod;
  logic [1:0] read_cycle;
  logic read_active;

  logic [N_MODULES-1:0] store;
  bx_t [N_MODULES-1:0] frame_bx;
  logic [N_MODULES-1:0][CELLS-1:0][CODE_W-1:0] frame_codes;
  logic [N_MODULES-1:0] align_seu;
  logic [N_MODULES-1:0] decide;
  logic [N_MODULES-1:0][CELLS-1:0][CODE_W-1:0] read_codes;
  logic [N_MODULES-1:0] read_masked;
  logic [N_MODULES-1:0] line_seu;

  tag_t read_tag;
  logic [CELLS_PER_CYCLE-1:0][CODE_W-1:0] beat_codes;
  logic [CELLS_PER_CYCLE-1:0][CAL_W-1:0] beat_cal;
  logic [SHIFT_W-1:0] beat_shift;

  // SCHEDULE
  // Phases 3m to 3m + 2 read module m, one pair of grid rows per cycle.
  always_comb begin
    read_mod   = '0;
    read_cycle = '0;
    for (int unsigned slot = 0; slot < MAX_MODULES; slot++) begin
      for (int unsigned cycle = 0; cycle < SLOT_CYCLES; cycle++) begin
        if (i_phase == PHASE_W'(SLOT_CYCLES * slot + cycle)) begin
          read_mod   = MOD_W'(slot);
          read_cycle = 2'(cycle);
        end
      end
    end
  end

  assign boundary = i_run && i_phase == '0;
  assign read_active = i_run && i_phase < PHASE_W'(SLOT_CYCLES * N_MODULES);

  // MODULE LINKS
  for (genvar m = 0; m < N_MODULES; m++) begin : g_module
    assign decide[m] = i_run && i_phase == PHASE_W'(SLOT_CYCLES * m);

    vae_aligner u_aligner (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_valid       (i_mod_valid[m]),
        .i_data        (i_mod_data[m]),
        .i_realign     (i_realign[m]),
        .i_lock_count  (i_glob.lock_count),
        .i_unlock_count(i_glob.unlock_count),
        .o_store       (store[m]),
        .o_frame_bx    (frame_bx[m]),
        .o_frame_codes (frame_codes[m]),
        .o_locked      (o_locked[m]),
        .o_crc_err     (o_crc_err[m]),
        .o_lock_loss   (o_lock_loss[m]),
        .o_seu         (align_seu[m])
    );

    vae_delay_line u_delay_line (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_run           (i_run),
        .i_boundary      (boundary),
        .i_slot          (i_crossing[SLOT_W-1:0]),
        .i_bx            (i_bx),
        .i_flush         (i_flush),
        .i_store         (store[m]),
        .i_frame_bx      (frame_bx[m]),
        .i_frame_codes   (frame_codes[m]),
        .i_decide        (decide[m]),
        .i_delay         (i_mod_cfg[m].delay),
        .i_disabled      (i_mod_cfg[m].mode == MODE_DISABLED),
        .i_mismatch_count(i_glob.mismatch_count),
        .o_read_codes    (read_codes[m]),
        .o_read_masked   (read_masked[m]),
        .o_masked        (o_masked[m]),
        .o_misaligned    (o_misaligned[m]),
        .o_bx_mismatch   (o_bx_mismatch[m]),
        .o_seu           (line_seu[m])
    );

    assign o_seu[m] = align_seu[m] | line_seu[m];
  end

  // BEAT SELECT
  // Settings are read live, because they only change at a boundary and the beat carries them
  // from here on.
  always_comb begin
    read_tag   = '0;
    beat_codes = '0;
    beat_cal   = '0;
    beat_shift = '0;
    for (int unsigned m = 0; m < N_MODULES; m++) begin
      if (read_active && read_mod == MOD_W'(m)) begin
        read_tag.valid = 1'b1;
        read_tag.mod = MOD_W'(m);
        read_tag.slot_cycle = read_cycle;
        read_tag.crossing = i_crossing;
        read_tag.bx = i_bx;
        read_tag.bank = i_bank;
        read_tag.masked = read_masked[m];
        read_tag.due = i_crossing + CROSS_W'(i_glob.latency);
        read_tag.mode = i_mod_cfg[m].mode;
        read_tag.top_n = i_mod_cfg[m].top_n;
        read_tag.threshold = i_mod_cfg[m].threshold;
        beat_shift = i_mod_cfg[m].cal_shift;
        for (int unsigned cycle = 0; cycle < SLOT_CYCLES; cycle++) begin
          if (read_cycle == 2'(cycle)) begin
            for (int unsigned n = 0; n < CELLS_PER_CYCLE; n++) begin
              beat_codes[n] = read_codes[m][CELLS_PER_CYCLE*cycle+n];
              beat_cal[n]   = i_cal[m][CELLS_PER_CYCLE*cycle+n];
            end
          end
        end
      end
    end
  end

  // DECODE AND CALIBRATE
  vae_calib u_calib (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_tag      (read_tag),
      .i_codes    (beat_codes),
      .i_cal      (beat_cal),
      .i_cal_shift(beat_shift),
      .o_tag      (o_tag),
      .o_cells    (o_cells),
      .o_seu      (o_seu_global)
  );

  // ASSERTIONS
  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run |-> i_phase < PHASE_W'(PHASES));
  a_bank_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run && $past(
      i_run
  ) && i_phase != '0 |-> $stable(
      i_bank
  ));
  a_latency_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run && $past(
      i_run
  ) && i_phase != '0 |-> $stable(
      i_glob.latency
  ));
  a_mod_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run && $past(
      i_run
  ) && i_phase != '0 |-> $stable(
      i_mod_cfg
  ));
  a_cal_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run && $past(
      i_run
  ) && i_phase != '0 |-> $stable(
      i_cal
  ));
  a_beat_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_active ##1 !i_flush ##1 !i_flush |=> o_tag.valid
      && o_tag.mod == $past(
      read_mod, 3
  ) && o_tag.slot_cycle == $past(
      read_cycle, 3
  ));
  a_no_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_active |-> ##3 !o_tag.valid);

endmodule
