// Upset injection into the copies of a triplicated register.
module tb_tmr;

  localparam int unsigned WIDTH = 8;
  localparam logic [WIDTH-1:0] RESET_VALUE = 8'hA5;
  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic load = 1'b0;
  logic [WIDTH-1:0] data = '0;
  logic [WIDTH-1:0] q;
  logic mismatch;

  logic [WIDTH-1:0] expected_q;  // reference register
  logic upset = 1'b0;  // high from a flip at the falling edge to the next falling edge
  logic [WIDTH-1:0] q_before_flip;
  int unsigned upsets = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  vae_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_load    (load),
      .i_d       (data),
      .o_q       (q),
      .o_mismatch(mismatch)
  );

  // REFERENCE
  always_ff @(posedge clk) begin
    if (!rst_n) expected_q <= RESET_VALUE;
    else if (load) expected_q <= data;
  end

  // STIMULUS
  always @(posedge clk) begin
    load <= ($urandom % 2) == 0;
    data <= WIDTH'($urandom);
  end

  // UPSETS
  // One copy per cycle at most, with any set of its bits flipped.
  always @(negedge clk) begin
    upset <= 1'b0;
    if (rst_n && ($urandom % 3) == 0) begin
      automatic int unsigned copy = $urandom % 3;
      automatic logic [WIDTH-1:0] flip = WIDTH'($urandom);
      if (flip == '0) flip = WIDTH'(1) << ($urandom % WIDTH);
      q_before_flip = q;
      dut.copy_r[copy] = dut.copy_r[copy] ^ flip;
      upset <= 1'b1;
      upsets++;
      #1;
      if (q !== q_before_flip) begin
        errors++;
        $display("ERROR %0t: vote moved from %h to %h after an upset", $time, q_before_flip, q);
      end
    end
  end

  // CHECKS
  a_vote :
  assert property (@(posedge clk) disable iff (!rst_n) q == expected_q)
  else errors++;
  a_flag :
  assert property (@(posedge clk) disable iff (!rst_n) mismatch == upset)
  else errors++;
  a_repaired :
  assert property (@(posedge clk) disable iff (!rst_n)
      upset |=> upset || (dut.copy_r[0] == dut.copy_r[1] && dut.copy_r[1] == dut.copy_r[2]))
  else errors++;
  a_flag_clears :
  assert property (@(posedge clk) disable iff (!rst_n) upset |=> upset || !mismatch)
  else errors++;

  initial begin
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    if (q !== RESET_VALUE || mismatch) begin
      errors++;
      $display("ERROR: reset value %h mismatch %b", q, mismatch);
    end

    repeat (CYCLES) @(posedge clk);

    // reset in mid-run
    #1 rst_n = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    if (q !== RESET_VALUE || mismatch) begin
      errors++;
      $display("ERROR: second reset value %h mismatch %b", q, mismatch);
    end
    repeat (CYCLES) @(posedge clk);

    $display("cycles %0d, upsets %0d, errors %0d", 2 * CYCLES, upsets, errors);
    if (errors == 0 && upsets > CYCLES / 2) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
