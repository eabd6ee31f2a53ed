// Unit testbench of the event buffer register unit against a cycle model of the register rules.
module tb_evb_cfg;
  import vae_pkg::*;
  import vae_evb_pkg::*;

  parameter int N_MODULES = 3;
  parameter int EVENTS = 32;

  localparam int GLOBAL_COUNTERS = 10;
  localparam int MODULE_COUNTERS = 4;
  localparam int THRESHOLD_WORDS = 12;
  localparam int ERROR_LIMIT = 40;

  // CLOCK AND CYCLE COUNT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Incremented by the model at the end of its rising-edge step, so every process that runs
  // between two rising edges sees the number of the cycle in progress.
  longint cycle = 0;

  // TIMER
  // The model steps the timer at rising edges. A test asks for the first phase 0 or a relock
  // boundary in a given cycle.
  logic run = 1'b0;
  logic [PHASE_W-1:0] phase = '0;
  longint start_cycle = -1;
  longint relock_cycle = -1;
  bit relock_random = 1'b0;
  bit stop_request = 1'b0;

  task automatic stop_timer();
    start_cycle = -1;
    relock_cycle = -1;
    relock_random = 1'b0;
    @(negedge clk);
    stop_request = 1'b1;
    @(negedge clk);
  endtask

  // DUT
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  evb_glob_cfg_t glob_cfg;
  evb_mod_cfg_t [N_MODULES-1:0] mod_cfg;
  evb_thresholds_t [N_MODULES-1:0] threshold;
  logic [N_MODULES-1:0] realign;
  logic [N_MODULES-1:0] locked = '0;
  logic [OCCUPANCY_W-1:0] occupancy = '0;
  logic busy = 1'b0;
  logic [EVENT_W-1:0] event_count = '0;
  logic strobe_err = 1'b0;
  logic l1a = 1'b0;
  logic miss = 1'b0;
  logic l1a_err = 1'b0;
  logic [RING_COUNT_W-1:0] ring_corr = '0;
  logic [RING_COUNT_W-1:0] ring_uncorr = '0;
  logic [STORE_COUNT_W-1:0] store_corr = '0;
  logic [STORE_COUNT_W-1:0] store_uncorr = '0;
  logic relock_cut = 1'b0;
  logic [N_MODULES-1:0] bx_mismatch = '0;
  logic [N_MODULES-1:0] crc_err = '0;
  logic [N_MODULES-1:0] lock_loss = '0;
  logic [N_MODULES-1:0] mod_seu = '0;
  logic glob_seu = 1'b0;
  logic irq;

  vae_evb_cfg #(
      .N_MODULES(N_MODULES),
      .EVENTS   (EVENTS)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .i_run         (run),
      .i_phase       (phase),
      .o_glob_cfg    (glob_cfg),
      .o_mod_cfg     (mod_cfg),
      .o_threshold   (threshold),
      .o_realign     (realign),
      .i_locked      (locked),
      .i_occupancy   (occupancy),
      .i_busy        (busy),
      .i_event_count (event_count),
      .i_strobe_err  (strobe_err),
      .i_l1a         (l1a),
      .i_miss        (miss),
      .i_l1a_err     (l1a_err),
      .i_ring_corr   (ring_corr),
      .i_ring_uncorr (ring_uncorr),
      .i_store_corr  (store_corr),
      .i_store_uncorr(store_uncorr),
      .i_relock_cut  (relock_cut),
      .i_bx_mismatch (bx_mismatch),
      .i_crc_err     (crc_err),
      .i_lock_loss   (lock_loss),
      .i_mod_seu     (mod_seu),
      .i_glob_seu    (glob_seu),
      .o_irq         (irq)
  );

  // CHECKING
  int errors = 0;
  int checks = 0;

  // The run stops at the error limit, because an access that never completes would otherwise
  // hold it until the time-out.
  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors == ERROR_LIMIT) $fatal(1, "FAIL: stopped after %0d errors", errors);
    end
  endtask

  task automatic check_eq(input logic [63:0] got, input logic [63:0] want, input string what);
    check(got === want, $sformatf("%s: got 0x%0h, want 0x%0h", what, got, want));
  endtask

  // SPECIFICATION VALUES
  function automatic logic [31:0] irq_bits();
    logic [31:0] mask = 32'h3F;
    for (int m = 0; m < N_MODULES; m++) mask |= 32'h1_1100 << m;
    return mask;
  endfunction

  function automatic logic [11:0] page(input int m, input int offset);
    return 12'(32'h100 + 32'h100 * m + offset);
  endfunction

  // MODEL
  // Register state of the model, in the form the specification gives it.
  int sh_latency;
  int sh_bcr;
  int sh_lock;
  int sh_unlock;
  int sh_busy;
  int ac_latency;
  int ac_bcr;
  int ac_lock;
  int ac_unlock;
  int ac_busy;
  int sh_mode[N_MODULES];
  int sh_delay[N_MODULES];
  int sh_threshold[N_MODULES][CELLS];
  int ac_mode[N_MODULES];
  int ac_delay[N_MODULES];
  int ac_threshold[N_MODULES][CELLS];
  bit apply_pending;
  longint apply_access;
  int glob_count[GLOBAL_COUNTERS];
  int mod_count[N_MODULES][MODULE_COUNTERS];
  logic [31:0] irq_status;
  logic [31:0] irq_enable;
  bit irq_line;
  bit ready;

  // transfer held from its setup phase
  bit xfer_valid;
  bit xfer_write;
  bit xfer_error;
  logic [11:0] xfer_addr;
  logic [31:0] xfer_read;

  // upsets injected in the cycle in progress
  bit inject_glob = 1'b0;
  bit [N_MODULES-1:0] inject_mod = '0;

  // monitors for the directed tests
  longint active_change_cycle = -1;
  bit in_reset_before = 1'b0;

  function automatic void model_reset();
    sh_latency = 100;
    sh_bcr = 0;
    sh_lock = 3;
    sh_unlock = 3;
    sh_busy = EVENTS;
    ac_latency = 100;
    ac_bcr = 0;
    ac_lock = 3;
    ac_unlock = 3;
    ac_busy = EVENTS;
    for (int m = 0; m < N_MODULES; m++) begin
      sh_mode[m]  = 2;
      sh_delay[m] = 0;
      ac_mode[m]  = 2;
      ac_delay[m] = 0;
      for (int c = 0; c < CELLS; c++) begin
        sh_threshold[m][c] = 0;
        ac_threshold[m][c] = 0;
      end
      for (int k = 0; k < MODULE_COUNTERS; k++) mod_count[m][k] = 0;
    end
    for (int k = 0; k < GLOBAL_COUNTERS; k++) glob_count[k] = 0;
    apply_pending = 1'b0;
    irq_status = '0;
    irq_enable = '0;
    irq_line = 1'b0;
    ready = 1'b0;
    xfer_valid = 1'b0;
  endfunction

  // Module page of an address, -1 for the global page, -2 outside every page.
  function automatic int page_of(input logic [11:0] addr);
    int p = int'(addr[11:8]);
    if (p == 0) return -1;
    if (p <= N_MODULES) return p - 1;
    return -2;
  endfunction

  function automatic logic [31:0] threshold_read(input int values[CELLS], input int w);
    logic [31:0] word = '0;
    for (int b = 0; b < 4; b++) word[8*b+:7] = 7'(values[4*w+b]);
    return word;
  endfunction

  // Read value and access class of an address: 0 unmapped, 1 read-only, 2 writable.
  function automatic int model_map(input logic [11:0] addr, output logic [31:0] value);
    int off = int'({addr[7:2], 2'b00});
    int m = page_of(addr);
    value = '0;
    if (m == -1) begin
      case (off)
        'h00: begin
          value = 32'h5641_4502;
          return 1;
        end
        'h04: begin
          value = 32'(N_MODULES) | (32'(EVENTS) << 8);
          return 1;
        end
        'h08, 'h0C: return 2;
        'h10: begin
          value = 32'(apply_pending);
          return 1;
        end
        'h14: begin
          value = 32'(locked) | (32'(run) << 12) | (32'(busy) << 13) | (32'(occupancy) << 16);
          return 1;
        end
        'h18: begin
          value = irq_status;
          return 2;
        end
        'h1C: begin
          value = irq_enable;
          return 2;
        end
        'h20: begin
          value = 32'(event_count);
          return 1;
        end
        'h40, 'h60: value = 32'(off == 'h40 ? sh_latency : ac_latency);
        'h44, 'h64: value = 32'(off == 'h44 ? sh_bcr : ac_bcr);
        'h48: value = 32'(sh_lock + 16 * sh_unlock);
        'h68: value = 32'(ac_lock + 16 * ac_unlock);
        'h4C, 'h6C: value = 32'(off == 'h4C ? sh_busy : ac_busy);
        default: begin
          if (off >= 'h80 && off <= 'hA4) begin
            value = 32'(glob_count[(off-'h80)/4]);
            return 1;
          end
          return 0;
        end
      endcase
      return off < 'h60 ? 2 : 1;
    end
    if (m < 0) return 0;
    if (off == 'h00 || off == 'h80) begin
      value = off == 'h00 ? 32'(sh_mode[m] + 16 * sh_delay[m]) : 32'(ac_mode[m] + 16 * ac_delay[m]);
      return off == 'h00 ? 2 : 1;
    end
    if (off >= 'h40 && off <= 'h6C) begin
      value = threshold_read(sh_threshold[m], (off - 'h40) / 4);
      return 2;
    end
    if (off >= 'hC0 && off <= 'hEC) begin
      value = threshold_read(ac_threshold[m], (off - 'hC0) / 4);
      return 1;
    end
    if (off >= 'hF0) begin
      value = 32'(mod_count[m][(off-'hF0)/4]);
      return 1;
    end
    return 0;
  endfunction

  // Field ranges of a write to a writable register.
  function automatic bit model_range_ok(input logic [11:0] addr, input logic [31:0] data);
    int off = int'({addr[7:2], 2'b00});
    int m = page_of(addr);
    if (m == -1 && off == 'h40) return data[8:0] >= 8 && data[8:0] <= 500;
    if (m == -1 && off == 'h4C) return int'(data[5:0]) <= EVENTS;
    if (m >= 0 && off == 'h00) return data[1:0] != 3 && data[6:4] != 7;
    return 1'b1;
  endfunction

  function automatic bit model_is_shadow(input logic [11:0] addr);
    int off = int'({addr[7:2], 2'b00});
    int m = page_of(addr);
    if (m == -1) return off >= 'h40 && off <= 'h4C;
    if (m >= 0) return off == 'h00 || (off >= 'h40 && off <= 'h6C);
    return 1'b0;
  endfunction

  function automatic bit model_is_apply(input logic [11:0] addr);
    return addr[11:2] == 10'h003;
  endfunction

  function automatic int saturate(input int value);
    return value > 'hFFFF ? 'hFFFF : value;
  endfunction

  // Performs one cycle of the model: checks the outputs of the cycle in progress and steps the
  // state to the next. Runs at every rising edge, before the design registers update.
  always @(posedge clk) begin
    bit boundary;
    bit stall_pending;
    bit apply_now;
    bit complete;
    bit orphan;
    bit error;
    bit do_write;
    bit clear;
    logic [31:0] w1c;
    logic [N_MODULES-1:0] realign_want;
    logic [31:0] irq_set;
    bit glob_seu_now;
    bit [N_MODULES-1:0] mod_seu_now;
    bit irq_next;

    boundary = !run || phase == '0;
    stall_pending = apply_pending;
    apply_now = apply_pending && cycle >= apply_access + 3 && boundary;
    if (apply_now) begin
      apply_pending = 1'b0;
      ac_latency = sh_latency;
      ac_bcr = sh_bcr;
      ac_lock = sh_lock;
      ac_unlock = sh_unlock;
      ac_busy = sh_busy;
      ac_mode = sh_mode;
      ac_delay = sh_delay;
      ac_threshold = sh_threshold;
    end

    // active settings on the outputs, from the first reset edge on
    if (cycle > 0) begin
      evb_glob_cfg_t glob_want;
      evb_mod_cfg_t [N_MODULES-1:0] mod_want;
      evb_thresholds_t [N_MODULES-1:0] threshold_want;
      glob_want = '{
          l1_latency: L1_LAT_W'(ac_latency),
          bcr_delay: COUNT_W'(ac_bcr),
          lock_count: COUNT_W'(ac_lock),
          unlock_count: COUNT_W'(ac_unlock),
          busy_level: BUSY_W'(ac_busy)
      };
      for (int m = 0; m < N_MODULES; m++) begin
        mod_want[m] = '{mode: evb_mode_e'(ac_mode[m]), delay: DELAY_W'(ac_delay[m])};
        for (int c = 0; c < CELLS; c++) threshold_want[m][c] = CODE_W'(ac_threshold[m][c]);
      end
      check_eq(glob_cfg, 64'(glob_want), "o_glob_cfg");
      check_eq(mod_cfg, 64'(mod_want), "o_mod_cfg");
      check(threshold === threshold_want, "o_threshold");
    end
    if (cycle > 0) check_eq(irq, irq_line, "o_irq");

    // APB response
    complete = 1'b0;
    orphan = 1'b0;
    error = 1'b0;
    do_write = 1'b0;
    if (psel && penable) begin
      if (xfer_valid) begin
        bit stall;
        error = xfer_error || (model_is_apply(xfer_addr) && xfer_write && apply_pending);
        stall = !xfer_error && xfer_write && model_is_shadow(xfer_addr) && stall_pending;
        complete = ready && !stall;
        check_eq(pready, complete, $sformatf("o_pready, access to 0x%03h", xfer_addr));
        if (complete) begin
          check_eq(pslverr, error, $sformatf("o_pslverr, access to 0x%03h", xfer_addr));
          if (!xfer_write && !error)
            check_eq(prdata, xfer_read, $sformatf("o_prdata, read of 0x%03h", xfer_addr));
          do_write = xfer_write && !error;
          xfer_valid = 1'b0;
        end
      end else begin
        // an access held over a reset
        orphan = ready;
        check_eq(pready, ready, "o_pready, access without a decoded setup phase");
        if (ready) begin
          check_eq(pslverr, 1'b1, "o_pslverr, access without a decoded setup phase");
          check_eq(prdata, '0, "o_prdata, access without a decoded setup phase");
        end
      end
    end
    if (!complete && !orphan) check_eq(pslverr, 1'b0, "o_pslverr outside a completing access");
    if (!rst_n && in_reset_before) check_eq(pready, 1'b0, "o_pready in reset");

    if (rst_n && psel && !penable) begin
      int access_class;
      access_class = model_map(paddr, xfer_read);
      xfer_valid = 1'b1;
      xfer_write = pwrite;
      xfer_addr = paddr;
      xfer_error = access_class == 0 || (pwrite && access_class == 1)
          || (pwrite && !model_range_ok(paddr, pwdata));
    end

    irq_next = |(irq_status & irq_enable);

    // register writes
    clear = 1'b0;
    w1c = '0;
    realign_want = '0;
    if (do_write) begin
      int off;
      int m;
      off = int'({xfer_addr[7:2], 2'b00});
      m = page_of(xfer_addr);
      if (m == -1) begin
        case (off)
          'h08: begin
            realign_want = pwdata[N_MODULES-1:0];
            clear = pwdata[8];
          end
          'h0C:
          if (pwdata[0]) begin
            apply_pending = 1'b1;
            apply_access  = cycle;
          end
          'h18: w1c = pwdata;
          'h1C: irq_enable = pwdata & irq_bits();
          'h40: sh_latency = int'(pwdata[8:0]);
          'h44: sh_bcr = int'(pwdata[3:0]);
          'h48: begin
            sh_lock   = int'(pwdata[3:0]);
            sh_unlock = int'(pwdata[7:4]);
          end
          'h4C: sh_busy = int'(pwdata[5:0]);
          default: ;
        endcase
      end else if (off == 'h00) begin
        sh_mode[m]  = int'(pwdata[1:0]);
        sh_delay[m] = int'(pwdata[6:4]);
      end else if (off >= 'h40 && off <= 'h6C) begin
        for (int b = 0; b < 4; b++) sh_threshold[m][(off-'h40)+b] = int'(pwdata[8*b+:7]);
      end
    end
    check_eq(realign, realign_want, "o_realign");

    // counters and interrupt status
    glob_seu_now = glob_seu || inject_glob;
    mod_seu_now = mod_seu | inject_mod;
    if (clear) begin
      for (int k = 0; k < GLOBAL_COUNTERS; k++) glob_count[k] = 0;
      for (int m = 0; m < N_MODULES; m++)
      for (int k = 0; k < MODULE_COUNTERS; k++) mod_count[m][k] = 0;
    end else begin
      glob_count[0] = saturate(glob_count[0] + int'(l1a));
      glob_count[1] = saturate(glob_count[1] + int'(miss));
      glob_count[2] = saturate(glob_count[2] + int'(l1a_err));
      glob_count[3] = saturate(glob_count[3] + int'(ring_corr));
      glob_count[4] = saturate(glob_count[4] + int'(ring_uncorr));
      glob_count[5] = saturate(glob_count[5] + int'(store_corr));
      glob_count[6] = saturate(glob_count[6] + int'(store_uncorr));
      glob_count[7] = saturate(glob_count[7] + int'(glob_seu_now));
      glob_count[8] = saturate(glob_count[8] + int'(strobe_err));
      glob_count[9] = saturate(glob_count[9] + int'(relock_cut));
      for (int m = 0; m < N_MODULES; m++) begin
        mod_count[m][0] = saturate(mod_count[m][0] + int'(mod_seu_now[m]));
        mod_count[m][1] = saturate(mod_count[m][1] + int'(crc_err[m]));
        mod_count[m][2] = saturate(mod_count[m][2] + int'(bx_mismatch[m]));
        mod_count[m][3] = saturate(mod_count[m][3] + int'(lock_loss[m]));
      end
    end
    irq_set = '0;
    irq_set[0] = strobe_err;
    irq_set[1] = l1a_err;
    irq_set[2] = miss;
    irq_set[3] = ring_uncorr != 0;
    irq_set[4] = store_uncorr != 0;
    irq_set[5] = glob_seu_now || mod_seu_now != 0;
    for (int m = 0; m < N_MODULES; m++) begin
      irq_set[8+m]  = lock_loss[m];
      irq_set[12+m] = crc_err[m];
      irq_set[16+m] = bx_mismatch[m];
    end
    irq_status = (irq_status & ~w1c) | irq_set;
    irq_line = irq_next;
    inject_glob = 1'b0;
    inject_mod = '0;

    if (!rst_n) model_reset();
    else ready = 1'b1;
    in_reset_before = !rst_n;

    if (apply_now) active_change_cycle = cycle;

    // timer for the next cycle
    if (stop_request) begin
      run <= 1'b0;
      phase <= '0;
      stop_request = 1'b0;
    end else if (!run) begin
      if (cycle + 1 == start_cycle) begin
        run   <= 1'b1;
        phase <= '0;
      end
    end else if (cycle + 1 == relock_cycle || (relock_random && $urandom_range(199) == 0)) begin
      phase <= '0;
    end else begin
      phase <= phase == PHASE_W'(PHASES - 1) ? '0 : phase + 1'b1;
    end
    cycle++;
  end

  // EVENT INPUTS
  // Mode 1 drives sparse random events and mode 2 every event at its largest value in every
  // cycle. Mode 0 leaves the inputs to the test.
  int event_mode = 0;

  always @(negedge clk) begin
    case (event_mode)
      1: begin
        strobe_err = $urandom_range(15) == 0;
        l1a = $urandom_range(3) == 0;
        miss = $urandom_range(7) == 0;
        l1a_err = $urandom_range(15) == 0;
        ring_corr = $urandom_range(3) == 0 ? RING_COUNT_W'($urandom_range(4)) : '0;
        ring_uncorr = $urandom_range(7) == 0 ? RING_COUNT_W'($urandom_range(4)) : '0;
        store_corr = $urandom_range(3) == 0 ? STORE_COUNT_W'($urandom_range(10)) : '0;
        store_uncorr = $urandom_range(7) == 0 ? STORE_COUNT_W'($urandom_range(10)) : '0;
        relock_cut = $urandom_range(15) == 0;
        glob_seu = $urandom_range(31) == 0;
        for (int m = 0; m < N_MODULES; m++) begin
          bx_mismatch[m] = $urandom_range(15) == 0;
          crc_err[m] = $urandom_range(15) == 0;
          lock_loss[m] = $urandom_range(15) == 0;
          mod_seu[m] = $urandom_range(31) == 0;
        end
        locked = N_MODULES'($urandom);
        occupancy = OCCUPANCY_W'($urandom_range(EVENTS));
        busy = $urandom_range(1) == 0;
        event_count = EVENT_W'($urandom);
      end
      2: begin
        strobe_err = 1'b1;
        l1a = 1'b1;
        miss = 1'b1;
        l1a_err = 1'b1;
        ring_corr = RING_COUNT_W'(4);
        ring_uncorr = RING_COUNT_W'(4);
        store_corr = STORE_COUNT_W'(10);
        store_uncorr = STORE_COUNT_W'(10);
        relock_cut = 1'b1;
        glob_seu = 1'b1;
        bx_mismatch = '1;
        crc_err = '1;
        lock_loss = '1;
        mod_seu = '1;
      end
      default: ;
    endcase
  end

  task automatic events_off();
    event_mode = 0;
    @(negedge clk);
    strobe_err = 1'b0;
    l1a = 1'b0;
    miss = 1'b0;
    l1a_err = 1'b0;
    ring_corr = '0;
    ring_uncorr = '0;
    store_corr = '0;
    store_uncorr = '0;
    relock_cut = 1'b0;
    glob_seu = 1'b0;
    bx_mismatch = '0;
    crc_err = '0;
    lock_loss = '0;
    mod_seu = '0;
  endtask

  // APB MASTER
  // Stimulus changes at falling edges and outputs are sampled at rising edges.
  logic [31:0] last_rdata;
  logic last_err;
  int last_waits;
  longint last_done_cycle;

  // One bus process performs every transfer, so the tests hand it requests instead of driving
  // the pins themselves. This keeps the transfer code in one place in the compiled testbench.
  bit request = 1'b0;
  logic request_write;
  logic [11:0] request_addr;
  logic [31:0] request_data;

  initial begin
    forever begin
      wait (request);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = request_write;
      paddr = request_addr;
      pwdata = request_data;
      @(negedge clk);
      penable = 1'b1;
      last_waits = 0;
      forever begin
        last_done_cycle = cycle;
        @(posedge clk);
        if (pready) break;
        last_waits++;
        @(negedge clk);
      end
      last_rdata = prdata;
      last_err = pslverr;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = 12'($urandom);
      pwdata = $urandom;
      request = 1'b0;
    end
  end

  // Starts a transfer at the falling edge in progress, so its setup phase is the current cycle.
  task automatic apb_now(input logic write, input logic [11:0] addr, input logic [31:0] data);
    request_write = write;
    request_addr = addr;
    request_data = data;
    request = 1'b1;
    wait (!request);
  endtask

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    apb_now(write, addr, data);
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data);
    check(!last_err, $sformatf("write to 0x%03h gave PSLVERR", addr));
  endtask

  task automatic write_err(input logic [11:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data);
    check(last_err, $sformatf("write of 0x%08h to 0x%03h gave no PSLVERR", data, addr));
    check(last_waits == 0, $sformatf("write to 0x%03h with PSLVERR stalled", addr));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] want);
    apb(1'b0, addr, '0);
    check(!last_err, $sformatf("read of 0x%03h gave PSLVERR", addr));
    check(last_waits == 0, $sformatf("read of 0x%03h stalled", addr));
    check_eq(last_rdata, want, $sformatf("read of 0x%03h", addr));
  endtask

  task automatic read_any(input logic [11:0] addr);
    apb(1'b0, addr, '0);
  endtask

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Waits for the falling edge of a cycle with the given phase of a running timer.
  task automatic wait_setup_phase(input int p);
    do @(negedge clk); while (!(run && phase == PHASE_W'(p)));
  endtask

  // FAULT INJECTION
  // One copy of one bit is flipped at a falling edge, and the model counts the upset in that
  // cycle.
  task automatic inject(input int target, input int bit_index);
    @(negedge clk);
    case (target)
      0: begin
        dut.u_settings.u_active.copy_r[1][bit_index%$bits(evb_glob_cfg_t)] ^= 1'b1;
        inject_glob = 1'b1;
      end
      1: begin
        dut.u_apb.u_completer.u_decode.copy_r[2][bit_index%8] ^= 1'b1;
        inject_glob = 1'b1;
      end
      2: begin
        dut.u_counters.u_counter_bank.g_counter[N_MODULES*MODULE_COUNTERS+3].u_count.copy_r[0][bit_index%16] ^= 1'b1;
        inject_glob = 1'b1;
      end
      3: begin
        dut.u_counters.u_status_bank.u_enable.copy_r[1][bit_index%32] ^= 1'b1;
        inject_glob = 1'b1;
      end
      4: begin
        dut.g_module[0].u_mod_settings.u_active_threshold.copy_r[2][bit_index%336] ^= 1'b1;
        inject_mod[0] = 1'b1;
      end
      5: begin
        dut.g_module[N_MODULES-1].u_mod_settings.u_shadow_cfg.copy_r[0][bit_index%5] ^= 1'b1;
        inject_mod[N_MODULES-1] = 1'b1;
      end
      6: begin
        dut.g_module[N_MODULES-1].u_mod_settings.g_shadow_threshold[11].u_word.copy_r[1][bit_index%28] ^= 1'b1;
        inject_mod[N_MODULES-1] = 1'b1;
      end
      default: begin
        dut.u_settings.u_apply.u_state.copy_r[0][bit_index%3] ^= 1'b1;
        inject_glob = 1'b1;
      end
    endcase
  endtask

  // TESTS
  `include "tb_evb_cfg_tests.svh"

  initial begin
    model_reset();
    repeat (4) @(posedge clk);

    test_reset_values();
    test_address_map();
    test_writes();
    test_field_errors();
    test_apply_stopped();
    test_apply_running();
    test_relock_lead();
    test_first_start();
    test_counters();
    test_saturation();
    test_irq();
    test_upsets();
    test_reset_access();
    test_random();

    $display("tb_evb_cfg N_MODULES=%0d EVENTS=%0d: %0d checks, %0d errors", N_MODULES, EVENTS,
             checks, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "time-out");
  end

endmodule
