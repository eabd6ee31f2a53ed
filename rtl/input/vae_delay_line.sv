// Frame slots and BX check of one module.
module vae_delay_line
  import vae_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_run,
    input  logic                           i_boundary,
    input  logic [ SLOT_W-1:0]             i_slot,
    input  bx_t                            i_bx,
    input  logic                           i_flush,
    input  logic                           i_store,
    input  bx_t                            i_frame_bx,
    input  logic [  CELLS-1:0][CODE_W-1:0] i_frame_codes,
    input  logic                           i_decide,
    input  logic [DELAY_W-1:0]             i_delay,
    input  logic                           i_disabled,
    input  logic [COUNT_W-1:0]             i_mismatch_count,
    output logic [  CELLS-1:0][CODE_W-1:0] o_read_codes,
    output logic                           o_read_masked,
    output logic                           o_masked,
    output logic                           o_misaligned,
    output logic                           o_bx_mismatch,
    output logic                           o_seu
);

  localparam logic [COUNT_W-1:0] MISMATCH_MAX = '1;

  line_state_t state_r;
  line_state_t state_nxt;
  logic state_mismatch;

  logic write;
  logic [SLOT_W-1:0] write_slot;
  logic [SLOT_W-1:0] read_slot;
  logic read_valid;
  logic mismatch;
  logic [COUNT_W-1:0] mismatch_inc;
  logic [COUNT_W-1:0] mismatch_limit;

  bx_t [DELAY_SLOTS-1:0] slot_bx_r;
  logic [DELAY_SLOTS-1:0][CELLS-1:0][CODE_W-1:0] slot_codes_r;

  // SLOT SELECT
  assign write = i_store && i_run;
  assign write_slot = i_slot;
  assign read_slot = i_slot - SLOT_W'(1'b1) - i_delay;

  // READ AND BX CHECK
  // A flush in the cycle of a read wins over the slot being read.
  assign read_valid = state_r.valid[read_slot] && !i_flush;
  assign mismatch = read_valid && slot_bx_r[read_slot] != i_bx;
  assign o_read_codes = slot_codes_r[read_slot];
  assign o_read_masked = !read_valid || mismatch || i_disabled;

  assign mismatch_inc = state_r.mismatches == MISMATCH_MAX ? MISMATCH_MAX
      : state_r.mismatches + 1'b1;
  assign mismatch_limit = i_mismatch_count == '0 ? COUNT_W'(1) : i_mismatch_count;

  // CONTROL STATE
  always_comb begin
    state_nxt = state_r;
    state_nxt.bx_mismatch = 1'b0;

    if (i_flush) state_nxt.valid = '0;
    if (i_boundary) state_nxt.valid[write_slot] = 1'b0;
    if (write) state_nxt.valid[write_slot] = 1'b1;

    if (i_decide) begin
      state_nxt.masked = o_read_masked;
      state_nxt.bx_mismatch = mismatch;
      if (mismatch) begin
        state_nxt.mismatches = mismatch_inc;
        if (mismatch_inc >= mismatch_limit) state_nxt.misaligned = 1'b1;
      end else begin
        state_nxt.mismatches = '0;
        if (read_valid) state_nxt.misaligned = 1'b0;
      end
    end
  end

  vae_tmr_reg #(
      .WIDTH($bits(line_state_t))
  ) u_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (state_nxt),
      .o_q       (state_r),
      .o_mismatch(state_mismatch)
  );

  // SLOTS
  always_ff @(posedge i_clk) begin
    for (int unsigned slot = 0; slot < DELAY_SLOTS; slot++) begin
      if (write && write_slot == SLOT_W'(slot)) begin
        slot_bx_r[slot] <= i_frame_bx;
        slot_codes_r[slot] <= i_frame_codes;
      end
    end
  end

  // OUTPUTS
  assign o_masked = state_r.masked;
  assign o_misaligned = state_r.misaligned;
  assign o_bx_mismatch = state_r.bx_mismatch;
  assign o_seu = state_mismatch;

  // ASSERTIONS
  a_delay_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide |-> i_delay <= DELAY_W'(DELAY_MAX));
  a_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_decide |-> read_slot != write_slot);
  a_own_slot_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_boundary && !write |=> !state_r.valid[$past(
      write_slot
  )]);
  a_mismatch_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bx_mismatch |-> o_masked);
  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush && !write |=> state_r.valid == '0);

endmodule
