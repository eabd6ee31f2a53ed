// Proof harness for the event buffer trigger: queue order and the L1A account.
module fv_evb_queue
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned PROPERTY = 0  // 0 queue order, 1 L1A account
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_l1a,
    input logic                     i_run,
    input logic      [ PHASE_W-1:0] i_phase,
    input crossing_t                i_crossing,
    input logic      [L1_LAT_W-1:0] i_l1_latency,
    input logic      [  BUSY_W-1:0] i_busy_level,
    input logic                     i_done,
    input logic      [LENGTH_W-1:0] i_done_length,
    input logic                     i_head_free
);

  localparam int unsigned EVENTS = 4;
  localparam int unsigned SLOT_BITS = 2;
  localparam int unsigned SEQ_W = 4;

  logic [EVB_SLOT_W-1:0] done_slot;
  logic copy_start;
  evb_copy_t copy;
  logic head_valid;
  logic head_copied;
  logic [EVB_SLOT_W-1:0] head_slot;
  logic [LENGTH_W-1:0] head_length;
  logic [OCCUPANCY_W-1:0] occupancy;
  logic [EVENT_W-1:0] event_count;
  logic l1a_event;
  logic miss_event;
  logic l1a_err_event;
  logic seu;

  vae_evb_trigger #(
      .EVENTS(EVENTS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_l1a        (i_l1a),
      .i_run        (i_run),
      .i_phase      (i_phase),
      .i_crossing   (i_crossing),
      .i_l1_latency (i_l1_latency),
      .i_busy_level (i_busy_level),
      .o_start_count(),
      .o_copy_start (copy_start),
      .o_copy       (copy),
      .i_done       (i_done),
      .i_done_slot  (done_slot),
      .i_done_length(i_done_length),
      .o_head_valid (head_valid),
      .o_head_copied(head_copied),
      .o_head_slot  (head_slot),
      .o_head_length(head_length),
      .i_head_free  (i_head_free),
      .o_occupancy  (occupancy),
      .o_busy       (),
      .o_event_count(event_count),
      .o_l1a        (l1a_event),
      .o_miss       (miss_event),
      .o_l1a_err    (l1a_err_event),
      .o_seu        (seu)
  );

  // SEQUENCE NUMBERS
  // Accepted events are numbered in order of acceptance, and each stage counts the events that
  // have passed it: accepted, copy started, stored and freed.
  logic first_r = 1'b1;
  logic accepted;
  logic [SEQ_W-1:0] accepted_count;
  logic [SEQ_W-1:0] started_count;
  logic [SEQ_W-1:0] stored_count;
  logic [SEQ_W-1:0] freed_count;
  logic [EVENTS-1:0][EVENT_W-1:0] tag_event;
  logic [EVENTS-1:0][MISS_W-1:0] tag_miss;
  logic [EVENTS-1:0][EVB_SLOT_W-1:0] tag_slot;
  logic [EVENTS-1:0][LENGTH_W-1:0] tag_length;
  logic [MISS_W-1:0] misses;  // since the last accepted event, saturating

  assign accepted = l1a_event && !miss_event;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      accepted_count <= '0;
      started_count <= '0;
      stored_count <= '0;
      freed_count <= '0;
      tag_event <= '0;
      tag_miss <= '0;
      tag_slot <= '0;
      tag_length <= '0;
      misses <= '0;
    end else begin
      if (accepted) begin
        tag_event[accepted_count[SLOT_BITS-1:0]] <= event_count;
        tag_miss[accepted_count[SLOT_BITS-1:0]] <= misses;
        accepted_count <= accepted_count + 1'b1;
        misses <= '0;
      end else if (miss_event && misses != '1) begin
        misses <= misses + 1'b1;
      end
      if (copy_start) begin
        tag_slot[started_count[SLOT_BITS-1:0]] <= copy.slot;
        started_count <= started_count + 1'b1;
      end
      if (i_done) begin
        tag_length[stored_count[SLOT_BITS-1:0]] <= i_done_length;
        stored_count <= stored_count + 1'b1;
      end
      if (i_head_free) freed_count <= freed_count + 1'b1;
    end
  end

  // ENVIRONMENT
  // The copy reports its events in order of acceptance, each after its copy start, and the
  // readout frees only a stored head packet.
  assign done_slot = tag_slot[stored_count[SLOT_BITS-1:0]];

  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (!i_done || stored_count != started_count);
    assume (!i_head_free || (head_valid && head_copied));
  end

  // REFERENCE VALIDITY
  logic sampled_r;
  logic taken_r;
  logic boundary;
  logic valid;
  logic [EVENT_W-1:0] valid_count;
  logic [EVENT_W-1:0] missed_count;
  logic [EVENT_W-1:0] released_count;

  assign boundary = i_run && (i_phase == '0);
  assign valid = sampled_r && i_run && !(taken_r && !boundary);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sampled_r <= 1'b0;
      taken_r <= 1'b0;
      valid_count <= '0;
      missed_count <= '0;
      released_count <= '0;
    end else begin
      sampled_r <= i_l1a;
      taken_r   <= valid || (taken_r && !boundary);
      if (valid) valid_count <= valid_count + 1'b1;
      if (miss_event) missed_count <= missed_count + 1'b1;
      if (i_head_free) released_count <= released_count + 1'b1;
    end
  end

  // PROPERTIES
  logic [SEQ_W-1:0] queued;
  logic [SLOT_BITS-1:0] head_index;
  logic [SLOT_BITS-1:0] start_index;
  logic [EVENT_W-1:0] accounted;

  assign queued = accepted_count - freed_count;
  assign head_index = freed_count[SLOT_BITS-1:0];
  assign start_index = started_count[SLOT_BITS-1:0];
  assign accounted = EVENT_W'(occupancy) + released_count + missed_count;

  always_comb begin
    if (!first_r && i_rst_n) begin
      if (PROPERTY == 0) begin
        // (1) no accepted event is lost, duplicated or reordered
        assert (SEQ_W'(occupancy) == queued);
        assert (queued <= SEQ_W'(EVENTS));
        assert (head_valid == (queued != '0));
        assert (!accepted || copy_start || started_count == accepted_count);
        if (copy_start) begin
          assert (started_count != accepted_count);
          assert (copy.event_number == tag_event[start_index]);
          assert (copy.miss == tag_miss[start_index]);
          assert (copy.slot == EVB_SLOT_W'(start_index));
        end
        if (head_valid) begin
          assert (head_slot == EVB_SLOT_W'(head_index));
          assert (freed_count == started_count || head_slot == tag_slot[head_index]);
          assert (head_copied == (stored_count != freed_count));
          if (head_copied) assert (head_length == tag_length[head_index]);
        end
      end else begin
        // (2) accepted plus missed equals the valid L1As
        assert (l1a_event == valid);
        assert (l1a_err_event == (sampled_r && !valid));
        assert (!miss_event || l1a_event);
        assert (event_count == valid_count);
        assert (accounted == valid_count);
      end
    end
  end

  // STATE INVARIANTS
  // The reference validity follows the trigger's own sampled L1A and crossing flag, which the
  // induction step of the account needs. The register copies agree only because no upset is
  // injected in the proof.
  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (!seu);
      assert (sampled_r == u_dut.l1a_q);
      assert (taken_r == u_dut.taken_r);
      assert (occupancy <= OCCUPANCY_W'(EVENTS));
    end
  end

endmodule
