// Apply request held to the first boundary after a minimum lead.
module vae_apply_control #(
    parameter int unsigned LEAD = 3  // cycles from the apply strobe to the earliest load
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_boundary,
    input  logic i_apply,
    output logic o_load,
    output logic o_pending,
    output logic o_stall,     // shadow writes wait while an apply is pending
    output logic o_mismatch
);

  localparam int unsigned LEAD_W = LEAD > 2 ? $clog2(LEAD) : 1;

  // The cycle of the apply strobe is the first of the lead, so the count starts one short.
  localparam logic [LEAD_W-1:0] LEAD_START = LEAD_W'(LEAD - 1);

  typedef struct packed {
    logic pending;
    logic [LEAD_W-1:0] lead;  // cycles left before a boundary may take the apply
  } apply_t;

  apply_t apply_r;
  apply_t apply_nxt;
  logic   load;

  // APPLY STATE
  assign load = apply_r.pending && apply_r.lead == '0 && i_boundary;

  always_comb begin
    apply_nxt = apply_r;
    if (apply_r.pending && apply_r.lead != '0) apply_nxt.lead = apply_r.lead - 1'b1;
    if (load) apply_nxt.pending = 1'b0;
    if (i_apply) begin
      apply_nxt.pending = 1'b1;
      apply_nxt.lead = LEAD_START;
    end
  end

  vae_tmr_reg #(
      .WIDTH($bits(apply_t))
  ) u_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (apply_nxt),
      .o_q       (apply_r),
      .o_mismatch(o_mismatch)
  );

  // OUTPUTS
  assign o_load = load;
  assign o_pending = apply_r.pending && !load;
  assign o_stall = apply_r.pending;

  // ASSERTIONS
  a_load_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> i_boundary);
  a_apply_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apply |-> !o_pending);

  if (LEAD > 1) begin : g_lead_check
    a_lead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apply |=> !load [* LEAD - 1]);
  end

endmodule
