// APB3 completer handshake shared by the blocks' register decoders.
module vae_apb_completer #(
    parameter int unsigned DECODE_W = 1,   // block decode word, held from setup to completion
    parameter int unsigned ADDR_W   = 12,
    parameter int unsigned DATA_W   = 32
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    // APB
    input  logic                i_psel,
    input  logic                i_penable,
    input  logic                i_pwrite,
    input  logic [  ADDR_W-1:0] i_paddr,
    input  logic [  DATA_W-1:0] i_pwdata,
    output logic [  DATA_W-1:0] o_prdata,
    output logic                o_pready,
    output logic                o_pslverr,
    // setup phase
    input  logic [DECODE_W-1:0] i_decode,
    input  logic                i_decode_error,
    input  logic [  DATA_W-1:0] i_read_data,
    // access phase
    output logic [DECODE_W-1:0] o_decode,
    input  logic                i_stall,         // holds a write without a decode error
    input  logic                i_write_error,   // refuses a write
    output logic                o_write,
    output logic                o_mismatch
);

  typedef struct packed {
    logic valid;
    logic write;
    logic error;
    logic [DECODE_W-1:0] decode;
  } transfer_t;

  transfer_t transfer_nxt;
  transfer_t transfer_r;
  transfer_t transfer_load;
  logic setup;
  logic access;
  logic stall;
  logic error;
  logic complete;
  logic orphan;
  logic ready_q;
  logic [1:0] mismatch;
  logic [DATA_W-1:0] read_r;

  // SETUP
  assign setup = i_rst_n && i_psel && !i_penable;
  assign transfer_nxt = '{
          valid: 1'b1,
          write: i_pwrite,
          error: i_decode_error,
          decode: i_decode
      };

  // Sampled in the setup phase, so every read completes in its first access cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_r <= '0;
    else if (setup) read_r <= i_decode_error ? '0 : i_read_data;
  end

  // ACCESS
  assign access = i_psel && i_penable && transfer_r.valid;
  assign error = transfer_r.error || (transfer_r.write && i_write_error);
  assign stall = i_stall && transfer_r.write && !transfer_r.error;
  assign complete = ready_q && access && !stall;

  always_comb begin
    transfer_load = transfer_r;
    if (complete) transfer_load.valid = 1'b0;
    if (setup) transfer_load = transfer_nxt;
  end

  vae_tmr_reg #(
      .WIDTH($bits(transfer_t))
  ) u_decode (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (transfer_load),
      .o_q       (transfer_r),
      .o_mismatch(mismatch[0])
  );

  // PREADY may follow PSEL and PENABLE within the access cycle, but never the reset pin. It drops
  // from the cycle after the first reset edge and stays low in the first cycle after reset.
  vae_tmr_reg #(
      .WIDTH(1)
  ) u_ready (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (1'b1),
      .o_q       (ready_q),
      .o_mismatch(mismatch[1])
  );

  // OUTPUTS
  // An access phase with no transfer behind it was cut by a reset, or set up during one. It
  // completes with PSLVERR so that the requester knows it was not carried out.
  assign orphan     = i_psel && i_penable && !transfer_r.valid;

  assign o_pready   = ready_q && !(access && stall);
  assign o_pslverr  = ready_q && ((complete && error) || orphan);
  assign o_prdata   = read_r;
  assign o_decode   = transfer_r.decode;
  assign o_write    = complete && transfer_r.write && !error;
  assign o_mismatch = |mismatch;

  // ASSERTIONS
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> i_psel && i_penable);
  a_stable_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup || (access && stall) |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ));
  a_error_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> !o_write);
  a_error_no_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && (transfer_r.error || !transfer_r.write) |-> o_pready);
  // The first reset cycle may still complete an access, so PREADY is checked from the second.
  a_pready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_pready);

endmodule
