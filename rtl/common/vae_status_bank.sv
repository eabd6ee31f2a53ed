// Sticky status bits with write-one-to-clear, a triplicated enable and the interrupt line.
module vae_status_bank #(
    parameter int unsigned STATUS_W = 32,
    parameter logic [STATUS_W-1:0] STATUS_MASK = '1  // bits that exist
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [STATUS_W-1:0] i_set,
    input  logic [STATUS_W-1:0] i_w1c,
    input  logic                i_enable_write,
    input  logic [STATUS_W-1:0] i_enable_data,
    output logic [STATUS_W-1:0] o_status,
    output logic [STATUS_W-1:0] o_enable,
    output logic                o_irq,
    output logic                o_mismatch
);

  localparam int unsigned STORED_W = $countones(STATUS_MASK);

  logic [STORED_W-1:0] stored_nxt;
  logic [STORED_W-1:0] stored_r;
  logic [STATUS_W-1:0] enable_r;
  logic [2:0] mismatch;

  // STATUS
  // Only the bits of the mask are stored, so that no flop is spent on bits that do not exist. A set
  // wins over a clear of the same bit in the same cycle.
  always_comb begin
    int unsigned position;
    position   = 0;
    stored_nxt = '0;
    o_status   = '0;
    for (int status_bit = 0; status_bit < STATUS_W; status_bit++) begin
      if (STATUS_MASK[status_bit]) begin
        o_status[status_bit] = stored_r[position];
        stored_nxt[position] = (stored_r[position] && !i_w1c[status_bit]) || i_set[status_bit];
        position++;
      end
    end
  end

  vae_tmr_reg #(
      .WIDTH(STORED_W)
  ) u_status (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (stored_nxt),
      .o_q       (stored_r),
      .o_mismatch(mismatch[0])
  );

  // ENABLE AND LINE
  vae_tmr_reg #(
      .WIDTH(STATUS_W)
  ) u_enable (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_enable_write),
      .i_d       (i_enable_data & STATUS_MASK),
      .o_q       (enable_r),
      .o_mismatch(mismatch[1])
  );

  vae_tmr_reg #(
      .WIDTH(1)
  ) u_irq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (|(o_status & enable_r)),
      .o_q       (o_irq),
      .o_mismatch(mismatch[2])
  );

  assign o_enable   = enable_r;
  assign o_mismatch = |mismatch;

  // ASSERTIONS
  // verilog_format: off
  a_irq_delay: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || o_irq == $past(|(o_status & enable_r)));
  a_irq_reset: assert property (@(posedge i_clk)
      !i_rst_n || $past(i_rst_n) || !o_irq);
  // verilog_format: on
  a_enable_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (enable_r & ~STATUS_MASK) == '0);

  for (genvar status_bit = 0; status_bit < STATUS_W; status_bit++) begin : g_check
    if (STATUS_MASK[status_bit]) begin : g_defined
      a_set_wins :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_set[status_bit] |=> o_status[status_bit]);
      a_w1c :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_w1c[status_bit] && !i_set[status_bit] |=> !o_status[status_bit]);
    end
  end

endmodule
