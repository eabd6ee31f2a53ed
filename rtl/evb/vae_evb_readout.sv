// Packet readout from the event store onto the output stream.
module vae_evb_readout
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned EVENTS = 32
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_head_valid,
    input  logic                                 i_head_copied,
    input  logic [   EVB_SLOT_W-1:0]             i_head_slot,
    input  logic [     LENGTH_W-1:0]             i_head_length,
    output logic                                 o_head_free,
    input  logic                                 i_store_write,   // a copy writes a row
    output logic                                 o_re,
    output logic [   EVB_SLOT_W-1:0]             o_rslot,
    output logic [  STORE_ROW_W-1:0]             o_rrow,
    input  logic [ STORE_MACROS-1:0][WORD_W-1:0] i_rdata,
    input  logic [ STORE_MACROS-1:0]             i_rsbe,
    input  logic [ STORE_MACROS-1:0]             i_rdbe,
    output logic [       WORD_W-1:0]             o_ro_data,
    output logic                                 o_ro_valid,
    output logic                                 o_ro_last,
    input  logic                                 i_ro_ready,
    output logic [STORE_COUNT_W-1:0]             o_store_corr,
    output logic [STORE_COUNT_W-1:0]             o_store_uncorr,
    output logic                                 o_seu
);

  localparam int unsigned BUFFER_W = $clog2(READ_BUFFER_WORDS + 1);
  localparam int unsigned ROW_WORDS_W = $clog2(STORE_MACROS + 1);
  localparam int unsigned REGS = 7;

  // STATE
  logic [STORE_ROW_W-1:0] row_r;  // next row of the head packet
  logic [STORE_ROW_W-1:0] row_nxt;
  logic [LENGTH_W-1:0] left_r;  // words of the head packet not yet read, once row_r is above 0
  logic [LENGTH_W-1:0] left_nxt;
  logic [ROW_WORDS_W-1:0] flight_r;  // words of the row read in the cycle before
  logic [ROW_WORDS_W-1:0] flight_nxt;
  logic flight_last_r;  // that row ends its packet
  logic flight_last_nxt;
  logic [BUFFER_W-1:0] fill_r;
  logic [BUFFER_W-1:0] fill_nxt;
  logic [BUFFER_W-1:0] write_ptr_r;
  logic [BUFFER_W-1:0] write_ptr_nxt;
  logic [BUFFER_W-1:0] read_ptr_r;
  logic [BUFFER_W-1:0] read_ptr_nxt;
  logic [READ_BUFFER_WORDS-1:0] last_r;  // last-word flag of each buffer entry
  logic [READ_BUFFER_WORDS-1:0] last_nxt;
  logic out_valid_r;
  logic out_valid_nxt;
  logic out_last_r;
  logic out_last_nxt;
  logic skid_valid_r;
  logic skid_valid_nxt;
  logic skid_last_r;
  logic skid_last_nxt;
  logic [REGS-1:0] mismatch;

  logic [READ_BUFFER_WORDS-1:0][WORD_W-1:0] buffer_r;
  logic [WORD_W-1:0] out_data_r;
  logic [WORD_W-1:0] out_data_nxt;
  logic [WORD_W-1:0] skid_data_r;

  // READ REQUEST
  logic [LENGTH_W-1:0] remaining;
  logic last_row;
  logic [ROW_WORDS_W-1:0] row_words;
  logic [BUFFER_W:0] space;
  logic read;

  assign remaining = row_r == '0 ? i_head_length : left_r;
  assign last_row = remaining <= LENGTH_W'(STORE_MACROS);
  assign row_words = last_row ? ROW_WORDS_W'(remaining) : ROW_WORDS_W'(STORE_MACROS);
  assign space = (BUFFER_W + 1)'(READ_BUFFER_WORDS) - (BUFFER_W + 1)'(fill_r)
      - (BUFFER_W + 1)'(flight_r);
  assign read = i_head_valid && i_head_copied && !i_store_write
      && (BUFFER_W + 1)'(row_words) <= space;

  assign o_re = read;
  assign o_rslot = i_head_slot;
  assign o_rrow = row_r;
  assign o_head_free = read && last_row;

  assign row_nxt = last_row ? '0 : row_r + 1'b1;
  assign left_nxt = remaining - LENGTH_W'(STORE_MACROS);
  assign flight_nxt = read ? row_words : '0;
  assign flight_last_nxt = read && last_row;

  // ROW ARRIVAL
  // The store output is valid only in the cycle after a read, and only the first flight_r macros
  // carry words of that row.
  logic [STORE_MACROS-1:0] arrived;
  logic [STORE_MACROS-1:0][WORD_W-1:0] word;

  for (genvar k = 0; k < STORE_MACROS; k++) begin : g_arrival
    assign arrived[k] = ROW_WORDS_W'(k) < flight_r;
    assign word[k] = i_rdbe[k] ? '0 : i_rdata[k];
  end

  assign o_store_corr   = STORE_COUNT_W'($countones(i_rsbe & arrived));
  assign o_store_uncorr = STORE_COUNT_W'($countones(i_rdbe & arrived));

  // BUFFER WRITE
  // Entry e takes word (e - write_ptr_r) mod READ_BUFFER_WORDS of the arriving row.
  logic [READ_BUFFER_WORDS-1:0] entry_we;
  logic [READ_BUFFER_WORDS-1:0][ROW_WORDS_W-1:0] entry_word;

  for (genvar e = 0; e < READ_BUFFER_WORDS; e++) begin : g_entry
    logic [BUFFER_W-1:0] offset;

    assign offset = BUFFER_W'(e) >= write_ptr_r ? BUFFER_W'(e) - write_ptr_r
        : BUFFER_W'(e + READ_BUFFER_WORDS) - write_ptr_r;
    assign entry_we[e] = offset < BUFFER_W'(flight_r);
    assign entry_word[e] = ROW_WORDS_W'(offset);
    assign last_nxt[e] = entry_we[e] ? flight_last_r && offset == BUFFER_W'(flight_r - 1'b1)
        : last_r[e];

    always_ff @(posedge i_clk) begin
      if (entry_we[e]) buffer_r[e] <= word[entry_word[e]];
    end
  end

  // BUFFER READ
  logic give;
  logic [WORD_W-1:0] give_data;
  logic give_last;
  logic [BUFFER_W:0] write_sum;

  assign give = fill_r != '0 && !skid_valid_r;
  assign give_data = buffer_r[read_ptr_r];
  assign give_last = last_r[read_ptr_r];

  assign fill_nxt = fill_r - BUFFER_W'(give) + BUFFER_W'(flight_r);
  assign write_sum = (BUFFER_W + 1)'(write_ptr_r) + (BUFFER_W + 1)'(flight_r);
  assign write_ptr_nxt = write_sum >= (BUFFER_W + 1)'(READ_BUFFER_WORDS)
      ? BUFFER_W'(write_sum - (BUFFER_W + 1)'(READ_BUFFER_WORDS)) : BUFFER_W'(write_sum);
  assign read_ptr_nxt = read_ptr_r == BUFFER_W'(READ_BUFFER_WORDS - 1) ? '0 : read_ptr_r + 1'b1;

  // OUTPUT STAGE
  // The skid register fills only while the output register is full and not taken, and the
  // buffer gives nothing while it is full, so its word always moves on before another one.
  logic out_load;

  assign out_load = !out_valid_r || i_ro_ready;

  always_comb begin
    out_valid_nxt  = out_valid_r;
    out_last_nxt   = out_last_r;
    out_data_nxt   = out_data_r;
    skid_valid_nxt = skid_valid_r;
    skid_last_nxt  = skid_last_r;
    if (out_load) begin
      out_valid_nxt  = skid_valid_r || give;
      out_last_nxt   = skid_valid_r ? skid_last_r : give && give_last;
      out_data_nxt   = skid_valid_r ? skid_data_r : give ? give_data : '0;
      skid_valid_nxt = 1'b0;
    end else if (give) begin
      skid_valid_nxt = 1'b1;
      skid_last_nxt  = give_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_data_r <= '0;
    else out_data_r <= out_data_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!out_load && give) skid_data_r <= give_data;
  end

  assign o_ro_data  = out_data_r;
  assign o_ro_valid = out_valid_r;
  assign o_ro_last  = out_last_r;

  // TRIPLICATED CONTROL
  vae_tmr_reg #(
      .WIDTH(STORE_ROW_W + LENGTH_W)
  ) u_row (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (read),
      .i_d       ({row_nxt, left_nxt}),
      .o_q       ({row_r, left_r}),
      .o_mismatch(mismatch[0])
  );

  vae_tmr_reg #(
      .WIDTH(ROW_WORDS_W + 1)
  ) u_flight (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       ({flight_nxt, flight_last_nxt}),
      .o_q       ({flight_r, flight_last_r}),
      .o_mismatch(mismatch[1])
  );

  vae_tmr_reg #(
      .WIDTH(BUFFER_W)
  ) u_fill (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (fill_nxt),
      .o_q       (fill_r),
      .o_mismatch(mismatch[2])
  );

  vae_tmr_reg #(
      .WIDTH(BUFFER_W)
  ) u_write_ptr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (write_ptr_nxt),
      .o_q       (write_ptr_r),
      .o_mismatch(mismatch[3])
  );

  vae_tmr_reg #(
      .WIDTH(BUFFER_W)
  ) u_read_ptr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (give),
      .i_d       (read_ptr_nxt),
      .o_q       (read_ptr_r),
      .o_mismatch(mismatch[4])
  );

  vae_tmr_reg #(
      .WIDTH(READ_BUFFER_WORDS)
  ) u_last (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (last_nxt),
      .o_q       (last_r),
      .o_mismatch(mismatch[5])
  );

  vae_tmr_reg #(
      .WIDTH(4)
  ) u_out (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       ({out_valid_nxt, out_last_nxt, skid_valid_nxt, skid_last_nxt}),
      .o_q       ({out_valid_r, out_last_r, skid_valid_r, skid_last_r}),
      .o_mismatch(mismatch[6])
  );

  assign o_seu = |mismatch;

  // ASSERTIONS
  logic [BUFFER_W-1:0] ptr_distance;

  assign ptr_distance = write_ptr_r >= read_ptr_r ? write_ptr_r - read_ptr_r
      : BUFFER_W'(32'(write_ptr_r) + READ_BUFFER_WORDS - 32'(read_ptr_r));

  // verilog_format: off
  a_buffer_bound: assert property (@(posedge i_clk)
      !i_rst_n || 32'(fill_r) + 32'(flight_r) <= READ_BUFFER_WORDS);
  a_pointer_range: assert property (@(posedge i_clk)
      !i_rst_n || (32'(write_ptr_r) < READ_BUFFER_WORDS && 32'(read_ptr_r) < READ_BUFFER_WORDS));
  a_pointer_fill: assert property (@(posedge i_clk)
      !i_rst_n || ptr_distance == (32'(fill_r) == READ_BUFFER_WORDS ? '0 : fill_r));
  a_flight_size: assert property (@(posedge i_clk)
      !i_rst_n || 32'(flight_r) <= STORE_MACROS);
  a_row_range: assert property (@(posedge i_clk)
      !i_rst_n || 32'(row_r) < STORE_ROWS);
  a_skid_behind_out: assert property (@(posedge i_clk)
      !i_rst_n || !skid_valid_r || out_valid_r);
  a_read_copied: assert property (@(posedge i_clk)
      !i_rst_n || !o_re || (i_head_valid && i_head_copied && !i_store_write));
  a_free_on_read: assert property (@(posedge i_clk)
      !i_rst_n || !o_head_free || o_re);
  a_head_length: assert property (@(posedge i_clk)
      !i_rst_n || !i_head_valid || !i_head_copied
      || (i_head_length >= LENGTH_W'(EVENT_HEADER_WORDS + 1)
          && 32'(i_head_length) <= PACKET_WORDS_MAX));
  a_head_slot: assert property (@(posedge i_clk)
      !i_rst_n || !i_head_valid || 32'(i_head_slot) < EVENTS);
  a_stream_hold: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || !$past(o_ro_valid) || $past(i_ro_ready)
      || (o_ro_valid && o_ro_data == $past(o_ro_data) && o_ro_last == $past(o_ro_last)));
  a_reset_outputs: assert property (@(posedge i_clk)
      !i_rst_n || $past(i_rst_n) || (!o_ro_valid && !o_ro_last && o_ro_data == '0));
  // verilog_format: on

endmodule
