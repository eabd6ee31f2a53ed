// Reset check of the synthesized event buffer netlist from an unknown start state.
module vae_gate_evb_reset_tb
  import vae_gate_ram_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned EVENTS    = 32
);

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned SHOW_LIMIT = 10;
  localparam int unsigned MACROS = 3 * N_MODULES + 2;  // ring and store

  // CLOCK AND DUT SIGNALS
  logic                       clk;
  logic                       rst_n;
  logic                       bx_strobe;
  logic                       bcr;
  logic                       l1a;
  logic [N_MODULES-1:0]       mod_valid;
  logic [N_MODULES-1:0][63:0] mod_data;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [11:0]                paddr;
  logic [31:0]                pwdata;
  logic [31:0]                prdata;
  logic                       pready;
  logic                       pslverr;
  logic [31:0]                ro_data;
  logic                       ro_valid;
  logic                       ro_last;
  logic                       ro_ready;
  logic                       busy;
  logic                       irq;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT
  vae_evb_top #(
      .N_MODULES(N_MODULES),
      .EVENTS   (EVENTS)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_bx_strobe(bx_strobe),
      .i_bcr      (bcr),
      .i_l1a      (l1a),
      .i_mod_valid(mod_valid),
      .i_mod_data (mod_data),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .o_prdata   (prdata),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .o_ro_data  (ro_data),
      .o_ro_valid (ro_valid),
      .o_ro_last  (ro_last),
      .i_ro_ready (ro_ready),
      .o_busy     (busy),
      .o_irq      (irq)
  );

  // SETTINGS
  int unsigned reset_cycles;
  int unsigned check_cycles;
  int seed;
  bit random_inputs;

  // RESULTS
  int unsigned failures;
  int unsigned unknown_prdata;

  function automatic logic [31:0] draw();
    return $random(seed);
  endfunction

  // INPUTS
  // In the random run every input is random while i_rst_n is low. After
  // that the strobe, BCR, L1A, valid and APB select stay low, so no packet
  // can start, and the data buses and i_ro_ready keep changing.
  task automatic drive(bit in_reset);
    bx_strobe = 1'b0;
    bcr       = 1'b0;
    l1a       = 1'b0;
    mod_valid = '0;
    mod_data  = '0;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = '0;
    pwdata    = '0;
    ro_ready  = 1'b1;
    if (!random_inputs) return;
    for (int m = 0; m < int'(N_MODULES); m++) mod_data[m] = {draw(), draw()};
    paddr    = draw();
    pwdata   = draw();
    pwrite   = draw();
    ro_ready = draw();
    if (in_reset) begin
      bx_strobe = draw();
      bcr       = draw();
      l1a       = draw();
      mod_valid = draw();
      psel      = draw();
      penable   = draw();
    end
  endtask

  function automatic void fail(string text);
    failures++;
    if (failures <= SHOW_LIMIT) $display("MISMATCH %s", text);
  endfunction

  // CHECKS
  // The stream must stay empty after reset because no L1A is ever sent.
  function automatic void check(int unsigned cycle);
    string where;
    where = $sformatf("cycle %0d (i_rst_n %0b)", cycle, rst_n);
    if (rst_n === 1'b0) begin
      if (ro_valid !== 1'b0) fail($sformatf("%s: o_ro_valid %b", where, ro_valid));
      if (ro_last !== 1'b0) fail($sformatf("%s: o_ro_last %b", where, ro_last));
      if (busy !== 1'b0) fail($sformatf("%s: o_busy %b", where, busy));
      if (irq !== 1'b0) fail($sformatf("%s: o_irq %b", where, irq));
      if (pready !== 1'b0) fail($sformatf("%s: o_pready %b", where, pready));
      if (ro_data !== '0) fail($sformatf("%s: o_ro_data %h", where, ro_data));
      return;
    end
    if (ro_valid !== 1'b0) fail($sformatf("%s: o_ro_valid %b", where, ro_valid));
    if (^ro_last === 1'bx) fail($sformatf("%s: o_ro_last %b", where, ro_last));
    if (^busy === 1'bx) fail($sformatf("%s: o_busy %b", where, busy));
    if (^irq === 1'bx) fail($sformatf("%s: o_irq %b", where, irq));
    if (^pready === 1'bx) fail($sformatf("%s: o_pready %b", where, pready));
    if (^pslverr === 1'bx) fail($sformatf("%s: o_pslverr %b", where, pslverr));
    if (ro_data !== '0) fail($sformatf("%s: o_ro_data %h", where, ro_data));
    if (cycle == reset_cycles && pready !== 1'b0)
      fail($sformatf("%s: o_pready %b in the first cycle after reset", where, pready));
    if (^prdata === 1'bx) unknown_prdata++;
  endfunction

  // MAIN SEQUENCE
  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 4;
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = 200;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_inputs = $test$plusargs("random");
    if (random_inputs) $display("NOTE random inputs, seed %0d", seed);
    else $display("NOTE held inputs");
    $display("NOTE %0d reset cycles, %0d cycles checked after reset", reset_cycles, check_cycles);

    // Cycle 0 is the first cycle with i_rst_n low and ends at the first reset edge.
    rst_n = 1'b0;
    drive(1'b1);
    for (int unsigned cycle = 1; cycle < reset_cycles + check_cycles; cycle++) begin
      @(posedge clk);
      #1;
      rst_n = cycle >= reset_cycles;
      drive(!rst_n);

      // The macro pins must be known from the first edge after the reset.
      if (cycle == reset_cycles) ram_armed = 1'b1;
      @(negedge clk);
      check(cycle);
    end

    if (ram_instances != MACROS) fail($sformatf("%0d RAM macro models in the netlist, expected %0d", ram_instances, MACROS));
    if (ram_unknown_edges != 0)
      fail($sformatf("%0d macro edges after reset with an unknown enable, write enable or address, first %s",
                     ram_unknown_edges, ram_first_unknown));
    if (unknown_prdata != 0)
      $display("NOTE o_prdata has unknown bits in %0d of %0d cycles after reset", unknown_prdata, check_cycles);
    if (failures == 0) $display("PASS: %0d cycles after reset checked, %0d macros", check_cycles, ram_instances);
    else $display("FAIL: %0d mismatches", failures);
    $finish;
  end

endmodule
