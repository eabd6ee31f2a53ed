// The stream holds its word under backpressure, and only rows of copied packets reach it.
module fv_evb_stream
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned EVENTS = 4
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_head_valid,
    input logic                                i_head_copied,
    input logic [  EVB_SLOT_W-1:0]             i_head_slot,
    input logic [    LENGTH_W-1:0]             i_head_length,
    input logic                                i_store_write,
    input logic [STORE_MACROS-1:0][WORD_W-1:0] i_rdata,
    input logic [STORE_MACROS-1:0]             i_rsbe,
    input logic                                i_ro_ready
);

  localparam int unsigned MARK_BIT = WORD_W - 1;

  logic head_free;
  logic re;
  logic [STORE_MACROS-1:0][WORD_W-1:0] rdata;
  logic [WORD_W-1:0] ro_data;
  logic ro_valid;
  logic ro_last;

  vae_evb_readout #(
      .EVENTS(EVENTS)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_head_valid  (i_head_valid),
      .i_head_copied (i_head_copied),
      .i_head_slot   (i_head_slot),
      .i_head_length (i_head_length),
      .o_head_free   (head_free),
      .i_store_write (i_store_write),
      .o_re          (re),
      .o_rslot       (),
      .o_rrow        (),
      .i_rdata       (rdata),
      .i_rsbe        (i_rsbe),
      .i_rdbe        ('0),
      .o_ro_data     (ro_data),
      .o_ro_valid    (ro_valid),
      .o_ro_last     (ro_last),
      .i_ro_ready    (i_ro_ready),
      .o_store_corr  (),
      .o_store_uncorr(),
      .o_seu         ()
  );

  // RESET
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // DESCRIPTOR QUEUE
  // The trigger keeps the head until the readout frees it, and its copied bit never clears.
  logic head_valid_r;
  logic head_copied_r;
  logic [EVB_SLOT_W-1:0] head_slot_r;
  logic [LENGTH_W-1:0] head_length_r;
  logic head_free_r;
  logic rst_n_r;

  always_ff @(posedge i_clk) begin
    head_valid_r <= i_head_valid;
    head_copied_r <= i_head_copied;
    head_slot_r <= i_head_slot;
    head_length_r <= i_head_length;
    head_free_r <= head_free;
    rst_n_r <= i_rst_n;
  end

  always_comb begin
    if (i_head_valid) assume (32'(i_head_slot) < EVENTS);
    if (i_head_valid && i_head_copied)
      assume (i_head_length >= LENGTH_W'(3) && 32'(i_head_length) <= PACKET_WORDS_MAX);
    if (!first_r && rst_n_r && i_rst_n && head_valid_r && !head_free_r) begin
      assume (i_head_valid && i_head_slot == head_slot_r);
      if (head_copied_r) assume (i_head_copied && i_head_length == head_length_r);
    end
  end

  // STORE STUB
  // Every word out of the stub carries a mark that is set only when the cycle before read a row
  // of a copied packet. The stub never reports a double-bit error, because that word would be
  // sent as zero and lose its mark.
  logic copied_read_r;

  always_ff @(posedge i_clk) copied_read_r <= re && i_head_valid && i_head_copied;

  for (genvar k = 0; k < STORE_MACROS; k++) begin : g_stub
    assign rdata[k] = {copied_read_r, i_rdata[k][MARK_BIT-1:0]};
  end

  // STREAM HOLD
  logic ro_valid_r;
  logic ro_ready_r;
  logic [WORD_W-1:0] ro_data_r;
  logic ro_last_r;

  always_ff @(posedge i_clk) begin
    ro_valid_r <= ro_valid;
    ro_ready_r <= i_ro_ready;
    ro_data_r  <= ro_data;
    ro_last_r  <= ro_last;
  end

  always_comb begin
    if (!first_r && rst_n_r && i_rst_n && ro_valid_r && !ro_ready_r) begin
      assert (ro_valid);
      assert (ro_data == ro_data_r);
      assert (ro_last == ro_last_r);
    end
  end

  // COPIED BEFORE READ
  always_comb begin
    if (i_rst_n && !first_r) begin
      if (re) assert (i_head_valid && i_head_copied);
      if (ro_valid) assert (ro_data[MARK_BIT]);
    end
  end

  // REACHABILITY
  always_comb begin
    if (i_rst_n && !first_r) begin
      cover (ro_valid && ro_last && i_ro_ready);
      cover (u_dut.skid_valid_r && ro_valid && !i_ro_ready && ro_valid_r && !ro_ready_r);
      cover (re && !head_free && u_dut.fill_r != '0);
    end
  end

  // INDUCTION STRENGTHENING
  // Buffer contents and counters, stated over the readout's own registers.
  localparam int unsigned BUFFER_W = $clog2(READ_BUFFER_WORDS + 1);

  logic [READ_BUFFER_WORDS-1:0] held;
  logic [READ_BUFFER_WORDS-1:0] marked;

  for (genvar e = 0; e < READ_BUFFER_WORDS; e++) begin : g_entry
    logic [BUFFER_W-1:0] position;

    assign position = BUFFER_W'(e) >= u_dut.read_ptr_r ? BUFFER_W'(e) - u_dut.read_ptr_r
        : BUFFER_W'(e + READ_BUFFER_WORDS) - u_dut.read_ptr_r;
    assign held[e] = position < u_dut.fill_r;
    assign marked[e] = u_dut.buffer_r[e][MARK_BIT];
  end

  always_comb begin
    if (i_rst_n && !first_r) begin
      assert (32'(u_dut.fill_r) + 32'(u_dut.flight_r) <= READ_BUFFER_WORDS);
      assert (32'(u_dut.read_ptr_r) < READ_BUFFER_WORDS);
      assert (32'(u_dut.write_ptr_r) < READ_BUFFER_WORDS);
      assert ((32'(u_dut.write_ptr_r) + READ_BUFFER_WORDS - 32'(u_dut.read_ptr_r))
          % READ_BUFFER_WORDS == 32'(u_dut.fill_r) % READ_BUFFER_WORDS);
      assert (u_dut.flight_r == '0 || copied_read_r);
      assert (!u_dut.skid_valid_r || u_dut.out_valid_r);
      assert (!u_dut.skid_valid_r || u_dut.skid_data_r[MARK_BIT]);
      assert ((held & ~marked) == '0);
    end
  end

endmodule
