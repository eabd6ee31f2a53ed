// Test sequences of tb_cfg, included inside the testbench module.

// RESET VALUES
task automatic test_reset_values();
  logic [31:0] status_want;
  $display("reset values");
  read_expect(12'h004, {24'd0, 4'(N_LANES), 4'(N_MODULES)});
  read_expect(12'h008, '0);
  read_expect(12'h00C, '0);
  read_expect(12'h010, '0);

  locked <= N_MODULES'($urandom);
  masked <= N_MODULES'($urandom);
  misaligned <= N_MODULES'($urandom);
  irq_status <= $urandom;
  for (int i = 0; i < GLOB_COUNTERS; i++) glob_counters[i] <= 16'($urandom);
  for (int m = 0; m < N_MODULES; m++)
    for (int i = 0; i < MOD_COUNTERS; i++) mod_counters[m][i] <= 16'($urandom);
  @(posedge clk);
  status_want = '0;
  for (int m = 0; m < N_MODULES; m++) begin
    status_want[m]   = locked[m];
    status_want[4+m] = masked[m];
    status_want[8+m] = misaligned[m];
  end
  read_expect(12'h014, status_want);
  read_expect(12'h018, irq_status & irq_bits());
  read_expect(12'h01C, '0);
  read_expect(12'h020, '0);
  read_expect(12'h040, 32'd8);
  read_expect(12'h044, 32'd0);
  read_expect(12'h048, 32'h333);
  read_expect(12'h060, 32'd8);
  read_expect(12'h064, 32'd0);
  read_expect(12'h068, 32'h333);
  read_expect(12'h06C, 32'd8);
  for (int i = 0; i < GLOB_COUNTERS; i++) read_expect(12'(12'h080 + 4 * i), 32'(glob_counters[i]));

  for (int m = 0; m < N_MODULES; m++) begin
    read_expect(page(m, 'h00), mode_reset(m));
    read_expect(page(m, 'h04), quota_reset());
    for (int w = 0; w < 12; w++) read_expect(page(m, 'h40 + 4 * w), 32'h8080_8080);
    read_expect(page(m, 'h80), mode_reset(m));
    read_expect(page(m, 'h84), quota_reset());
    read_expect(page(m, 'h88), mode_reset(m) & 32'hF3);
    for (int w = 0; w < 12; w++) read_expect(page(m, 'hC0 + 4 * w), 32'h8080_8080);
    read_expect(page(m, 'hF0), 32'(mod_counters[m][CTR_SEU]));
    read_expect(page(m, 'hF4), 32'(mod_counters[m][CTR_CRC]));
    read_expect(page(m, 'hF8), 32'(mod_counters[m][CTR_TRUNC]));
    read_expect(page(m, 'hFC), 32'(mod_counters[m][CTR_BX_MISMATCH]));
    read_expect(page(m, 'h8C), 32'(mod_counters[m][CTR_LOCK_LOSS]));
  end

  for (int w = 0; w < WORDS; w++) begin
    read_expect(12'(12'h400 + 4 * w), '0);
    read_expect(12'(12'h800 + 4 * w), '0);
  end
  check_eq(irq_enable, '0, "o_irq_enable after reset");
  check_eq(bank, 1'b0, "o_bank after reset");
endtask

// ACCESS TYPES
task automatic test_access_types();
  $display("access types");
  write_ok(12'h040, '1);
  read_expect(12'h040, 32'h1F);
  write_ok(12'h044, '1);
  read_expect(12'h044, 32'hF);
  write_ok(12'h048, '1);
  read_expect(12'h048, 32'hFFF);
  read_expect(12'h060, 32'd8);
  read_expect(12'h064, 32'd0);
  read_expect(12'h068, 32'h333);
  write_ok(12'h040, 32'd8);
  write_ok(12'h044, 32'd0);
  write_ok(12'h048, 32'h333);

  for (int m = 0; m < N_MODULES; m++) begin
    write_ok(page(m, 'h00), '1);
    read_expect(page(m, 'h00), 32'h070F_FFF3);
    write_ok(page(m, 'h04), '1);
    read_expect(page(m, 'h04), 32'hF77);
    write_ok(page(m, 'h5C), 32'h1234_5678);
    read_expect(page(m, 'h5C), 32'h1234_5678);
    read_expect(page(m, 'h80), mode_reset(m));
    read_expect(page(m, 'h84), quota_reset());
    read_expect(page(m, 'hDC), 32'h8080_8080);
    write_ok(page(m, 'h00), mode_reset(m));
    write_ok(page(m, 'h04), quota_reset());
    write_ok(page(m, 'h5C), 32'h8080_8080);
  end

  write_ok(12'h01C, '1);
  read_expect(12'h01C, irq_bits());
  check_eq(irq_enable, irq_bits(), "o_irq_enable");
  write_ok(12'h01C, 32'h5);
  read_expect(12'h01C, 32'h5);
  check_eq(irq_enable, 32'h5, "o_irq_enable");

  // read-only registers
  write_err(12'h000, '0);
  read_expect(12'h000, 32'h5641_4501);
  write_err(12'h004, '0);
  write_err(12'h010, '1);
  read_expect(12'h010, '0);
  write_err(12'h014, '1);
  write_err(12'h020, '1);
  read_expect(12'h020, '0);
  write_err(12'h060, 32'd12);
  read_expect(12'h060, 32'd8);
  write_err(12'h064, 32'd5);
  write_err(12'h068, 32'd5);
  write_err(12'h06C, 32'd12);
  read_expect(12'h06C, 32'd8);
  write_err(12'h080, '0);
  write_err(12'h0A0, '0);
  write_err(page(0, 'h80), '0);
  read_expect(page(0, 'h80), mode_reset(0));
  write_err(page(0, 'h84), '0);
  write_err(page(0, 'h88), '0);
  write_err(page(0, 'hC0), '0);
  read_expect(page(0, 'hC0), 32'h8080_8080);
  write_err(page(0, 'hE0), '0);
  write_err(page(0, 'h8C), '0);
  write_err(page(0, 'hF0), '0);
  write_err(12'h800, 32'hDEAD_BEEF);
  read_expect(12'h800, '0);
  read_expect(12'h400, '0);

  // commands
  clear_pulses   = 0;
  realign_pulses = 0;
  write_ok(12'h008, 32'h100);
  check_eq(32'(clear_pulses), 1, "o_clear pulses");
  check_eq(32'(realign_pulses), 0, "o_realign pulses");
  for (int m = 0; m < N_MODULES; m++) begin
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h008;
    pwdata = 32'(1 << m);
    @(posedge clk);
    check_eq(realign, '0, "o_realign in the setup phase");
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check_eq(64'(realign), 64'(1 << m), "o_realign in the access phase");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    @(posedge clk);
    check_eq(realign, '0, "o_realign after the access");
  end
  read_expect(12'h008, '0);

  w1c_seen = '0;
  write_ok(12'h018, '1);
  idle(1);
  check_eq(w1c_seen, irq_bits(), "o_irq_w1c");
  check_eq(irq_w1c, '0, "o_irq_w1c after the write");

  write_ok(12'h00C, 32'h0);
  read_expect(12'h010, '0);
  read_expect(12'h00C, '0);
endtask

// PSLVERR CASES
task automatic test_errors();
  logic [11:0] unmapped[$] = '{
      12'h024,
      12'h03C,
      12'h04C,
      12'h05C,
      12'h070,
      12'h07C,
      12'h0A4,
      12'h0FC,
      12'hC00,
      12'hFFC,
      12'hE00
  };
  logic [11:0] page_unmapped[$] = '{12'h08, 12'h3C, 12'h70, 12'h7C, 12'h90, 12'hBC};
  $display("error responses");
  foreach (unmapped[i]) begin
    read_err(unmapped[i]);
    write_err(unmapped[i], '1);
  end
  for (int m = 0; m < N_MODULES; m++) begin
    foreach (page_unmapped[i]) begin
      read_err(page(m, page_unmapped[i]));
      write_err(page(m, page_unmapped[i]), '1);
    end
  end
  for (int m = N_MODULES; m < 3; m++) begin
    read_err(page(m, 'h00));
    write_err(page(m, 'h00), 32'h3);
    write_err(page(m, 'h40), '1);
    read_err(page(m, 'hF0));
  end
  read_err(12'(12'h400 + 4 * WORDS));
  write_err(12'(12'h400 + 4 * WORDS), '1);
  read_err(12'h7FC);
  write_err(12'h7FC, '1);
  read_err(12'(12'h800 + 4 * WORDS));
  read_err(12'hBFC);
  for (int w = WORDS - 2; w < WORDS; w++) read_expect(12'(12'h400 + 4 * w), '0);

  // bits 1:0 of the address are ignored
  read_expect(12'h003, 32'h5641_4501);
  read_expect(12'h042, 32'd8);
endtask

// SWAP LEAD, PENDING AND BUSY
task automatic swap_and_poll(input logic [1:0] cmd, input int latency_new, output crossing_t x,
                             output logic [PHASE_W-1:0] setup_phase);
  crossing_t k;
  logic [PHASE_W-1:0] p;
  logic [31:0] status;
  write_ok(12'h00C, 32'(cmd));
  k = last_setup_crossing;
  p = last_setup_phase;
  setup_phase = p;
  x = (p <= 5) ? k + 1'b1 : k + 2'd2;
  // poll SWAP_STATUS until the swap is over
  do begin
    apb(1'b0, 12'h010, '0);
    status = last_rdata;
    check_eq(status[0], last_setup_crossing < x, $sformatf(
             "pending at crossing %0d phase %0d, X = %0d", last_setup_crossing, last_setup_phase, x
             ));
    check_eq(status[1],
             last_setup_crossing >= x && last_setup_crossing < x + crossing_t'(latency_new),
             $sformatf(
             "busy at crossing %0d phase %0d, X = %0d", last_setup_crossing, last_setup_phase, x));
  end while (last_setup_crossing < x + crossing_t'(latency_new) + 1);
endtask

task automatic test_swap_lead();
  crossing_t x;
  int changes;
  logic old_bank;
  logic [PHASE_W-1:0] setup_phase;
  $display("swap lead, pending and busy");
  for (int p = 0; p < PHASES; p++) begin
    write_ok(page(0, 'h00), mode_reset(0) | 32'((p + 1) << 8));
    wait_phase((p + PHASES - 1) % PHASES);
    changes  = bank_changes;
    old_bank = bank;
    swap_and_poll(2'b11, 8, x, setup_phase);
    check_eq(64'(setup_phase), 64'(p), "SWAP_CMD set up in the wanted phase");
    check_eq(32'(bank_changes), 32'(changes + 1), "one bank change per swap");
    check_eq(bank_change_crossing, x, $sformatf("bank switch crossing for phase %0d", p));
    check_eq(cfg_change_crossing, x, $sformatf("settings switch crossing for phase %0d", p));
    check_eq(mod_cfg[0].threshold, 8'(p + 1), "input-active threshold");
    check_eq(bank, !old_bank, "bank flipped");
    read_expect(page(0, 'h80), mode_reset(0) | 32'((p + 1) << 8));
    read_expect(12'h010, {29'd0, bank, 2'b00});
  end

  // a command while pending or busy is refused and ignored
  write_ok(12'h00C, 32'h1);
  write_err(12'h00C, 32'h2);
  write_err(12'h00C, 32'h0);
  x = last_setup_phase <= 5 ? last_setup_crossing + 1'b1 : last_setup_crossing + 2'd2;
  while (crossing != x + 1'b1) @(posedge clk);
  write_err(12'h00C, 32'h2);
  read_expect(12'h010, {29'd0, bank, 2'b10});
  while (crossing != x + 8) @(posedge clk);
  write_ok(12'h00C, 32'h0);
  read_expect(12'h010, {29'd0, bank, 2'b00});
  write_ok(page(0, 'h00), mode_reset(0));
  write_ok(12'h00C, 32'h1);
  wait_idle();
endtask

task automatic wait_idle();
  do apb(1'b0, 12'h010, '0); while (last_rdata[1:0] != 2'b00);
endtask

// REFUSALS
task automatic all_disabled_but_zero(input logic [31:0] mode0, input logic [31:0] quota0);
  write_ok(page(0, 'h00), mode0);
  write_ok(page(0, 'h04), quota0);
  for (int m = 1; m < N_MODULES; m++) write_ok(page(m, 'h00), 32'h0);
endtask

task automatic expect_refusal(input int code);
  int refused;
  logic old_bank;
  logic [31:0] active_mode;
  apb(1'b0, page(0, 'h80), '0);
  active_mode = last_rdata;
  refused = refused_pulses;
  old_bank = bank;
  write_ok(12'h00C, 32'h3);
  idle(2 * PHASES + 4);
  check_eq(32'(refused_pulses), 32'(refused + 1), $sformatf("refusal pulse for code %0d", code));
  read_expect(12'h010, {24'd0, 4'(code), 1'b1, old_bank, 2'b00});
  read_expect(page(0, 'h80), active_mode);
  read_expect(12'h060, 32'd8);
  check_eq(bank, old_bank, "bank kept after a refusal");
endtask

task automatic test_refusals();
  $display("refusals");
  // 1: lanes
  write_ok(page(0, 'h00), 32'h3);
  write_ok(page(0, 'h04), 32'h177);
  for (int m = 1; m < N_MODULES; m++) write_ok(page(m, 'h00), m == 1 ? 32'h41 : 32'h0);
  expect_refusal(1);
  // 2: guarantee below 2, with a bad delay too, so the order decides
  all_disabled_but_zero(32'h0700_0003, 32'h111);
  expect_refusal(2);
  // 3: guarantee above cap
  all_disabled_but_zero(32'h3, 32'h123);
  expect_refusal(3);
  // 4: quantum 0
  all_disabled_but_zero(32'h3, 32'h022);
  expect_refusal(4);
  // 5: N out of range
  all_disabled_but_zero(32'h02, 32'h122);
  expect_refusal(5);
  if (N_LANES >= 7) begin
    all_disabled_but_zero(32'hD2, 32'h122);
    expect_refusal(5);
  end
  // 6: delay
  all_disabled_but_zero(32'h0700_0001, 32'h122);
  expect_refusal(6);
  // 7: latency
  all_disabled_but_zero(32'h1, 32'h122);
  write_ok(12'h040, 32'd5);
  expect_refusal(7);
  write_ok(12'h040, 32'd17);
  expect_refusal(7);
  write_ok(12'h040, 32'd8);

  // a valid swap clears the refused flag and keeps the reason
  for (int m = 0; m < N_MODULES; m++) begin
    write_ok(page(m, 'h00), mode_reset(m));
    write_ok(page(m, 'h04), quota_reset());
  end
  write_ok(12'h00C, 32'h1);
  wait_idle();
  read_expect(12'h010, {24'd0, 4'd7, 1'b0, bank, 2'b00});
endtask

// STALLS
task automatic test_stalls();
  crossing_t x;
  int refused;
  logic [31:0] data;
  logic shadow;
  $display("write stalls");

  // settings write while pending: the check must see the old shadow values
  refused = refused_pulses;
  wait_phase(8);
  write_ok(12'h00C, 32'h1);
  x = last_setup_crossing + 1'b1;
  write_ok(page(0, 'h00), 32'h0700_0001);
  check(last_done_crossing == x && last_done_phase <= 1, $sformatf(
        "settings write done at %0d/%0d, X = %0d", last_done_crossing, last_done_phase, x));
  check_eq(32'(refused_pulses), 32'(refused), "swap accepted with the old shadow values");
  write_ok(page(0, 'h00), mode_reset(0));
  check_eq(last_waits, 0, "settings write while busy");
  wait_idle();

  // reads and other writes go on while a swap is pending
  wait_phase(8);
  write_ok(12'h00C, 32'h1);
  apb(1'b0, 12'h014, '0);
  check_eq(last_waits, 0, "read while pending");
  write_ok(12'h01C, 32'h0);
  check_eq(last_waits, 0, "IRQ_ENABLE write while pending");
  write_ok(12'h008, 32'h0);
  check_eq(last_waits, 0, "CTRL write while pending");
  check(last_done_crossing == last_setup_crossing && last_done_phase < 8, "still pending");
  wait_idle();

  // bank write after a bank swap written in phase 6
  wait_phase(5);
  write_ok(12'h00C, 32'h2);
  check_eq(64'(last_setup_phase), 64'd6, "SWAP_CMD set up in phase 6");
  x = last_setup_crossing + 2'd2;
  data = $urandom;
  write_ok(12'h404, data);
  check(last_done_crossing == x + 2'd2 && last_done_phase == 0, $sformatf(
        "bank write done at %0d/%0d, X = %0d", last_done_crossing, last_done_phase, x));
  shadow = !bank;
  check_eq(bank_word(shadow, 1), codeword(data), "shadow word after a stalled write");
  read_expect(12'h404, data);
  wait_idle();

  // a bank write during crossing X + 1 also waits for X + 2
  write_ok(12'h00C, 32'h2);
  x = last_setup_phase <= 5 ? last_setup_crossing + 1'b1 : last_setup_crossing + 2'd2;
  while (!(crossing == x + 1'b1 && phase == 4'd3)) @(posedge clk);
  write_ok(12'h408, 32'h1234_5678);
  check(last_done_crossing == x + 2'd2 && last_done_phase == 0, $sformatf(
        "bank write done at %0d/%0d, X = %0d", last_done_crossing, last_done_phase, x));
  write_ok(12'h408, 32'h1234_5679);
  check_eq(last_waits, 0, "bank write after X + 2");
  wait_idle();
endtask

// OUTPUT-SIDE SWITCH
task automatic test_latency_switch();
  crossing_t x;
  int changes;
  int latencies[2] = '{6, 16};
  logic [PHASE_W-1:0] setup_phase;
  $display("latency switch");
  foreach (latencies[i]) begin
    write_ok(12'h040, 32'(latencies[i]));
    write_ok(page(0, 'h00), i == 0 ? 32'h32 : mode_reset(0));
    changes = out_changes;
    swap_and_poll(2'b01, latencies[i], x, setup_phase);
    check_eq(64'(glob.latency), 64'(latencies[i]), "input-active latency");
    check_eq(32'(out_changes), 32'(changes + 1), "one output-side change");
    check_eq(out_change_crossing, x + crossing_t'(latencies[i] - 1), "output-side switch crossing");
    check_eq(64'(out_latency), 64'(latencies[i]), "output-active latency");
    read_expect(12'h06C, 32'(latencies[i]));
    read_expect(page(0, 'h88), i == 0 ? 32'h32 : (mode_reset(0) & 32'hF3));
    check_eq(out_cfg[0].mode, i == 0 ? 2'd2 : mode_reset(0) [1:0], "output-active mode");
  end
  write_ok(12'h040, 32'd8);
  write_ok(12'h00C, 32'h1);
  wait_idle();
endtask

// WEIGHTS
logic [1:0][WORDS-1:0][31:0] bank_data;

task automatic fill_shadow();
  logic shadow;
  shadow = !bank;
  for (int w = 0; w < WORDS; w++) begin
    bank_data[shadow][w] = $urandom;
    write_ok(12'(12'h400 + 4 * w), bank_data[shadow][w]);
  end
endtask

task automatic check_decoded(input int b);
  for (int n = 0; n < CONV_WEIGHTS; n++) begin
    check_eq(conv_wt[b].weight[n/9][n%9], 6'(bank_data[b][144+n/5] >> (6 * (n % 5))), $sformatf(
             "bank %0d conv weight %0d", b, n));
  end
  for (int f = 0; f < 4; f++) begin
    check_eq(conv_wt[b].bias[f], 16'(bank_data[b][152+f/2] >> (16 * (f % 2))), $sformatf(
             "bank %0d conv bias %0d", b, f));
  end
  check_eq(conv_wt[b].shift, 4'(bank_data[b][162]), "conv shift");
  for (int o = 0; o < 16; o++) begin
    check_eq(dense_bias[b].bias[o], 16'(bank_data[b][154+o/2] >> (16 * (o % 2))), $sformatf(
             "bank %0d dense bias %0d", b, o));
  end
  check_eq(dense_bias[b].shift, 4'(bank_data[b][162] >> 4), "dense shift");
endtask

task automatic request_slices();
  // back-to-back requests, each checked two cycles later
  int req_bank[6] = '{0, 0, 1, 1, 0, 1};
  int req_slice[6] = '{0, 1, 2, 0, 2, 1};
  logic [1535:0] slice_string;
  for (int i = 0; i < 8; i++) begin
    @(negedge clk);
    dense_req = i < 6;
    dense_req_bank = req_bank[i%6][0];
    dense_req_slice = 2'(req_slice[i%6]);
    @(posedge clk);
    if (i >= 2) begin
      for (int w = 0; w < 48; w++)
      slice_string[32*w+:32] = bank_data[req_bank[i-2]][48*req_slice[i-2]+w];
      check(dense_slice == slice_string, $sformatf(
            "slice %0d of bank %0d", req_slice[i-2], req_bank[i-2]));
    end
  end
endtask

// one request in the next cycle, then idle
task automatic dense_request(input int b, input int slice);
  @(negedge clk);
  dense_req = 1'b1;
  dense_req_bank = b[0];
  dense_req_slice = 2'(slice);
  @(posedge clk);
  @(negedge clk);
  dense_req = 1'b0;
endtask

task automatic flip(input int b, input int w, input logic [38:0] mask);
  @(negedge clk);
  set_bank_word(b, w, bank_word(b, w) ^ mask);
endtask

task automatic test_weights();
  logic [1535:0] slice_string;
  $display("weight banks and decoders");
  fill_shadow();
  for (int w = 0; w < WORDS; w++) read_expect(12'(12'h400 + 4 * w), bank_data[!bank][w]);
  write_ok(12'h00C, 32'h2);
  wait_idle();
  fill_shadow();
  for (int w = 0; w < WORDS; w++) begin
    read_expect(12'(12'h800 + 4 * w), bank_data[bank][w]);
    read_expect(12'(12'h400 + 4 * w), bank_data[!bank][w]);
  end
  idle(2);
  check_decoded(0);
  check_decoded(1);
  check_eq(conv_err, '0, "conv error flags");
  check_eq(dense_bias_err, '0, "dense bias error flags");

  // slice port: each request answered exactly two cycles later
  request_slices();
  @(negedge clk);
  dense_req = 1'b1;
  dense_req_bank = 1'b0;
  dense_req_slice = 2'd0;
  @(negedge clk);
  dense_req_bank  = 1'b1;
  dense_req_slice = 2'd2;
  @(negedge clk);
  dense_req_bank  = 1'b0;
  dense_req_slice = 2'd1;
  @(posedge clk);
  for (int w = 0; w < 48; w++) slice_string[32*w+:32] = bank_data[1][96+w];
  check(dense_slice !== slice_string, "slice shows one cycle after its request");
  @(negedge clk);
  dense_req = 1'b0;
  @(posedge clk);
  check(dense_slice === slice_string, "slice two cycles after its request");
  check_eq(dense_slice_err, '0, "clean slice flags");

  // single and double errors in a slice
  write_ok(12'h018, 32'h4);
  flip(1, 96 + 3, 39'h1 << 7);
  flip(1, 96 + 20, (39'h1 << 2) | (39'h1 << 35));
  flip(1, 96 + 10, (39'h1 << 4) | (39'h1 << 5));
  dense_request(1, 2);
  idle(2);
  check_eq(dense_slice_err, 2'b11, "slice with single and double errors");
  check_eq(dense_slice[(3*32+7)/6], slice_string[6*((3*32+7)/6)+:6], "corrected weight");
  idle(1);
  read_expect(12'h020, {16'd0, 8'(96 + 10), 6'd0, 1'b1, 1'b1});
  @(negedge clk);
  for (int w = 0; w < 48; w++) begin
    set_bank_word(1, 96 + w, codeword(bank_data[1][96+w]));
  end

  // conv and bias words, each bank within two cycles
  flip(0, 150, 39'h1 << 13);
  idle(2);
  check_eq(conv_err[0], 2'b10, "conv single error");
  check_eq(dense_bias_err[0], 2'b00, "no bias error");
  check_decoded(0);
  flip(0, 158, 39'h3 << 30);
  idle(2);
  check_eq(dense_bias_err[0], 2'b01, "bias double error");
  flip(1, 162, 39'h3 << 36);
  idle(2);
  check_eq(conv_err[1], 2'b01, "shift word double error in conv flags");
  check_eq(dense_bias_err[1], 2'b01, "shift word double error in bias flags");

  // the first double error is kept until IRQ_STATUS.WERR is cleared
  dense_request(0, 0);
  idle(3);
  read_expect(12'h020, {16'd0, 8'(96 + 10), 6'd0, 1'b1, 1'b1});
  write_ok(12'h018, 32'h4);
  read_expect(12'h020, '0);
  dense_request(0, 0);
  idle(3);
  read_expect(12'h020, {16'd0, 8'd158, 6'd0, 1'b0, 1'b1});
  write_ok(12'h018, 32'h4);
  @(negedge clk);
  set_bank_word(0, 150, codeword(bank_data[0][150]));
  set_bank_word(0, 158, codeword(bank_data[0][158]));
  set_bank_word(1, 162, codeword(bank_data[1][162]));
  idle(2);
  check_eq({conv_err, dense_bias_err}, '0, "flags after repair");
endtask

// SCRUBBER
task automatic test_scrubber();
  int fixes;
  int passes;
  int dbes;
  longint start;
  logic [38:0] good;
  $display("scrubber");
  fixes  = fix_pulses;
  passes = pass_pulses;
  idle(2 * PASS_CYCLES);
  check(pass_pulses - passes == 2, $sformatf("%0d passes in two pass times", pass_pulses - passes));
  check_eq(32'(fix_pulses), 32'(fixes), "no writeback on clean banks");

  for (int i = 0; i < 4; i++) begin
    int b = i % 2;
    int w = $urandom_range(0, WORDS - 1);
    int bit_index = $urandom_range(0, 38);
    good  = bank_word(b, w);
    fixes = fix_pulses;
    flip(b, w, 39'h1 << bit_index);
    start = cycle;
    while (bank_word(b, w) !== good && cycle - start <= PASS_CYCLES + 4) @(posedge clk);
    check(cycle - start <= PASS_CYCLES + 4, $sformatf(
          "bank %0d word %0d bit %0d repaired after %0d cycles", b, w, bit_index, cycle - start));
    idle(4);
    check_eq(32'(fix_pulses), 32'(fixes + 1), "one writeback per repair");
  end

  write_ok(12'h018, 32'h4);
  good  = bank_word(1, 7);
  dbes  = dbe_pulses;
  fixes = fix_pulses;
  flip(1, 7, 39'h3);
  idle(PASS_CYCLES);
  check_eq(32'(dbe_pulses), 32'(dbes + 1), "scrubber double-error pulse");
  check_eq(32'(fix_pulses), 32'(fixes), "no writeback of a double error");
  check_eq(bank_word(1, 7), good ^ 39'h3, "double error left in place");
  read_expect(12'h020, {16'd0, 8'd7, 6'd0, 1'b1, 1'b1});
  @(negedge clk);
  set_bank_word(1, 7, good);
  write_ok(12'h018, 32'h4);
endtask

// SCRUB WRITEBACK AGAINST APB WRITES
task automatic test_scrub_vs_apb();
  longint fix_cycle;
  logic shadow;
  logic [31:0] data;
  int w;
  $display("scrub writeback against APB writes");
  shadow = !bank;
  w = 40;
  flip(shadow, w, 39'h1 << 9);
  while (!scrub_fix) @(posedge clk);
  fix_cycle = cycle;
  for (int offset = -6; offset <= 3; offset++) begin
    longint target = fix_cycle + PASS_CYCLES * (offset + 7) + offset;
    while (cycle < target - 30) @(posedge clk);
    @(negedge clk);
    set_bank_word(shadow, w, bank_word(shadow, w) ^ 39'h20);
    while (cycle < target - 2) @(posedge clk);
    data = $urandom;
    write_ok(12'(12'h400 + 4 * w), data);
    check_eq(last_done_cycle, target, "APB write timing");
    idle(8);
    check_eq(bank_word(shadow, w), codeword(data), $sformatf(
             "APB data kept for a write %0d cycles from the last writeback slot", offset));
  end
endtask

// RESET IN MID-TRAFFIC
task automatic test_reset_mid();
  $display("reset during a stalled write");
  write_ok(12'h040, 32'd12);
  write_ok(12'h00C, 32'h3);
  @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b1;
  paddr = 12'h404;
  pwdata = 32'h55;
  @(negedge clk);
  penable = 1'b1;
  @(posedge clk);
  check(!pready, "shadow-bank write stalls while pending");
  @(negedge clk);
  rst_n = 1'b0;
  timer_start = 1'b0;
  repeat (3) begin
    @(posedge clk);
    check(!pready, "PREADY low during reset");
  end
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  rst_n = 1'b1;
  @(posedge clk);
  read_expect(12'h010, '0);
  read_expect(12'h040, 32'd8);
  read_expect(12'h060, 32'd8);
  read_expect(12'h404, '0);
  read_expect(12'h804, '0);
  check_eq(bank, 1'b0, "bank after reset");
  for (int b = 0; b < 2; b++)
    for (int w = 0; w < WORDS; w++)
      check_eq(bank_word(b, w), '0, "weight word after reset");
  write_ok(12'h00C, 32'h1);
  read_expect(12'h010, 32'h1);
endtask

// ACCESS IN THE FIRST RESET CYCLE
// The outputs keep their values until the first reset edge, so an access phase in the first
// reset cycle completes. Its write is lost to the reset and its read data is from before.
task automatic first_reset_access(input logic write, input logic [11:0] addr,
                                  input logic [31:0] data, input logic [31:0] want);
  @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  pwdata = data;
  @(negedge clk);
  penable = 1'b1;
  rst_n = 1'b0;
  @(posedge clk);
  check(pready, $sformatf("PREADY for 0x%03h in the first reset cycle", addr));
  check(!pslverr, $sformatf("PSLVERR for 0x%03h in the first reset cycle", addr));
  if (!write) check_eq(prdata, want, $sformatf("read of 0x%03h in the first reset cycle", addr));

  // PSEL and PENABLE are held high, which must not bring PREADY back during reset.
  repeat (3) begin
    @(posedge clk);
    check(!pready, "PREADY after the first reset edge");
  end
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  @(posedge clk);
  check(!pready, "PREADY while in reset");
endtask

task automatic test_reset_access();
  logic [31:0] data;
  $display("access in the first reset cycle");
  timer_start = 1'b1;
  wait_idle();
  write_ok(12'h040, 32'd12);
  first_reset_access(1'b0, 12'h040, '0, 32'd12);
  release_with_read(12'h040, 32'd8);

  data = $urandom;
  write_ok(12'h408, data);
  read_expect(12'h408, data);
  write_ok(12'h040, 32'd12);
  first_reset_access(1'b1, 12'h040, 32'd10, '0);
  release_with_read(12'h040, 32'd8);
  first_reset_access(1'b1, 12'h40C, 32'h1234_5678, '0);
  release_with_read(12'h40C, '0);
  read_expect(12'h408, '0);
  for (int b = 0; b < 2; b++)
    for (int w = 0; w < WORDS; w++)
      check_eq(bank_word(b, w), '0, "weight word after a write in the first reset cycle");
endtask

// SWAPS WHILE THE TIMER IS STOPPED
// Every cycle of a stopped timer is a boundary for the swap rules. The expected offsets below are
// counted from the access cycle a of SWAP_CMD with that rule.
task automatic reset_stopped();
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  rst_n = 1'b0;
  timer_start = 1'b0;
  strobe_cycle = -1;
  idle(3);
  @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
endtask

task automatic apb_at(input longint n, input logic write, input logic [11:0] addr,
                      input logic [31:0] data);
  while (cycle < n - 1) @(posedge clk);
  apb(write, addr, data);
  check_eq(last_setup_cycle, n, $sformatf("setup cycle of the access to 0x%03h", addr));
endtask

task automatic check_status(input longint a, input longint x, input longint idle_from,
                            input logic bank_new);
  logic pending;
  logic busy;
  pending = last_setup_cycle > a && last_setup_cycle < x;
  busy = last_setup_cycle >= x && last_setup_cycle < idle_from;
  check_eq(last_rdata, {29'd0, last_setup_cycle >= x ? bank_new : 1'b0, busy, pending}, $sformatf(
           "SWAP_STATUS set up at a + %0d", last_setup_cycle - a));
endtask

typedef enum int {
  FOLLOW_STATUS,
  FOLLOW_SETTINGS,
  FOLLOW_BANK
} follow_e;

// One settings and bank swap to L = 6 from a stopped timer. The first strobe is on the pin
// strobe_delay cycles after a (0 for none). SWAP_CMD is followed by a shadow write or a status read
// set up in a + 2 + gap, then by status reads until the swap is over.
task automatic stopped_swap(input int strobe_delay, input follow_e follow, input int gap);
  // strobe delay: X, first cycle without a bank-write hold, output switch, idle
  int offsets[6][4] = '{
      '{3, 5, 8, 9},
      '{11, 29, 56, 65},
      '{3, 21, 48, 57},
      '{3, 13, 40, 49},
      '{3, 5, 32, 41},
      '{3, 5, 24, 33}
  };
  longint a;
  longint x;
  longint hold_end;
  longint out_switch;
  longint idle_from;
  longint n;
  logic [31:0] preset;
  logic [31:0] data;
  int refused;
  int bank_count;
  int cfg_count;
  int out_count;
  string what;

  what = $sformatf("strobe a + %0d, follow %s, gap %0d", strobe_delay, follow.name(), gap);
  reset_stopped();
  write_ok(12'h040, 32'd6);
  write_ok(page(0, 'h00), mode_reset(0) | 32'h5A00);
  preset = $urandom;
  write_ok(12'h404, preset);
  refused = refused_pulses;
  bank_count = bank_changes;
  cfg_count = cfg_changes;
  out_count = out_changes;

  a = cycle + 3;
  x = a + offsets[strobe_delay][0];
  hold_end = a + offsets[strobe_delay][1];
  out_switch = a + offsets[strobe_delay][2];
  idle_from = a + offsets[strobe_delay][3];
  if (strobe_delay > 0) strobe_cycle = a + strobe_delay;
  apb_at(a - 1, 1'b1, 12'h00C, 32'h3);
  check(!last_err && last_done_cycle == a, $sformatf("SWAP_CMD access cycle, %s", what));

  case (follow)
    FOLLOW_STATUS: begin
      apb_at(a + 2 + gap, 1'b0, 12'h010, '0);
      check_status(a, x, idle_from, 1'b1);
    end
    FOLLOW_SETTINGS: begin
      // seen by the check, this value would refuse the swap (reason 6)
      apb_at(a + 2 + gap, 1'b1, page(0, 'h00), 32'h0700_0001);
      check_eq(last_done_cycle - a, x + 1 - a, $sformatf("settings write done, %s", what));
    end
    FOLLOW_BANK: begin
      data = $urandom;
      apb_at(a + 2 + gap, 1'b1, 12'h408, data);
      n = a + 3 + gap > hold_end ? a + 3 + gap : hold_end;
      check_eq(last_done_cycle - a, n - a, $sformatf("shadow-bank write done, %s", what));
      check_eq(bank_word(0, 2), codeword(data), $sformatf("written to bank 0, %s", what));
    end
    default: ;
  endcase
  check(!last_err, $sformatf("no PSLVERR, %s", what));

  do begin
    apb(1'b0, 12'h010, '0);
    check_status(a, x, idle_from, 1'b1);
  end while (last_setup_cycle <= idle_from);

  check_eq(32'(refused_pulses), 32'(refused), $sformatf("no refusal, %s", what));
  check_eq(32'(bank_changes), 32'(bank_count + 1), $sformatf("one bank change, %s", what));
  check_eq(32'(cfg_changes), 32'(cfg_count + 1), $sformatf("one settings change, %s", what));
  check_eq(32'(out_changes), 32'(out_count + 1), $sformatf("one output change, %s", what));
  check_eq(bank_change_cycle - a, x - a, $sformatf("bank switch cycle, %s", what));
  check_eq(cfg_change_cycle - a, x - a, $sformatf("settings switch cycle, %s", what));
  check_eq(out_change_cycle - a, out_switch - a, $sformatf("output switch cycle, %s", what));
  read_expect(12'h060, 32'd6);
  read_expect(12'h06C, 32'd6);
  read_expect(page(0, 'h80), mode_reset(0) | 32'h5A00);
  read_expect(12'h804, preset);
endtask

task automatic test_swap_stopped();
  $display("swap while the timer is stopped");
  for (int gap = 0; gap < 3; gap++) stopped_swap(0, FOLLOW_STATUS, gap);
  stopped_swap(0, FOLLOW_SETTINGS, 0);
  write_ok(12'h40C, 32'hCAFE_0003);
  check_eq(last_waits, 0, "shadow-bank write after the swap");
  read_expect(12'h40C, 32'hCAFE_0003);
  stopped_swap(0, FOLLOW_BANK, 0);
endtask

task automatic test_first_strobe();
  $display("first strobe after a swap written while stopped");
  for (int delay = 1; delay <= 5; delay++) begin
    stopped_swap(delay, FOLLOW_STATUS, 0);
    stopped_swap(delay, FOLLOW_SETTINGS, 0);
    stopped_swap(delay, FOLLOW_BANK, 0);
  end
endtask

// Bank-only swap, busy for the active L = 8, and shadow-bank writes held until a + 5.
task automatic test_bank_hold_stopped();
  longint a;
  logic [31:0] preset;
  logic [31:0] data;
  $display("bank-write hold while the timer is stopped");
  for (int gap = 0; gap < 3; gap++) begin
    reset_stopped();
    preset = $urandom;
    write_ok(12'h410, preset);
    a = cycle + 3;
    apb_at(a - 1, 1'b1, 12'h00C, 32'h2);
    data = $urandom;
    apb_at(a + 2 + gap, 1'b1, 12'h414, data);
    check_eq(last_done_cycle - a, 5, $sformatf("first bank write set up at a + %0d", 2 + gap));
    check_eq(bank_word(0, 5), codeword(data), "first write lands in bank 0");
    write_ok(12'h418, data ^ 32'hFFFF);
    check_eq(last_waits, 0, "second shadow-bank write");
    check_eq(bank_word(0, 6), codeword(data ^ 32'hFFFF), "second write lands in bank 0");
    read_expect(12'h810, preset);
    do begin
      apb(1'b0, 12'h010, '0);
      check_status(a, a + 3, a + 11, 1'b1);
    end while (last_setup_cycle <= a + 11);
  end

  // a shadow read set up before X returns the word of its setup cycle
  reset_stopped();
  preset = $urandom;
  write_ok(12'h410, preset);
  a = cycle + 3;
  apb_at(a - 1, 1'b1, 12'h00C, 32'h2);
  apb_at(a + 2, 1'b0, 12'h410, '0);
  check_eq(last_done_cycle - a, 3, "shadow read across the switch completes in X");
  check_eq(last_rdata, preset, "shadow read set up before X");
  read_expect(12'h410, '0);
  read_expect(12'h810, preset);
endtask

// SWAP STATUS IN X
// Swaps written with the timer stopped, so X = a + 3. A refused swap is followed by an accepted
// one, and one register is read with its setup phase in X - 1, X or X + 1 of each.
function automatic logic [31:0] swap_status(input bit pending, input bit busy, input bit bank_now,
                                            input bit refused, input int reason);
  return {24'd0, 4'(reason), refused, bank_now, busy, pending};
endfunction

function automatic string offset_name(input int offset);
  if (offset == 0) return "";
  return $sformatf(" %s %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
endfunction

task automatic refused_then_accepted(input logic [11:0] addr, input int offset);
  longint a;
  longint x;
  int refused;
  logic [31:0] want;
  string what;

  // latency 5 fails check 7
  reset_stopped();
  write_ok(12'h040, 32'd5);
  refused = refused_pulses;
  a = cycle + 3;
  x = a + 3;
  apb_at(a - 1, 1'b1, 12'h00C, 32'h3);
  apb_at(x + offset, 1'b0, addr, '0);
  what = $sformatf("read of 0x%03h set up in X%s of a refused swap", addr, offset_name(offset));
  if (addr == 12'h010) want = offset < 0 ? swap_status(1, 0, 0, 0, 0) : swap_status(0, 0, 0, 1, 7);
  else want = 32'd8;
  check_eq(last_rdata, want, what);
  check(!last_err, $sformatf("PSLVERR of the %s", what));
  check_eq(32'(refused_pulses), 32'(refused + 1), "one refusal pulse");
  check_eq(refused_cycle - a, x - a, "refusal pulse in X");
  check_eq(bank, 1'b0, "bank kept after the refusal");

  // latency 10 passes the checks
  write_ok(12'h040, 32'd10);
  refused = refused_pulses;
  a = cycle + 3;
  x = a + 3;
  apb_at(a - 1, 1'b1, 12'h00C, 32'h3);
  apb_at(x + offset, 1'b0, addr, '0);
  what = $sformatf("read of 0x%03h set up in X%s of an accepted swap", addr, offset_name(offset));
  if (addr == 12'h010) want = offset < 0 ? swap_status(1, 0, 0, 1, 7) : swap_status(0, 1, 1, 0, 7);
  else want = offset < 0 ? 32'd8 : 32'd10;
  check_eq(last_rdata, want, what);
  check(!last_err, $sformatf("PSLVERR of the %s", what));
  check_eq(32'(refused_pulses), 32'(refused), "no refusal pulse");
  check_eq(bank_change_cycle - a, x - a, "bank switch in X");
endtask

task automatic test_status_in_x();
  $display("swap status in X");
  for (int offset = -1; offset <= 1; offset++) refused_then_accepted(12'h010, offset);
  for (int offset = -1; offset <= 0; offset++) refused_then_accepted(12'h060, offset);
endtask

// ACCESS HELD OVER A RESET
// The requester holds an access phase into the first cycles with i_rst_n high. Either a
// shadow-bank write, stalled by a bank swap until a + 5, is cut by a reset from a + 4, or a read
// or write is set up in the last reset cycle.
typedef enum int {
  HELD_STALLED_WRITE,
  HELD_READ,
  HELD_WRITE
} held_e;

task automatic negedge_in(input longint n);
  do @(negedge clk); while (cycle < n);
  check_eq(cycle, n, "stimulus cycle");
endtask

task automatic reset_held(input held_e kind, input int reset_cycles);
  longint a;
  longint first_reset;
  string what;

  what = $sformatf("%s over a %0d-cycle reset", kind.name(), reset_cycles);
  reset_stopped();
  a = cycle + 3;
  if (kind == HELD_STALLED_WRITE) begin
    apb_at(a - 1, 1'b1, 12'h00C, 32'h2);
    first_reset = a + 4;
    negedge_in(a + 2);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h404;
    pwdata = 32'h55;
    negedge_in(a + 3);
    penable = 1'b1;
    @(posedge clk);
    check(!pready, $sformatf("PREADY of the stalled write, %s", what));
  end else begin
    first_reset = a;
  end

  negedge_in(first_reset);
  rst_n = 1'b0;
  timer_start = 1'b0;
  for (int n = 0; n < reset_cycles; n++) begin
    if (n > 0) negedge_in(first_reset + n);
    if (kind != HELD_STALLED_WRITE && n == reset_cycles - 1) begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = kind == HELD_WRITE;
      paddr = kind == HELD_WRITE ? 12'h01C : 12'h000;
      pwdata = '1;
    end
    @(posedge clk);
    if (n > 0 || kind == HELD_STALLED_WRITE)
      check(!pready, $sformatf("PREADY in reset cycle %0d, %s", n, what));
  end

  negedge_in(first_reset + reset_cycles);
  rst_n = 1'b1;
  penable = 1'b1;
  @(posedge clk);
  check(!pready, $sformatf("PREADY in the first cycle after reset, %s", what));
  @(posedge clk);
  check(pready, $sformatf("PREADY in the second cycle after reset, %s", what));
  check(pslverr, $sformatf("PSLVERR in the second cycle after reset, %s", what));
  check_eq(prdata, '0, $sformatf("PRDATA in the second cycle after reset, %s", what));
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;

  check_eq(irq_enable, '0, $sformatf("o_irq_enable after the %s", what));
  read_expect(12'h01C, '0);
  read_expect(12'h010, '0);
  read_expect(12'h404, '0);
  for (int b = 0; b < 2; b++)
    for (int w = 0; w < WORDS; w++)
      check_eq(bank_word(b, w), '0, $sformatf("weight word after the %s", what));
  read_expect(12'h000, 32'h5641_4501);
endtask

task automatic test_reset_held();
  $display("access held over a reset");
  for (int cycles = 1; cycles <= 2; cycles++) begin
    reset_held(HELD_STALLED_WRITE, cycles);
    reset_held(HELD_READ, cycles);
    reset_held(HELD_WRITE, cycles);
  end
endtask
