// L1A sampling, event numbering and the descriptor queue of the event store.
module vae_evb_trigger
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned EVENTS = 32
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_l1a,           // pin
    input  logic                        i_run,
    input  logic      [    PHASE_W-1:0] i_phase,
    input  crossing_t                   i_crossing,
    input  logic      [   L1_LAT_W-1:0] i_l1_latency,
    input  logic      [     BUSY_W-1:0] i_busy_level,
    output logic      [    START_W-1:0] o_start_count,
    output logic                        o_copy_start,    // boundary P1
    output evb_copy_t                   o_copy,
    input  logic                        i_done,          // packet stored
    input  logic      [ EVB_SLOT_W-1:0] i_done_slot,
    input  logic      [   LENGTH_W-1:0] i_done_length,
    output logic                        o_head_valid,
    output logic                        o_head_copied,
    output logic      [ EVB_SLOT_W-1:0] o_head_slot,
    output logic      [   LENGTH_W-1:0] o_head_length,
    input  logic                        i_head_free,     // last row of the head packet read
    output logic      [OCCUPANCY_W-1:0] o_occupancy,
    output logic                        o_busy,
    output logic      [    EVENT_W-1:0] o_event_count,
    output logic                        o_l1a,           // counter events
    output logic                        o_miss,
    output logic                        o_l1a_err,
    output logic                        o_seu
);
endmodule
