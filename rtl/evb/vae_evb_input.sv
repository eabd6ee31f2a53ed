// Link alignment and frame capture of the event buffer.
module vae_evb_input
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic [PHASE_W-1:0] i_phase,
    input bx_t i_bx,
    input logic [N_MODULES-1:0] i_mod_valid,
    input logic [N_MODULES-1:0][LINK_W-1:0] i_mod_data,
    input logic [N_MODULES-1:0] i_realign,
    input logic [COUNT_W-1:0] i_lock_count,
    input logic [COUNT_W-1:0] i_unlock_count,
    output evb_row_t [N_MODULES-1:0] o_row,  // crossing a, phases 0 to 3 of a + 1
    output bx_t o_row_bx,  // BX of crossing a
    output logic [N_MODULES-1:0] o_locked,
    output logic [N_MODULES-1:0] o_crc_err,
    output logic [N_MODULES-1:0] o_lock_loss,
    output logic [N_MODULES-1:0] o_seu
);

  logic boundary;

  // A relock boundary shows the new crossing already, and a frame whose sixth word arrives in
  // any boundary cycle belongs to that new crossing.
  assign boundary = i_run && i_phase == '0;

  // CROSSING BX
  bx_t last_bx_r;  // BX of the cycle before
  bx_t row_bx_r;

  always_ff @(posedge i_clk) begin
    last_bx_r <= i_bx;
    if (boundary) row_bx_r <= last_bx_r;
  end

  assign o_row_bx = boundary ? last_bx_r : row_bx_r;

  // MODULE LINKS
  logic [N_MODULES-1:0] captured_r;  // a good frame of the current crossing is held
  logic [N_MODULES-1:0] present_r;
  logic [N_MODULES-1:0] locked_r;
  logic [N_MODULES-1:0] row_empty;

  for (genvar m = 0; m < N_MODULES; m++) begin : g_module
    logic store;
    logic capture;
    bx_t frame_bx;
    evb_codes_t frame_codes;
    logic align_seu;

    vae_aligner u_align (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_valid       (i_mod_valid[m]),
        .i_data        (i_mod_data[m]),
        .i_realign     (i_realign[m]),
        .i_lock_count  (i_lock_count),
        .i_unlock_count(i_unlock_count),
        .o_store       (store),
        .o_frame_bx    (frame_bx),
        .o_frame_codes (frame_codes),
        .o_locked      (o_locked[m]),
        .o_crc_err     (o_crc_err[m]),
        .o_lock_loss   (o_lock_loss[m]),
        .o_seu         (align_seu)
    );

    assign capture = store && i_run;

    // CAPTURE AND WRITE FLAGS
    logic captured_nxt;
    logic present_nxt;
    logic locked_nxt;
    logic [2:0] flags_r;
    logic flags_mismatch;

    assign captured_nxt = i_run && (capture || (captured_r[m] && !boundary));
    assign present_nxt  = boundary ? captured_r[m] : present_r[m];
    assign locked_nxt   = boundary ? o_locked[m] : locked_r[m];

    vae_tmr_reg #(
        .WIDTH(3)
    ) u_flags (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (1'b1),
        .i_d       ({captured_nxt, present_nxt, locked_nxt}),
        .o_q       (flags_r),
        .o_mismatch(flags_mismatch)
    );

    assign captured_r[m] = flags_r[2];
    assign present_r[m]  = flags_r[1];
    assign locked_r[m]   = flags_r[0];

    // CAPTURE AND WRITE DATA
    bx_t capture_bx_r;
    evb_codes_t capture_codes_r;
    bx_t write_bx_r;
    evb_codes_t write_codes_r;

    always_ff @(posedge i_clk) begin
      if (capture) begin
        capture_bx_r <= frame_bx;
        capture_codes_r <= frame_codes;
      end
      if (boundary) begin
        write_bx_r <= captured_r[m] ? capture_bx_r : '0;
        write_codes_r <= captured_r[m] ? capture_codes_r : '0;
      end
    end

    // The boundary cycle writes the first sub-row already, so it takes the row from the capture
    // registers while they are handed over.
    assign o_row[m] = boundary ?
        '{
            present: captured_r[m],
            locked: o_locked[m],
            frame_bx: captured_r[m] ? capture_bx_r : '0,
            codes: captured_r[m] ? capture_codes_r : '0
        } :
        '{
            present: present_r[m],
            locked: locked_r[m],
            frame_bx: write_bx_r,
            codes: write_codes_r
        };

    assign o_seu[m] = align_seu | flags_mismatch;

    assign row_empty[m] = write_bx_r == '0 && write_codes_r == '0;
  end

  // ASSERTIONS
  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run |-> i_phase < PHASE_W'(PHASES));
  // verilog_format: off
  a_capture_running: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || $past(i_run) || captured_r == '0);
  a_row_handover: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || !$past(boundary)
      || (present_r == $past(captured_r) && locked_r == $past(o_locked)));
  a_row_held: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || $past(boundary)
      || (present_r == $past(present_r) && locked_r == $past(locked_r)));
  a_row_empty: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || !$past(boundary) || (row_empty | present_r) == '1);
  a_row_bx_held: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || boundary || o_row_bx == $past(o_row_bx));
  // verilog_format: on

endmodule
