// Test sequences of tb_evb_cfg, included inside the testbench module.

// Releases the reset with a read set up in the first cycle with i_rst_n high.
task automatic release_with_read(input logic [11:0] addr, input logic [31:0] want);
  @(negedge clk);
  rst_n = 1'b1;
  apb_now(1'b0, addr, '0);
  check(last_waits == 0, "read set up in the first cycle after reset stalled");
  check(!last_err, "read set up in the first cycle after reset gave PSLVERR");
  check_eq(last_rdata, want, "read set up in the first cycle after reset");
endtask

// RESET VALUES
task automatic test_reset_values();
  $display("reset values");
  release_with_read(12'h000, 32'h5641_4502);
  read_expect(12'h004, 32'(N_MODULES) | (32'(EVENTS) << 8));
  read_expect(12'h008, '0);
  read_expect(12'h00C, '0);
  read_expect(12'h010, '0);
  read_expect(12'h014, '0);
  read_expect(12'h018, '0);
  read_expect(12'h01C, '0);
  read_expect(12'h020, '0);
  read_expect(12'h040, 32'd100);
  read_expect(12'h044, '0);
  read_expect(12'h048, 32'h33);
  read_expect(12'h04C, 32'(EVENTS));
  read_expect(12'h060, 32'd100);
  read_expect(12'h064, '0);
  read_expect(12'h068, 32'h33);
  read_expect(12'h06C, 32'(EVENTS));
  for (int i = 0; i < GLOBAL_COUNTERS; i++) read_expect(12'(12'h080 + 4 * i), '0);
  for (int m = 0; m < N_MODULES; m++) begin
    read_expect(page(m, 'h00), 32'd2);
    read_expect(page(m, 'h80), 32'd2);
    for (int w = 0; w < THRESHOLD_WORDS; w++) begin
      read_expect(page(m, 'h40 + 4 * w), '0);
      read_expect(page(m, 'hC0 + 4 * w), '0);
    end
    for (int i = 0; i < MODULE_COUNTERS; i++) read_expect(page(m, 'hF0 + 4 * i), '0);
  end
  check_eq(irq, 1'b0, "o_irq after reset");
endtask

// ADDRESS MAP
// Every word address is read, and written with random data where a write changes nothing.
task automatic test_address_map();
  int unmapped = 0;
  $display("address map");
  for (int a = 0; a < 4096; a += 4) begin
    logic [31:0] value;
    int access_class;
    access_class = model_map(12'(a), value);
    read_any(12'(a | $urandom_range(3)));
    if (access_class == 0) unmapped++;
    check_eq(last_err, access_class == 0, $sformatf("PSLVERR of a read of 0x%03h", a));
    if (access_class == 1 || access_class == 0) begin
      apb(1'b1, 12'(a), $urandom);
      check_eq(last_err, 1'b1, $sformatf("PSLVERR of a write to 0x%03h", a));
    end
  end
  // 27 words of the global page and 30 of each module page are mapped
  check_eq(unmapped, 1024 - 27 - 30 * N_MODULES, "unmapped word addresses");
endtask

// WRITE AND READ BACK
task automatic test_writes();
  logic [31:0] data;
  $display("writes");
  for (int round = 0; round < 4; round++) begin
    data = $urandom;
    write_ok(12'h040, 32'($urandom_range(500, 8)) | (data & 32'hFFFF_FE00));
    write_ok(12'h044, data);
    write_ok(12'h048, data);
    write_ok(12'h04C, 32'($urandom_range(EVENTS)) | (data & 32'hFFFF_FFC0));
    for (int m = 0; m < N_MODULES; m++) begin
      data = $urandom;
      write_ok(page(m, 'h00), {data[31:7], 3'($urandom_range(6)), data[3:2], 2'($urandom_range(2))});
      for (int w = 0; w < THRESHOLD_WORDS; w++) write_ok(page(m, 'h40 + 4 * w), $urandom);
    end
    read_any(12'h040);
    read_any(12'h044);
    read_any(12'h048);
    read_any(12'h04C);
    for (int m = 0; m < N_MODULES; m++) begin
      read_any(page(m, 'h00));
      for (int w = 0; w < THRESHOLD_WORDS; w++) read_any(page(m, 'h40 + 4 * w));
    end
  end
  write_ok(12'h048, 32'hFFFF_FF5A);
  read_expect(12'h048, 32'h5A);
  write_ok(page(0, 'h40), 32'hFFFF_FFFF);
  read_expect(page(0, 'h40), 32'h7F7F_7F7F);
  // nothing becomes active without APPLY
  read_expect(12'h060, 32'd100);
  read_expect(page(0, 'hC0), '0);
endtask

// FIELD RANGES
task automatic test_field_errors();
  $display("field errors");
  write_ok(12'h040, 32'd8);
  write_ok(12'h040, 32'd500);
  write_err(12'h040, 32'd7);
  write_err(12'h040, 32'd501);
  write_err(12'h040, 32'd0);
  write_err(12'h040, 32'd511);
  read_expect(12'h040, 32'd500);
  write_ok(12'h040, 32'h0000_FE08);  // bits above the field are ignored
  read_expect(12'h040, 32'd8);
  write_ok(12'h04C, 32'(EVENTS));
  write_ok(12'h04C, 32'd0);
  write_err(12'h04C, 32'(EVENTS + 1));
  write_err(12'h04C, 32'd63);
  read_expect(12'h04C, 32'd0);
  for (int m = 0; m < N_MODULES; m++) begin
    write_ok(page(m, 'h00), 32'h61);
    write_err(page(m, 'h00), 32'h03);
    write_err(page(m, 'h00), 32'h71);
    write_err(page(m, 'h00), 32'h73);
    read_expect(page(m, 'h00), 32'h61);
    write_ok(page(m, 'h00), 32'h00);
    read_expect(page(m, 'h00), 32'h00);
  end
  for (int m = N_MODULES; m < 15; m++) begin
    write_err(page(m, 'h00), 32'h1);
    apb(1'b0, page(m, 'h00), '0);
    check(last_err, $sformatf("read of module page %0d gave no PSLVERR", m));
  end
  write_err(12'h000, '0);
  write_err(12'h010, '0);
  write_err(12'h060, 32'd50);
  write_err(12'h0A8, '0);
  write_err(12'h030, '0);
endtask

// APPLY WITH THE TIMER STOPPED
task automatic test_apply_stopped();
  longint access;
  $display("apply, timer stopped");
  write_ok(12'h044, 32'd5);
  for (int m = 0; m < N_MODULES; m++) write_ok(page(m, 'h00), 32'h31 + 32'h10 * m);

  // a shadow write straight after APPLY completes in a + 4
  write_ok(12'h00C, 32'h1);
  access = last_done_cycle;
  apb_now(1'b1, 12'h044, 32'd9);
  check(!last_err, "stalled write gave PSLVERR");
  check_eq(last_done_cycle, access + 4, "stalled write completion, timer stopped");
  check_eq(active_change_cycle, access + 3, "apply cycle, timer stopped");
  read_expect(12'h064, 32'd5);
  read_expect(12'h044, 32'd9);
  for (int m = 0; m < N_MODULES; m++) read_expect(page(m, 'h80), 32'h31 + 32'h10 * m);

  // APPLY_STATUS and a second APPLY while pending
  write_ok(12'h00C, 32'h1);
  apb_now(1'b0, 12'h010, '0);
  check_eq(last_rdata, 32'h1, "APPLY_STATUS while pending");
  idle(4);
  write_ok(12'h00C, 32'h1);
  access = last_done_cycle;
  apb_now(1'b1, 12'h00C, 32'h1);
  check_eq(last_err, 1'b1, "APPLY while pending");
  check_eq(last_done_cycle, access + 2, "completion of the refused APPLY");
  read_expect(12'h010, '0);
  read_expect(12'h064, 32'd9);

  // APPLY of 0 does nothing, and APPLY of 0 while pending is refused as well
  write_ok(12'h044, 32'd3);
  write_ok(12'h00C, 32'h0);
  read_expect(12'h010, '0);
  read_expect(12'h064, 32'd9);
  write_ok(12'h00C, 32'hFFFF_FFFE);
  read_expect(12'h010, '0);
  write_ok(12'h00C, 32'h1);
  apb_now(1'b1, 12'h00C, 32'h0);
  check_eq(last_err, 1'b1, "APPLY of 0 while pending");
  idle(4);

  // a shadow write with PSLVERR never stalls
  write_ok(12'h00C, 32'h1);
  apb_now(1'b1, 12'h040, 32'd3);
  check_eq(last_err, 1'b1, "out-of-range shadow write while pending");
  check_eq(last_waits, 0, "out-of-range shadow write while pending stalled");
  idle(4);

  // an APPLY whose access cycle is the apply cycle X is taken
  write_ok(12'h00C, 32'h1);
  access = last_done_cycle;
  @(negedge clk);
  apb_now(1'b1, 12'h00C, 32'h1);
  check_eq(last_done_cycle, access + 3, "APPLY in the apply cycle, access cycle");
  check_eq(last_err, 1'b0, "APPLY in the apply cycle");
  read_expect(12'h010, 32'h1);
  idle(4);
  read_expect(12'h010, '0);
endtask

// APPLY WITH THE TIMER RUNNING
// With the access cycle a in phase p, the apply cycle X is the boundary a + 9 - p, or the one
// after it when that is closer than 3 cycles.
task automatic test_apply_running();
  $display("apply, timer running");
  start_cycle = cycle + 2;
  idle(3);
  for (int p = 0; p < PHASES; p++) begin
    longint access;
    longint apply_cycle;
    int latency;
    latency = $urandom_range(500, 8);
    write_ok(12'h040, 32'(latency));
    wait_setup_phase((p + PHASES - 1) % PHASES);
    apb_now(1'b1, 12'h00C, 32'h1);
    access = last_done_cycle;
    apply_cycle = access + (9 - p >= 3 ? 9 - p : 18 - p);
    apb_now(1'b1, page(0, 'h40), $urandom);
    check_eq(last_done_cycle, apply_cycle + 1, $sformatf("stalled write, access in phase %0d", p));
    check_eq(active_change_cycle, apply_cycle, $sformatf("apply cycle, access in phase %0d", p));
    check_eq(glob_cfg.l1_latency, 64'(latency), "active L1_LATENCY after apply");
  end
  // a read set up in X sees the new active values and no apply pending
  write_ok(12'h040, 32'd77);
  wait_setup_phase(0);
  apb_now(1'b1, 12'h00C, 32'h1);
  wait_setup_phase(0);
  apb_now(1'b0, 12'h060, '0);
  check_eq(last_rdata, 32'd77, "active L1_LATENCY read set up in X");
  apb_now(1'b0, 12'h010, '0);
  check_eq(last_rdata, '0, "APPLY_STATUS read after X");
endtask

// RELOCK WITHIN THE LEAD
// A relock boundary at a + k, k < 3, does not count, and the next boundary is a + k + 9.
task automatic test_relock_lead();
  $display("relock within the lead");
  for (int k = 1; k <= 6; k++) begin
    longint access;
    longint want;
    wait_setup_phase(1);  // natural apply boundary a + 7
    relock_cycle = cycle + 1 + k;
    apb_now(1'b1, 12'h00C, 32'h1);
    access = last_done_cycle;
    want = k < 3 ? access + k + 9 : access + k;
    apb_now(1'b1, 12'h044, 32'(k));
    check_eq(active_change_cycle, want, $sformatf("apply cycle, relock at a + %0d", k));
    check_eq(last_done_cycle, want + 1, $sformatf("stalled write, relock at a + %0d", k));
    relock_cycle = -1;
  end
endtask

// FIRST START WITHIN THE LEAD
// The first phase 0 at a + 1 or a + 2 moves X to the boundary of crossing 1.
task automatic test_first_start();
  $display("first start within the lead");
  for (int k = 1; k <= 5; k++) begin
    longint access;
    longint want;
    stop_timer();
    @(negedge clk);
    start_cycle = cycle + 1 + k;
    apb_now(1'b1, 12'h00C, 32'h1);
    access = last_done_cycle;
    want = k < 3 ? access + k + 9 : access + 3;
    apb_now(1'b1, 12'h044, 32'(k));
    check_eq(active_change_cycle, want, $sformatf("apply cycle, timer start at a + %0d", k));
    check_eq(last_done_cycle, want + 1, $sformatf("stalled write, timer start at a + %0d", k));
  end
endtask

// COUNTERS
task automatic test_counters();
  $display("counters");
  event_mode = 1;
  for (int round = 0; round < 3; round++) begin
    idle(200);
    for (int i = 0; i < GLOBAL_COUNTERS; i++) read_any(12'(12'h080 + 4 * i));
    for (int m = 0; m < N_MODULES; m++)
    for (int i = 0; i < MODULE_COUNTERS; i++) read_any(page(m, 'hF0 + 4 * i));
    read_any(12'h014);
    read_any(12'h020);
  end
  events_off();
  write_ok(12'h008, 32'h100);
  for (int i = 0; i < GLOBAL_COUNTERS; i++) read_expect(12'(12'h080 + 4 * i), '0);
  for (int m = 0; m < N_MODULES; m++)
  for (int i = 0; i < MODULE_COUNTERS; i++) read_expect(page(m, 'hF0 + 4 * i), '0);

  // realign pulses, one per module bit
  for (int m = 0; m < N_MODULES; m++) write_ok(12'h008, 32'h1 << m);
  write_ok(12'h008, 32'hFFFF_FEFF);
endtask

task automatic test_saturation();
  $display("saturation");
  event_mode = 2;
  idle(65540);
  for (int i = 0; i < GLOBAL_COUNTERS; i++) read_expect(12'(12'h080 + 4 * i), 32'hFFFF);
  for (int m = 0; m < N_MODULES; m++)
  for (int i = 0; i < MODULE_COUNTERS; i++) read_expect(page(m, 'hF0 + 4 * i), 32'hFFFF);
  // the events of the clear cycle are lost, those of the next cycle count
  write_ok(12'h008, 32'h100);
  apb_now(1'b0, 12'h080, '0);
  check_eq(last_rdata, '0, "L1A count read set up after the clear cycle");
  apb_now(1'b0, 12'h094, '0);
  check_eq(last_rdata, 32'd20, "STORE_CORR count read set up three cycles after the clear");
  events_off();
  idle(2);
  write_ok(12'h008, 32'h100);
endtask

// INTERRUPTS
task automatic test_irq();
  logic [31:0] mask;
  $display("interrupts");
  mask = irq_bits();
  write_ok(12'h01C, 32'hFFFF_FFFF);
  read_expect(12'h01C, mask);
  write_ok(12'h018, 32'hFFFF_FFFF);
  read_expect(12'h018, '0);
  idle(2);
  check_eq(irq, 1'b0, "o_irq with IRQ_STATUS clear");

  // one strobe error: status from s + 1, o_irq from s + 2
  @(negedge clk);
  strobe_err = 1'b1;
  @(negedge clk);
  strobe_err = 1'b0;
  check_eq(irq, 1'b0, "o_irq in the cycle after the event");
  @(negedge clk);
  check_eq(irq, 1'b1, "o_irq two cycles after the event");
  read_expect(12'h018, 32'h1);

  // an event in the W1C access cycle keeps the bit
  @(negedge clk);
  apb_now(1'b1, 12'h018, 32'h1);
  read_expect(12'h018, '0);
  fork
    apb(1'b1, 12'h018, 32'h1);
    begin
      @(negedge clk);
      @(negedge clk);
      strobe_err = 1'b1;
      @(negedge clk);
      strobe_err = 1'b0;
    end
  join
  read_expect(12'h018, 32'h1);
  write_ok(12'h018, 32'h1);
  read_expect(12'h018, '0);

  // every bit sets, enable masks it from o_irq
  event_mode = 1;
  idle(300);
  events_off();
  read_any(12'h018);
  for (int b = 0; b < 32; b++) begin
    write_ok(12'h01C, 32'h1 << b);
    idle(3);
    read_any(12'h01C);
    write_ok(12'h018, 32'h1 << b);
  end
  read_expect(12'h018, '0);
  write_ok(12'h01C, '0);
endtask

// UPSETS
task automatic test_upsets();
  $display("upsets");
  write_ok(12'h008, 32'h100);
  write_ok(12'h018, 32'hFFFF_FFFF);
  for (int target = 0; target < 8; target++) begin
    inject(target, $urandom_range(1023));
    idle(2);
    read_any(12'h09C);
    for (int m = 0; m < N_MODULES; m++) read_any(page(m, 'hF0));
    read_any(12'h018);
  end
  read_expect(12'h09C, 32'd5);
  read_expect(page(0, 'hF0), N_MODULES == 1 ? 32'd3 : 32'd1);
  // an upset while an access is stalled
  write_ok(12'h00C, 32'h1);
  fork
    apb_now(1'b1, 12'h044, 32'd2);
    inject(1, 0);
  join
  read_expect(12'h09C, 32'd6);
  read_any(12'h044);
endtask

// ACCESS HELD OVER A SHORT RESET
// Either a write stalled by APPLY is cut by a reset from the apply cycle a + 3 on, or a read or
// write is set up in the last reset cycle. The requester holds the access phase into the first
// cycles with i_rst_n high.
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
  longint first_reset;
  string what;

  what = $sformatf("%s over a %0d-cycle reset", kind.name(), reset_cycles);
  stop_timer();
  if (kind == HELD_STALLED_WRITE) begin
    write_ok(12'h00C, 32'h1);
    first_reset = last_done_cycle + 3;
    negedge_in(first_reset - 1);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h044;
    pwdata = 32'd12;
  end else begin
    first_reset = cycle + 1;
  end

  negedge_in(first_reset);
  rst_n = 1'b0;
  if (kind == HELD_STALLED_WRITE) penable = 1'b1;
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
    if (kind == HELD_STALLED_WRITE)
      check_eq(pready, 1'b0, $sformatf("PREADY in reset cycle %0d, %s", n, what));
  end

  negedge_in(first_reset + reset_cycles);
  rst_n = 1'b1;
  penable = 1'b1;
  @(posedge clk);
  check_eq(pready, 1'b0, $sformatf("PREADY in the first cycle after reset, %s", what));
  @(posedge clk);
  check_eq(pready, 1'b1, $sformatf("PREADY in the second cycle after reset, %s", what));
  check_eq(pslverr, 1'b1, $sformatf("PSLVERR in the second cycle after reset, %s", what));
  check_eq(prdata, '0, $sformatf("PRDATA in the second cycle after reset, %s", what));
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;

  read_expect(12'h044, '0);
  read_expect(12'h010, '0);
  read_expect(12'h01C, '0);
  check_eq(irq, 1'b0, $sformatf("o_irq after the %s", what));
  read_expect(12'h000, 32'h5641_4502);
endtask

// RESET AND ACCESS
task automatic test_reset_access();
  $display("reset and access");
  // reset while a write is stalled, held into the first cycles with i_rst_n high
  stop_timer();
  write_ok(12'h00C, 32'h1);
  @(negedge clk);
  psel = 1'b1;
  pwrite = 1'b1;
  paddr = 12'h044;
  pwdata = 32'd12;
  @(negedge clk);
  penable = 1'b1;
  rst_n = 1'b0;
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
  check_eq(pready, 1'b0, "PREADY in the first cycle after reset");
  @(posedge clk);
  check_eq(pready, 1'b1, "PREADY in the second cycle after reset");
  check_eq(pslverr, 1'b1, "PSLVERR of the access held over reset");
  check_eq(prdata, '0, "PRDATA of the access held over reset");
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  read_expect(12'h044, '0);
  read_expect(12'h010, '0);

  // an access phase in the first reset cycle completes and its write is lost
  write_ok(12'h01C, 32'h1);
  @(negedge clk);
  psel = 1'b1;
  pwrite = 1'b1;
  paddr = 12'h048;
  pwdata = 32'h77;
  @(negedge clk);
  penable = 1'b1;
  rst_n = 1'b0;
  @(posedge clk);
  check_eq(pready, 1'b1, "PREADY of an access in the first reset cycle");
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  @(negedge clk);
  release_with_read(12'h048, 32'h33);
  read_expect(12'h01C, '0);

  for (int cycles = 1; cycles <= 2; cycles++) begin
    reset_held(HELD_STALLED_WRITE, cycles);
    reset_held(HELD_READ, cycles);
    reset_held(HELD_WRITE, cycles);
  end
endtask

// RANDOM TRAFFIC
// Random accesses against the model with random events, relocks, upsets and resets.
task automatic test_random();
  $display("random");
  start_cycle = cycle + 3;
  relock_random = 1'b1;
  event_mode = 1;
  for (int n = 0; n < 6000; n++) begin
    int choice;
    logic [11:0] addr;
    logic [31:0] data;
    int m;
    choice = $urandom_range(99);
    m = $urandom_range(N_MODULES - 1);
    data = $urandom;
    case ($urandom_range(9))
      0: addr = 12'h040;
      1: addr = 12'h04C;
      2: addr = page(m, 'h00);
      3: addr = page(m, 'h40 + 4 * $urandom_range(11));
      4: addr = 12'h00C;
      5: addr = 12'h018;
      6: addr = 12'(12'h080 + 4 * $urandom_range(9));
      7: addr = page(m, 'hF0 + 4 * $urandom_range(3));
      8: addr = 12'($urandom_range(4095));
      default: addr = 12'(4 * $urandom_range(40));
    endcase
    if (addr == 12'h040 && $urandom_range(3) != 0) data = 32'($urandom_range(500, 8));
    if (addr == 12'h04C && $urandom_range(3) != 0) data = 32'($urandom_range(EVENTS));
    if (addr == 12'h008 && $urandom_range(3) != 0) data &= 32'h7;
    if (choice < 45) apb(1'b1, addr, data);
    else if (choice < 90) apb(1'b0, addr, data);
    else if (choice < 94) idle($urandom_range(12));
    else if (choice < 98) inject($urandom_range(7), $urandom_range(1023));
    else if (choice < 99) apb(1'b1, 12'h00C, 32'h1);
    else begin
      @(negedge clk);
      rst_n = 1'b0;
      stop_timer();
      idle($urandom_range(3));
      @(negedge clk);
      rst_n = 1'b1;
      start_cycle = cycle + $urandom_range(1, 20);
    end
  end
  events_off();
  relock_random = 1'b0;
endtask
