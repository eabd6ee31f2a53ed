// L1A sampling, event numbering and the descriptor queue of the event store.
module vae_evb_trigger
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned EVENTS = 32
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_l1a,          // pin
    input  logic                        i_run,
    input  logic      [    PHASE_W-1:0] i_phase,
    input  crossing_t                   i_crossing,
    input  logic      [   L1_LAT_W-1:0] i_l1_latency,
    input  logic      [     BUSY_W-1:0] i_busy_level,
    output logic      [    START_W-1:0] o_start_count,
    output logic                        o_copy_start,   // boundary P1
    output evb_copy_t                   o_copy,
    input  logic                        i_done,         // packet stored
    input  logic      [ EVB_SLOT_W-1:0] i_done_slot,
    input  logic      [   LENGTH_W-1:0] i_done_length,
    output logic                        o_head_valid,
    output logic                        o_head_copied,
    output logic      [ EVB_SLOT_W-1:0] o_head_slot,
    output logic      [   LENGTH_W-1:0] o_head_length,
    input  logic                        i_head_free,    // last row of the head packet read
    output logic      [OCCUPANCY_W-1:0] o_occupancy,
    output logic                        o_busy,
    output logic      [    EVENT_W-1:0] o_event_count,
    output logic                        o_l1a,          // counter events
    output logic                        o_miss,
    output logic                        o_l1a_err,
    output logic                        o_seu
);

  localparam int unsigned SLOT_BITS = $clog2(EVENTS);
  localparam int unsigned QUEUE_PTR_W = SLOT_BITS + 1;
  localparam int unsigned REGS = 10;
  localparam logic [MISS_W-1:0] MISS_MAX = '1;
  localparam logic [LENGTH_W-1:0] LENGTH_MIN = LENGTH_W'(EVENT_HEADER_WORDS + 1);

  logic [REGS-1:0] mismatch;
  logic [EVENTS-1:0] descriptor_mismatch;

  // L1A PORT REGISTER
  logic l1a_q;

  vae_tmr_reg #(
      .WIDTH(1)
  ) u_l1a (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (i_l1a),
      .o_q       (l1a_q),
      .o_mismatch(mismatch[0])
  );

  // START COUNT
  logic boundary;
  logic running_r;  // timer ran in the previous cycle
  logic [START_W-1:0] start_r;
  logic [START_W-1:0] start_inc;
  logic [START_W-1:0] start_count;

  assign boundary  = i_run && i_phase == '0;
  assign start_inc = start_r == START_W'(START_MAX) ? start_r : start_r + 1'b1;

  // The first boundary is crossing 0 and keeps the count at 0. The count follows the crossing of
  // the current cycle, boundary cycle included, because a relock boundary is known only in its
  // own cycle.
  always_comb begin
    start_count = start_r;
    if (boundary) start_count = running_r ? start_inc : '0;
  end

  vae_tmr_reg #(
      .WIDTH(START_W + 1)
  ) u_start (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       ({i_run, start_count}),
      .o_q       ({running_r, start_r}),
      .o_mismatch(mismatch[1])
  );

  assign o_start_count = start_count;

  // VALIDITY
  // Every boundary, a relock boundary included, starts a new crossing, so the flag of the old
  // crossing is ignored in the boundary cycle.
  logic taken_r;
  logic taken_nxt;
  logic l1a_valid;
  logic [QUEUE_PTR_W-1:0] head_r;
  logic [QUEUE_PTR_W-1:0] tail_r;
  logic [QUEUE_PTR_W-1:0] occupancy;
  logic accept;

  assign l1a_valid = l1a_q && i_run && !(taken_r && !boundary);
  assign taken_nxt = l1a_valid || (taken_r && !boundary);
  assign occupancy = tail_r - head_r;
  assign accept = l1a_valid && occupancy < QUEUE_PTR_W'(EVENTS);

  vae_tmr_reg #(
      .WIDTH(1)
  ) u_taken (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (taken_nxt),
      .o_q       (taken_r),
      .o_mismatch(mismatch[2])
  );

  assign o_l1a = l1a_valid;
  assign o_miss = l1a_valid && !accept;
  assign o_l1a_err = l1a_q && !l1a_valid;

  // EVENT NUMBER AND MISS FIELD
  logic [EVENT_W-1:0] event_r;
  logic [ MISS_W-1:0] miss_r;
  logic [ MISS_W-1:0] miss_nxt;

  always_comb begin
    miss_nxt = miss_r;
    if (accept) miss_nxt = '0;
    else if (miss_r != MISS_MAX) miss_nxt = miss_r + 1'b1;
  end

  vae_tmr_reg #(
      .WIDTH(EVENT_W)
  ) u_event (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (l1a_valid),
      .i_d       (event_r + 1'b1),
      .o_q       (event_r),
      .o_mismatch(mismatch[3])
  );

  vae_tmr_reg #(
      .WIDTH(MISS_W)
  ) u_miss (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (l1a_valid),
      .i_d       (miss_nxt),
      .o_q       (miss_r),
      .o_mismatch(mismatch[4])
  );

  assign o_event_count = event_r;

  // PENDING COPY
  // At most one valid L1A falls in a crossing, so one copy at most waits for its boundary. An L1A
  // sampled in a boundary cycle is loaded behind the copy that starts in that cycle.
  evb_copy_t copy_nxt;
  evb_copy_t copy_r;
  logic pending_r;
  logic pending_nxt;

  assign copy_nxt = '{
          event_number: event_r,
          miss: miss_r,
          slot: EVB_SLOT_W'(tail_r[SLOT_BITS-1:0]),
          x: i_crossing - CROSS_W'(i_l1_latency),
          latency: i_l1_latency,
          start_count: start_count,
          before_start: start_count < START_W'(i_l1_latency)
      };

  assign o_copy_start = pending_r && boundary;
  assign pending_nxt = accept || (pending_r && !boundary);

  vae_tmr_reg #(
      .WIDTH(1)
  ) u_pending (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (pending_nxt),
      .o_q       (pending_r),
      .o_mismatch(mismatch[5])
  );

  vae_tmr_reg #(
      .WIDTH($bits(evb_copy_t))
  ) u_copy (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (accept),
      .i_d       (copy_nxt),
      .o_q       (copy_r),
      .o_mismatch(mismatch[6])
  );

  assign o_copy = copy_r;

  // QUEUE POINTERS
  vae_tmr_reg #(
      .WIDTH(QUEUE_PTR_W)
  ) u_tail (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (accept),
      .i_d       (tail_r + 1'b1),
      .o_q       (tail_r),
      .o_mismatch(mismatch[7])
  );

  vae_tmr_reg #(
      .WIDTH(QUEUE_PTR_W)
  ) u_head (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_head_free),
      .i_d       (head_r + 1'b1),
      .o_q       (head_r),
      .o_mismatch(mismatch[8])
  );

  // DESCRIPTORS
  logic [EVENTS-1:0] copied;
  logic [EVENTS-1:0][LENGTH_W-1:0] length;

  for (genvar i = 0; i < EVENTS; i++) begin : g_descriptor
    logic accept_here;
    logic done_here;

    assign accept_here = accept && tail_r[SLOT_BITS-1:0] == SLOT_BITS'(i);
    assign done_here   = i_done && i_done_slot == EVB_SLOT_W'(i);

    // A new event clears its own descriptor, so an old length never reaches the readout.
    vae_tmr_reg #(
        .WIDTH(LENGTH_W + 1)
    ) u_descriptor (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (accept_here || done_here),
        .i_d       (accept_here ? '0 : {1'b1, i_done_length}),
        .o_q       ({copied[i], length[i]}),
        .o_mismatch(descriptor_mismatch[i])
    );
  end

  // HEAD
  logic [SLOT_BITS-1:0] head_slot;

  assign head_slot = head_r[SLOT_BITS-1:0];
  assign o_head_valid = occupancy != '0;
  assign o_head_copied = copied[head_slot];
  assign o_head_slot = EVB_SLOT_W'(head_slot);
  assign o_head_length = length[head_slot];
  assign o_occupancy = OCCUPANCY_W'(occupancy);

  // BUSY
  vae_tmr_reg #(
      .WIDTH(1)
  ) u_busy (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (BUSY_W'(occupancy) >= i_busy_level),
      .o_q       (o_busy),
      .o_mismatch(mismatch[9])
  );

  assign o_seu = |{mismatch, descriptor_mismatch};

  // ASSERTIONS
  logic [SLOT_BITS-1:0] done_position;
  logic [SLOT_BITS-1:0] tail_last;
  logic [EVENTS-1:0] in_queue;
  logic [EVENTS-1:0] copied_in_order;

  assign done_position = SLOT_BITS'(i_done_slot) - head_slot;
  assign tail_last = tail_r[SLOT_BITS-1:0] - 1'b1;

  // queued descriptors are copied from the head on without a gap
  always_comb begin
    for (int i = 0; i < EVENTS; i++) begin
      logic [SLOT_BITS-1:0] position;
      logic [SLOT_BITS-1:0] previous;
      position = SLOT_BITS'(i) - head_slot;
      previous = SLOT_BITS'(i) - 1'b1;
      in_queue[i] = QUEUE_PTR_W'(position) < occupancy;
      copied_in_order[i] = !in_queue[i] || !copied[i] || position == '0 || copied[previous];
    end
  end

  // Written as single expressions, so that the formal flow can read them as well.
  // verilog_format: off
  a_events: assert property (@(posedge i_clk) EVENTS inside {4, 8, 16, 32});
  a_occupancy: assert property (@(posedge i_clk)
      !i_rst_n || occupancy <= QUEUE_PTR_W'(EVENTS));
  a_start_stopped: assert property (@(posedge i_clk)
      !i_rst_n || running_r || start_r == '0);
  a_one_waiting: assert property (@(posedge i_clk)
      !i_rst_n || !accept || !pending_r || boundary);
  a_copy_slot: assert property (@(posedge i_clk)
      !i_rst_n || !pending_r || copy_r.slot == EVB_SLOT_W'(tail_last));
  a_copy_boundary: assert property (@(posedge i_clk)
      !i_rst_n || !o_copy_start || (i_run && i_phase == '0));
  a_free_copied: assert property (@(posedge i_clk)
      !i_rst_n || !i_head_free || (o_head_valid && o_head_copied));
  a_done_queued: assert property (@(posedge i_clk)
      !i_rst_n || !i_done || (32'(i_done_slot) < EVENTS
      && QUEUE_PTR_W'(done_position) < occupancy && !copied[i_done_slot[SLOT_BITS-1:0]]));
  a_done_order: assert property (@(posedge i_clk)
      !i_rst_n || !i_done || done_position == '0 || copied[SLOT_BITS'(i_done_slot) - 1'b1]);
  a_done_length: assert property (@(posedge i_clk)
      !i_rst_n || !i_done
      || (i_done_length >= LENGTH_MIN && i_done_length <= LENGTH_W'(PACKET_WORDS_MAX)));
  a_copied_in_order: assert property (@(posedge i_clk)
      !i_rst_n || &copied_in_order);
  a_busy: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || o_busy == ($past(BUSY_W'(occupancy)) >= $past(i_busy_level)));
  a_miss_cleared: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || !$past(accept) || miss_r == '0);
  // verilog_format: on

endmodule
