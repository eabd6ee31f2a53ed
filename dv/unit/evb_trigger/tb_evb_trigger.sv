// Event buffer trigger against a cycle model, driven by the crossing timer.
module tb_evb_trigger;
  import vae_pkg::*;
  import vae_evb_pkg::*;

  parameter int unsigned EVENTS = 32;
  localparam int unsigned CYCLES = 150000;
  localparam int unsigned TARGETS = 10 + EVENTS;
  localparam longint FLOOD_AT = CYCLES / 2;
  localparam int FLOOD_CYCLES = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bx_strobe = 1'b0;
  logic l1a = 1'b0;
  logic [L1_LAT_W-1:0] l1_latency = L1_LAT_W'(L1_LAT_RESET);
  logic [BUSY_W-1:0] busy_level = BUSY_W'(EVENTS);
  logic done = 1'b0;
  logic [EVB_SLOT_W-1:0] done_slot = '0;
  logic [LENGTH_W-1:0] done_length = '0;
  logic head_free = 1'b0;

  logic run;
  logic [PHASE_W-1:0] phase;
  crossing_t crossing;
  logic flush;
  logic [START_W-1:0] start_count;
  logic copy_start;
  evb_copy_t copy;
  logic head_valid;
  logic head_copied;
  logic [EVB_SLOT_W-1:0] head_slot;
  logic [LENGTH_W-1:0] head_length;
  logic [OCCUPANCY_W-1:0] occupancy;
  logic busy;
  logic [EVENT_W-1:0] event_count;
  logic l1a_event;
  logic miss_event;
  logic l1a_err_event;
  logic seu;

  always #5 clk = ~clk;

  vae_timer u_timer (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_bx_strobe (bx_strobe),
      .i_bcr       (1'b0),
      .i_bcr_delay ('0),
      .o_run       (run),
      .o_phase     (phase),
      .o_crossing  (crossing),
      .o_bx        (),
      .o_flush     (flush),
      .o_strobe_err(),
      .o_seu       ()
  );

  vae_evb_trigger #(
      .EVENTS(EVENTS)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_l1a        (l1a),
      .i_run        (run),
      .i_phase      (phase),
      .i_crossing   (crossing),
      .i_l1_latency (l1_latency),
      .i_busy_level (busy_level),
      .o_start_count(start_count),
      .o_copy_start (copy_start),
      .o_copy       (copy),
      .i_done       (done),
      .i_done_slot  (done_slot),
      .i_done_length(done_length),
      .o_head_valid (head_valid),
      .o_head_copied(head_copied),
      .o_head_slot  (head_slot),
      .o_head_length(head_length),
      .i_head_free  (head_free),
      .o_occupancy  (occupancy),
      .o_busy       (busy),
      .o_event_count(event_count),
      .o_l1a        (l1a_event),
      .o_miss       (miss_event),
      .o_l1a_err    (l1a_err_event),
      .o_seu        (seu)
  );

  // MODEL STATE
  // The model names a crossing by the number of boundaries seen since reset, so a relock
  // boundary opens a new crossing without any phase bookkeeping.
  bit model_l1a;
  int model_boundaries;
  int model_taken_at;
  int model_event;
  int model_miss;
  int model_accepted;
  int model_freed;
  bit model_busy;
  bit model_copied[EVENTS];
  int model_length[EVENTS];
  evb_copy_t model_waiting[$];

  task automatic model_reset();
    model_l1a = 0;
    model_boundaries = 0;
    model_taken_at = -1;
    model_event = 0;
    model_miss = 0;
    model_accepted = 0;
    model_freed = 0;
    model_busy = 0;
    for (int i = 0; i < EVENTS; i++) begin
      model_copied[i] = 0;
      model_length[i] = 0;
    end
    model_waiting.delete();
  endtask

  // ENVIRONMENT STATE
  typedef struct {
    int slot;
    int length;
    longint due;
  } store_job_t;

  store_job_t jobs[$];
  longint cycle = 0;
  longint last_due = 0;
  int timer_start_at = 0;
  int wrong_phase = 0;
  int wrong_left = 0;
  int l1a_rate = 20;  // per mille
  int free_rate = 500;
  int stall_left = 0;
  int flood_left = 0;
  bit checking = 0;
  bit upset_now = 0;

  // COUNTS
  int unsigned errors = 0;
  int unsigned n_valid = 0;
  int unsigned n_accepted = 0;
  int unsigned n_missed = 0;
  int unsigned n_l1a_err = 0;
  int unsigned n_stopped_err = 0;
  int unsigned n_second = 0;
  int unsigned n_copies = 0;
  int unsigned n_relock_copies = 0;
  int unsigned n_boundary_l1a = 0;
  int unsigned n_before_start = 0;
  int unsigned n_frees = 0;
  int unsigned n_relocks = 0;
  int unsigned n_resets = 0;
  int unsigned n_upsets = 0;
  int unsigned n_busy_cycles = 0;
  int unsigned n_close_copies = 0;
  bit saw_start_max = 0;
  bit saw_miss_max = 0;
  bit saw_full = 0;
  longint last_copy_cycle = -100;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // UPSETS
  event upset_request;
  int   upset_target;
  int   upset_copy;
  int   upset_bit;

  `define TB_FLIP(TARGET, PATH) \
  always @(upset_request) begin \
    if (upset_target == (TARGET)) \
      PATH.copy_r[upset_copy][upset_bit % $bits(PATH.copy_r[0])] ^= 1'b1; \
  end

  `TB_FLIP(0, dut.u_l1a)
  `TB_FLIP(1, dut.u_start)
  `TB_FLIP(2, dut.u_taken)
  `TB_FLIP(3, dut.u_event)
  `TB_FLIP(4, dut.u_miss)
  `TB_FLIP(5, dut.u_pending)
  `TB_FLIP(6, dut.u_copy)
  `TB_FLIP(7, dut.u_tail)
  `TB_FLIP(8, dut.u_head)
  `TB_FLIP(9, dut.u_busy)

  for (genvar i = 0; i < EVENTS; i++) begin : g_upset
    `TB_FLIP(10 + i, dut.g_descriptor[i].u_descriptor)
  end

  // STIMULUS
  // The strobe goes straight to the timer, so a strobe in the cycle that the timer holds at
  // phase 0 is on time.
  task automatic drive_strobe();
    int phase_now;
    phase_now = int'(u_timer.phase_r);
    bx_strobe = 1'b0;
    if (!rst_n) return;
    if (!u_timer.run_r) begin
      bx_strobe = cycle >= longint'(timer_start_at) && $urandom_range(3) == 0;
      return;
    end
    if (wrong_left > 0) begin
      if (phase_now == wrong_phase) begin
        bx_strobe = 1'b1;
        wrong_left--;
      end
      return;
    end
    if (phase_now == 0) begin
      bx_strobe = $urandom_range(49) != 0;
      if ($urandom_range(199) == 0) begin
        wrong_phase = $urandom_range(1, PHASES - 1);
        wrong_left  = $urandom_range(3) == 0 ? $urandom_range(1, 2) : 3;
      end
    end
  endtask

  task automatic drive_first();
    int choice;
    // reset now and then, and a timer that waits for its first strobe after it
    if ($urandom_range(29999) == 0 && checking && flood_left == 0) begin
      rst_n = 1'b0;
      n_resets++;
    end else if (!rst_n && cycle > 3 && $urandom_range(1) == 0) begin
      rst_n = 1'b1;
      timer_start_at = int'(cycle) + $urandom_range(300);
    end

    drive_strobe();

    if ($urandom_range(1999) == 0) begin
      choice = $urandom_range(3);
      case (choice)
        0: l1a_rate = 5;
        1: l1a_rate = 30;
        2: l1a_rate = 150;
        default: l1a_rate = 400;
      endcase
    end
    l1a = $urandom_range(999) < (flood_left > 0 ? 400 : l1a_rate);

    upset_now = 1'b0;
    if ($urandom_range(399) == 0) begin
      upset_target = $urandom_range(TARGETS - 1);
      upset_copy = $urandom_range(2);
      upset_bit = $urandom_range(255);
      ->upset_request;
      upset_now = 1'b1;
      n_upsets++;
    end
  endtask

  // settings at boundaries, store jobs and head frees against the registered state
  task automatic drive_second();
    int choice;
    if (run && phase == '0) begin
      if ($urandom_range(9) == 0) begin
        choice = $urandom_range(3);
        case (choice)
          0: l1_latency = L1_LAT_W'(L1_LAT_MIN);
          1: l1_latency = L1_LAT_W'($urandom_range(L1_LAT_MIN, 40));
          2: l1_latency = L1_LAT_W'($urandom_range(L1_LAT_MIN, L1_LAT_MAX));
          default: l1_latency = L1_LAT_W'(L1_LAT_MAX);
        endcase
      end
      if ($urandom_range(19) == 0) busy_level = BUSY_W'($urandom_range(EVENTS));
    end

    done = 1'b0;
    done_slot = EVB_SLOT_W'($urandom);
    done_length = LENGTH_W'($urandom);
    if (jobs.size() > 0 && jobs[0].due <= cycle) begin
      done = 1'b1;
      done_slot = EVB_SLOT_W'(jobs[0].slot);
      done_length = LENGTH_W'(jobs[0].length);
      void'(jobs.pop_front());
    end

    // A planned stall under a flood of L1As fills the store and saturates the miss field, which
    // the random stalls reach on some seeds only.
    if (cycle == FLOOD_AT) begin
      flood_left = FLOOD_CYCLES;
      stall_left = FLOOD_CYCLES;
    end
    if (flood_left > 0) flood_left--;
    if (stall_left > 0) stall_left--;
    else if ($urandom_range(4999) == 0) stall_left = $urandom_range(500, 4000);
    if ($urandom_range(2999) == 0) free_rate = $urandom_range(3) == 0 ? 20 : 500;
    head_free = head_valid && head_copied && stall_left == 0 && $urandom_range(999) < free_rate;
  endtask

  // CHECK AND STEP
  task automatic check_and_step();
    bit boundary;
    int crossing_id;
    int expected_start;
    bit valid;
    int occupancy_now;
    bit accept;
    bit expect_copy;
    evb_copy_t expected_copy;
    int head;

    boundary = run && phase == '0;
    crossing_id = model_boundaries + (boundary ? 1 : 0);
    expected_start = run ? (crossing_id - 1 > int'(START_MAX) ? int'(START_MAX) : crossing_id - 1) : 0;
    valid = model_l1a && run && model_taken_at != crossing_id;
    occupancy_now = model_accepted - model_freed;
    accept = valid && occupancy_now < int'(EVENTS);
    expect_copy = boundary && model_waiting.size() > 0;
    head = model_freed % int'(EVENTS);

    if (checking) begin
      if (l1a_event !== valid) fail($sformatf("o_l1a %b, expected %b", l1a_event, valid));
      if (miss_event !== (valid && !accept)) fail($sformatf("o_miss %b", miss_event));
      if (l1a_err_event !== (model_l1a && !valid)) fail($sformatf("o_l1a_err %b", l1a_err_event));
      if (int'(event_count) != model_event)
        fail($sformatf("o_event_count %0d, expected %0d", event_count, model_event));
      if (int'(start_count) != expected_start)
        fail($sformatf("o_start_count %0d, expected %0d", start_count, expected_start));
      if (int'(occupancy) != occupancy_now)
        fail($sformatf("o_occupancy %0d, expected %0d", occupancy, occupancy_now));
      if (head_valid !== (occupancy_now > 0)) fail($sformatf("o_head_valid %b", head_valid));
      if (int'(head_slot) != head)
        fail($sformatf("o_head_slot %0d, expected %0d", head_slot, head));
      if (occupancy_now > 0) begin
        if (head_copied !== model_copied[head]) fail($sformatf("o_head_copied %b", head_copied));
        if (model_copied[head] && int'(head_length) != model_length[head])
          fail($sformatf("o_head_length %0d, expected %0d", head_length, model_length[head]));
      end
      if (busy !== model_busy) fail($sformatf("o_busy %b, expected %b", busy, model_busy));
      if (copy_start !== expect_copy) fail($sformatf("o_copy_start %b", copy_start));
      if (expect_copy && copy !== model_waiting[0])
        fail($sformatf("o_copy %p, expected %p", copy, model_waiting[0]));
      if (seu !== upset_now) fail($sformatf("o_seu %b, expected %b", seu, upset_now));
    end

    // counts
    if (flush) n_relocks++;
    if (busy) n_busy_cycles++;
    if (occupancy_now == int'(EVENTS)) saw_full = 1;
    if (expected_start == int'(START_MAX)) saw_start_max = 1;
    if (model_miss == 255) saw_miss_max = 1;
    if (valid) n_valid++;
    if (accept) n_accepted++;
    if (valid && !accept) n_missed++;
    if (model_l1a && !valid) n_l1a_err++;
    if (model_l1a && !run) n_stopped_err++;
    if (model_l1a && run && model_taken_at == crossing_id) n_second++;
    if (accept && boundary) n_boundary_l1a++;
    if (expect_copy) begin
      n_copies++;
      if (flush) n_relock_copies++;
      if (cycle - last_copy_cycle < longint'(PHASES)) n_close_copies++;
      last_copy_cycle = cycle;
      if (model_waiting[0].before_start) n_before_start++;
    end
    if (head_free) n_frees++;

    // store jobs in order of acceptance, each after its copy start
    if (expect_copy && rst_n) begin
      store_job_t job;
      int rows;
      job.slot = int'(model_waiting[0].slot);
      job.length = $urandom_range(EVENT_HEADER_WORDS + 1, PACKET_WORDS_MAX);
      rows = (job.length + int'(STORE_MACROS) - 1) / int'(STORE_MACROS);
      job.due = cycle + longint'(T_STORE_WRITE) - 1 + longint'(rows);
      if (job.due <= last_due) job.due = last_due + 1;
      last_due = job.due;
      jobs.push_back(job);
    end

    // next state
    if (!rst_n) begin
      model_reset();
      jobs.delete();
      last_due   = 0;
      stall_left = 0;
      checking   = 1;
      return;
    end

    model_l1a  = l1a;
    model_busy = occupancy_now >= int'(busy_level);
    if (boundary) model_boundaries = model_boundaries < 100000 ? model_boundaries + 1 : 100000;
    if (expect_copy) void'(model_waiting.pop_front());
    if (valid) begin
      model_taken_at = crossing_id;
      if (accept) begin
        evb_copy_t entry;
        int slot;
        slot = model_accepted % int'(EVENTS);
        entry.event_number = EVENT_W'(model_event);
        entry.miss = MISS_W'(model_miss);
        entry.slot = EVB_SLOT_W'(slot);
        entry.x = crossing_t'((int'(crossing) - int'(l1_latency)) & 16'hFFFF);
        entry.latency = l1_latency;
        entry.start_count = START_W'(expected_start);
        entry.before_start = expected_start < int'(l1_latency);
        model_waiting.push_back(entry);
        model_copied[slot] = 0;
        model_accepted++;
        model_miss = 0;
      end else if (model_miss < 255) begin
        model_miss++;
      end
      model_event = (model_event + 1) % (1 << EVENT_W);
    end
    if (done) begin
      model_copied[done_slot] = 1;
      model_length[done_slot] = int'(done_length);
    end
    if (head_free) model_freed++;
  endtask

  initial begin
    model_reset();
    repeat (3) @(posedge clk);
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      drive_first();
      #1;
      drive_second();
      #1;
      check_and_step();
    end

    $display(
        "EVENTS %0d: valid %0d, accepted %0d, missed %0d, L1A errors %0d (%0d stopped, %0d second)",
        EVENTS, n_valid, n_accepted, n_missed, n_l1a_err, n_stopped_err, n_second);
    $display("copies %0d (%0d before start, %0d at a relock, %0d close), boundary L1As %0d",
             n_copies, n_before_start, n_relock_copies, n_close_copies, n_boundary_l1a);
    $display("frees %0d, relocks %0d, resets %0d, upsets %0d, busy cycles %0d", n_frees, n_relocks,
             n_resets, n_upsets, n_busy_cycles);
    $display("store full %0d, start count saturated %0d, miss field saturated %0d", saw_full,
             saw_start_max, saw_miss_max);

    if (n_accepted < 1000 || n_missed < 100 || n_stopped_err < 5 || n_second < 100
        || n_before_start < 20 || n_relock_copies < 3 || n_close_copies < 1 || n_relocks < 10
        || n_resets < 1 || n_upsets < 100 || n_boundary_l1a < 20 || !saw_full || !saw_start_max
        || !saw_miss_max) begin
      $display("FAIL: stimulus did not reach every case");
      errors++;
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
