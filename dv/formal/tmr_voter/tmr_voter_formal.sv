// Proof harness for the majority voter and the triplicated register.
module tmr_voter_formal (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [3:0] i_value,
    input logic [3:0] i_mask,
    input logic [1:0] i_index,
    input logic       i_load,
    input logic [3:0] i_d
);

  localparam int unsigned WIDTH = 4;
  localparam logic [WIDTH-1:0] RESET_VALUE = 4'h9;

  // VOTER
  logic [WIDTH-1:0] copy_a;
  logic [WIDTH-1:0] copy_b;
  logic [WIDTH-1:0] copy_c;
  logic [WIDTH-1:0] vote;
  logic             vote_mismatch;

  assign copy_a = i_index == 2'd0 ? i_value ^ i_mask : i_value;
  assign copy_b = i_index == 2'd1 ? i_value ^ i_mask : i_value;
  assign copy_c = i_index == 2'd2 ? i_value ^ i_mask : i_value;

  vae_tmr_vote #(
      .WIDTH(WIDTH)
  ) u_vote (
      .i_copy_a  (copy_a),
      .i_copy_b  (copy_b),
      .i_copy_c  (copy_c),
      .o_q       (vote),
      .o_mismatch(vote_mismatch)
  );

  always_comb begin
    assume (i_index != 2'd3);
    assert (vote == i_value);
    assert (vote_mismatch == (i_mask != '0));
  end

  // REGISTER
  logic [WIDTH-1:0] q;
  logic             q_mismatch;
  logic [WIDTH-1:0] expected_q;  // reference register
  logic             started = 1'b0;

  vae_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_reg (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_load),
      .i_d       (i_d),
      .o_q       (q),
      .o_mismatch(q_mismatch)
  );

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    if (!i_rst_n) expected_q <= RESET_VALUE;
    else if (i_load) expected_q <= i_d;
  end

  always_comb begin
    if (!started) assume (!i_rst_n);
    if (started) begin
      assert (q == expected_q);
      assert (!q_mismatch);
    end
  end

endmodule
