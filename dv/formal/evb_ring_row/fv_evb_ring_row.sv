// Row writes, cut marks and the reads of the latest copy land on the ring ports in their cycles.
module fv_evb_ring_row
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned N_MODULES = 2
) (
    input logic                         i_clk,
    input logic                         i_relock,
    input crossing_t                    i_first_crossing,
    input logic         [  START_W-1:0] i_start_count,
    input evb_row_t     [N_MODULES-1:0] i_row,
    input bx_t                          i_row_bx,
    input logic                         i_copy_request,
    input evb_copy_t                    i_copy,
    input evb_mod_cfg_t [N_MODULES-1:0] i_mod_cfg
);

  localparam int unsigned MACROS = RING_COLUMNS * N_MODULES;
  localparam int unsigned RELOCK_GAP = 2 * PHASES;
  localparam int unsigned GAP_W = 5;

  // RESET
  logic first_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  assign rst_n = !first_r;

  // TIMER
  // The timer runs from the reset on, from any crossing, and a relock needs two crossings of
  // wrong strobes, so relock boundaries are at least two crossings apart.
  logic [PHASE_W-1:0] phase_r;
  crossing_t crossing_r;
  logic [GAP_W-1:0] since_relock_r;
  logic relock;
  logic [PHASE_W-1:0] phase;
  crossing_t crossing;

  assign relock = rst_n && i_relock && phase_r != '0 && 32'(since_relock_r) >= RELOCK_GAP;
  assign phase = relock ? '0 : phase_r;
  assign crossing = relock ? crossing_r + 1'b1 : crossing_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      phase_r <= '0;
      crossing_r <= i_first_crossing;
      since_relock_r <= '0;
    end else begin
      phase_r <= phase == PHASE_W'(PHASES - 1) ? '0 : phase + 1'b1;
      crossing_r <= phase == PHASE_W'(PHASES - 1) ? crossing + 1'b1 : crossing;
      since_relock_r <= relock ? '0 : since_relock_r + GAP_W'(since_relock_r != '1);
    end
  end

  // DESIGN
  logic copy_start;

  assign copy_start = rst_n && i_copy_request && phase == '0;

  vae_evb_ring #(
      .N_MODULES(N_MODULES)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_run         (1'b1),
      .i_phase       (phase),
      .i_crossing    (crossing),
      .i_flush       (relock),
      .i_start_count (i_start_count),
      .i_row         (i_row),
      .i_row_bx      (i_row_bx),
      .i_copy_start  (copy_start),
      .i_copy        (i_copy),
      .i_mod_cfg     (i_mod_cfg),
      .o_result_valid(),
      .o_result_copy (),
      .o_result_cut  (),
      .o_event_bx    (),
      .o_bx_bad      (),
      .o_result      (),
      .o_ring_corr   (),
      .o_ring_uncorr (),
      .o_bx_mismatch (),
      .o_relock_cut  (),
      .o_seu         ()
  );

  // CUT MARK
  // A relock boundary F after sub-row 0, 1 or 2 of a row write is followed in cycle F + 4 by the
  // mark in word 11 of that row.
  logic open_r;
  crossing_t open_arrival_r;
  logic mark_due_r;
  logic [2:0] mark_step_r;
  crossing_t mark_crossing_r;
  logic cut_write;
  logic mark_write;
  logic row_write;
  crossing_t arrival;

  assign arrival = crossing - 1'b1;
  assign row_write = rst_n && phase < PHASE_W'(RING_SUBROWS)
      && (crossing != '0 || i_start_count != '0);
  assign cut_write = relock && open_r;
  assign mark_write = mark_due_r && mark_step_r == 3'd4;

  always_ff @(posedge i_clk) begin
    open_r <= row_write && phase < PHASE_W'(RING_SUBROWS - 1);
    open_arrival_r <= arrival;
    if (!rst_n) begin
      mark_due_r <= 1'b0;
      mark_step_r <= '0;
    end else if (cut_write) begin
      mark_due_r <= 1'b1;
      mark_step_r <= 3'd1;
      mark_crossing_r <= open_arrival_r;
    end else if (mark_due_r) begin
      mark_due_r  <= !mark_write;
      mark_step_r <= mark_step_r + 1'b1;
    end
  end

  // LATEST COPY
  // A copy that starts while an earlier one still reads can only follow a relock boundary,
  // which has cut the earlier one, so the latest copy owns every read.
  logic active_r;
  logic [3:0] step_r;
  crossing_t x_r;
  logic [N_MODULES-1:0][DELAY_W-1:0] delay_r;
  logic before_r;
  logic cut_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      active_r <= 1'b0;
      step_r <= '0;
      cut_r <= 1'b0;
    end else if (copy_start) begin
      active_r <= 1'b1;
      step_r <= 4'd1;
      x_r <= i_copy.x;
      for (int m = 0; m < N_MODULES; m++) delay_r[m] <= i_mod_cfg[m].delay;
      before_r <= i_copy.before_start;
      cut_r <= cut_write && !i_copy.before_start;
    end else if (active_r) begin
      active_r <= step_r != 4'(T_RESULT);
      step_r   <= step_r + 1'b1;
      if (relock && step_r <= 4'(T_BX_READ) && !before_r) cut_r <= 1'b1;
    end
  end

  // EXPECTED PORT ACTIVITY
  logic reads;
  logic row_read;
  logic event_read;
  logic [1:0] sub;

  assign reads = rst_n && active_r && !before_r && !cut_r && !relock;
  assign row_read = reads && step_r >= 4'(T_RING_READ) && step_r < 4'(T_BX_READ);
  assign event_read = reads && step_r == 4'(T_BX_READ);
  assign sub = 2'(step_r - 4'(T_RING_READ));

  // PROPERTIES
  for (genvar j = 0; j < MACROS; j++) begin : g_macro
    localparam int unsigned MODULE = j / RING_COLUMNS;

    logic ce;
    logic we;
    logic [RING_ADDR_W-1:0] addr;
    logic [WORD_W-1:0] wdata;
    crossing_t row_crossing;

    assign ce = u_dut.g_macro[j].u_ram.i_ce;
    assign we = u_dut.g_macro[j].u_ram.i_we;
    assign addr = u_dut.g_macro[j].u_ram.i_addr;
    assign wdata = u_dut.g_macro[j].u_ram.i_wdata[WORD_W-1:0];
    assign row_crossing = x_r - 1'b1 - CROSS_W'(delay_r[MODULE]);

    always_comb begin
      if (rst_n) begin
        assert (!(row_write && (row_read || event_read)));
        assert (!(mark_write && (row_write || row_read || event_read)));
        if (row_write) begin
          assert (ce && we && 32'(addr) == 4 * (32'(arrival) % RING_ROWS) + 32'(phase));
        end else if (mark_write && j % RING_COLUMNS == 2) begin
          assert (ce && we && 32'(addr) == 4 * (32'(mark_crossing_r) % RING_ROWS) + 3
              && wdata == {mark_crossing_r[15:9], 1'b1, 24'd0});
        end else if (row_read) begin
          assert (ce && !we && 32'(addr) == 4 * (32'(row_crossing) % RING_ROWS) + 32'(sub));
        end else if (event_read && j == 2) begin
          assert (ce && !we && 32'(addr) == 4 * (32'(x_r) % RING_ROWS) + 3);
        end else begin
          assert (!ce);
        end
      end
    end
  end

endmodule
