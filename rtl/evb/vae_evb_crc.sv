// Store row writes of a packet, closed by its CRC-32 trailer.
module vae_evb_crc
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    localparam int unsigned DATA_WORDS = PACKET_WORDS_MAX - 1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_load,
    input  logic [  EVB_SLOT_W-1:0]             i_slot,
    input  logic [    LENGTH_W-1:0]             i_length,
    input  logic [  DATA_WORDS-1:0][WORD_W-1:0] i_words,        // held through the row fetches
    output logic                                o_st_we,
    output logic [  EVB_SLOT_W-1:0]             o_st_slot,
    output logic [ STORE_ROW_W-1:0]             o_st_row,
    output logic [STORE_MACROS-1:0][WORD_W-1:0] o_st_data,
    output logic                                o_done,
    output logic [  EVB_SLOT_W-1:0]             o_done_slot,
    output logic [    LENGTH_W-1:0]             o_done_length,
    output logic                                o_seu
);

  localparam int unsigned ROW_BITS = STORE_MACROS * WORD_W;
  localparam int unsigned ROW_INDEX_W = $clog2(ROW_BITS);
  localparam int unsigned BUFFER_WORDS = STORE_ROWS * STORE_MACROS;
  localparam int unsigned FILL_W = $clog2(STORE_MACROS + 1);
  localparam int unsigned FETCH_W = 1 + 2 * STORE_ROW_W + FILL_W + EVB_SLOT_W + LENGTH_W;
  localparam logic [WORD_W-1:0] CRC32_POLY = 32'hEDB8_8320;  // reflected IEEE 802.3
  localparam logic [WORD_W-1:0] CRC32_INIT = '1;

  // CRC MATRICES
  // The register holds the reflected CRC as zlib does. Row bit 32w + b enters in stream position
  // 32w + 8(3 - b/8) + b%8, because every word goes out most significant byte first.
  function automatic logic [WORD_W-1:0] crc_shift(input logic [WORD_W-1:0] state);
    return (state >> 1) ^ (state[0] ? CRC32_POLY : '0);
  endfunction

  function automatic logic [WORD_W-1:0] crc_unshift(input logic [WORD_W-1:0] state);
    return state[WORD_W-1] ? (((state ^ CRC32_POLY) << 1) | WORD_W'(1)) : (state << 1);
  endfunction

  function automatic logic [WORD_W-1:0][ROW_BITS-1:0] row_matrix();
    logic [WORD_W-1:0][ROW_BITS-1:0] matrix;
    logic [WORD_W-1:0] column;
    for (int o = 0; o < WORD_W; o++) matrix[o] = '0;
    column = CRC32_POLY;
    for (int position = ROW_BITS - 1; position >= 0; position--) begin
      logic [ROW_INDEX_W-1:0] flat;
      flat = ROW_INDEX_W'((position / WORD_W) * WORD_W + (3 - (position % WORD_W) / 8) * 8
          + position % 8);
      for (int o = 0; o < WORD_W; o++) matrix[o][flat] = column[o];
      column = crc_shift(column);
    end
    return matrix;
  endfunction

  // entry n advances the register by n words, forwards or backwards
  function automatic logic [STORE_MACROS:0][WORD_W-1:0][WORD_W-1:0] word_steps(
      input logic backward);
    logic [STORE_MACROS:0][WORD_W-1:0][WORD_W-1:0] matrices;
    logic [WORD_W-1:0] column;
    for (int j = 0; j < WORD_W; j++) begin
      column = WORD_W'(1) << j;
      for (int n = 0; n <= STORE_MACROS; n++) begin
        for (int o = 0; o < WORD_W; o++) matrices[n][o][j] = column[o];
        for (int b = 0; b < WORD_W; b++) begin
          column = backward ? crc_unshift(column) : crc_shift(column);
        end
      end
    end
    return matrices;
  endfunction

  function automatic logic [WORD_W-1:0] apply(input logic [WORD_W-1:0][WORD_W-1:0] matrix,
                                              input logic [WORD_W-1:0] vector);
    logic [WORD_W-1:0] result;
    for (int o = 0; o < WORD_W; o++) result[o] = ^(matrix[o] & vector);
    return result;
  endfunction

  // An AND-OR pick, because an indexed read of a constant table is turned into a ROM that the
  // flow's memory check refuses.
  function automatic logic [WORD_W-1:0][WORD_W-1:0] pick(
      input logic [STORE_MACROS:0][WORD_W-1:0][WORD_W-1:0] matrices,
      input logic [FILL_W-1:0] index);
    logic [WORD_W-1:0][WORD_W-1:0] matrix;
    matrix = '0;
    for (int n = 0; n <= STORE_MACROS; n++) begin
      matrix |= matrices[n] & {(WORD_W * WORD_W) {index == FILL_W'(n)}};
    end
    return matrix;
  endfunction

  localparam logic [WORD_W-1:0][ROW_BITS-1:0] ROW_MATRIX = row_matrix();
  localparam logic [STORE_MACROS:0][WORD_W-1:0][WORD_W-1:0] FORWARD = word_steps(1'b0);
  localparam logic [STORE_MACROS:0][WORD_W-1:0][WORD_W-1:0] BACKWARD = word_steps(1'b1);

  // ROW FETCH
  logic fetch_active;
  logic [STORE_ROW_W-1:0] fetch_row;
  logic [STORE_ROW_W-1:0] fetch_last;
  logic [FILL_W-1:0] fetch_fill;  // packet words in the last row, trailer excluded
  logic [EVB_SLOT_W-1:0] fetch_slot;
  logic [LENGTH_W-1:0] fetch_length;
  logic fetch_seu;
  logic [STORE_ROW_W-1:0] last_row;
  logic [FILL_W-1:0] last_fill;
  logic fetch_load;
  logic [FETCH_W-1:0] fetch_nxt;

  // rows are ceil(length / 10), found by comparison
  always_comb begin
    last_row = '0;
    for (int r = 1; r < STORE_ROWS; r++) begin
      if (32'(i_length) > r * STORE_MACROS) last_row = STORE_ROW_W'(r);
    end
    last_fill = FILL_W'(32'(i_length) - 1 - STORE_MACROS * 32'(last_row));
  end

  assign fetch_load = i_load || fetch_active;

  always_comb begin
    if (i_load) fetch_nxt = {1'b1, STORE_ROW_W'(0), last_row, last_fill, i_slot, i_length};
    else begin
      fetch_nxt = {
        fetch_row != fetch_last,
        fetch_row + STORE_ROW_W'(1),
        fetch_last,
        fetch_fill,
        fetch_slot,
        fetch_length
      };
    end
  end

  vae_tmr_reg #(
      .WIDTH(FETCH_W)
  ) u_fetch (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (fetch_load),
      .i_d       (fetch_nxt),
      .o_q       ({fetch_active, fetch_row, fetch_last, fetch_fill, fetch_slot, fetch_length}),
      .o_mismatch(fetch_seu)
  );

  logic [BUFFER_WORDS-1:0][WORD_W-1:0] padded;
  logic [STORE_MACROS-1:0][WORD_W-1:0] row_words;
  logic [WORD_W-1:0] row_crc;

  // The packet stays on i_words from the cycle after the load until its last row is fetched, and
  // the words of its rows are zero from the trailer on. Rows after the last are never fetched.
  assign padded = (BUFFER_WORDS * WORD_W)'(i_words);
  assign row_words = padded[32'(fetch_row)*STORE_MACROS+:STORE_MACROS];

  // register step of the whole row from zero, trailing empty words included
  always_comb begin
    for (int o = 0; o < WORD_W; o++) row_crc[o] = ^(ROW_MATRIX[o] & row_words);
  end

  // WRITE STAGE
  logic write_valid;
  logic [STORE_ROW_W-1:0] write_row;
  logic write_last;
  logic [FILL_W-1:0] write_fill;
  logic [EVB_SLOT_W-1:0] write_slot;
  logic [LENGTH_W-1:0] write_length;
  logic write_seu;
  logic fetch_is_last;
  logic [FILL_W-1:0] row_fill;

  assign fetch_is_last = fetch_row == fetch_last;
  assign row_fill = fetch_is_last ? fetch_fill : FILL_W'(STORE_MACROS);

  vae_tmr_reg #(
      .WIDTH(2 + STORE_ROW_W + FILL_W + EVB_SLOT_W + LENGTH_W)
  ) u_write (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       ({fetch_active, fetch_row, fetch_is_last, row_fill, fetch_slot, fetch_length}),
      .o_q       ({write_valid, write_row, write_last, write_fill, write_slot, write_length}),
      .o_mismatch(write_seu)
  );

  logic [STORE_MACROS-1:0][WORD_W-1:0] row_r;
  logic [WORD_W-1:0] row_crc_r;

  always_ff @(posedge i_clk) begin
    if (fetch_active) begin
      row_r <= row_words;
      row_crc_r <= row_crc;
    end
  end

  // CRC AND TRAILER
  // The zero words after the last packet word are stepped back out of the row's part, and the
  // register then advances by the packet words alone.
  logic [WORD_W-1:0] crc_r;
  logic [WORD_W-1:0] crc_seed;
  logic [WORD_W-1:0] crc_kept;
  logic [WORD_W-1:0] crc_added;
  logic [WORD_W-1:0] crc_nxt;
  logic [STORE_MACROS-1:0][WORD_W-1:0] data_nxt;

  assign crc_seed  = (write_row == '0) ? CRC32_INIT : crc_r;
  assign crc_kept  = apply(pick(FORWARD, write_fill), crc_seed);
  assign crc_added = apply(pick(BACKWARD, FILL_W'(STORE_MACROS) - write_fill), row_crc_r);
  assign crc_nxt   = crc_kept ^ crc_added;

  always_comb begin
    data_nxt = row_r;
    if (write_last) data_nxt[write_fill] = ~crc_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (write_valid) begin
      crc_r <= crc_nxt;
      o_st_data <= data_nxt;
    end
  end

  // STORE PORT
  logic output_seu;

  vae_tmr_reg #(
      .WIDTH(2 + EVB_SLOT_W + STORE_ROW_W + LENGTH_W)
  ) u_output (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       ({write_valid, write_valid && write_last, write_slot, write_row, write_length}),
      .o_q       ({o_st_we, o_done, o_st_slot, o_st_row, o_done_length}),
      .o_mismatch(output_seu)
  );

  assign o_done_slot = o_st_slot;
  assign o_seu = fetch_seu | write_seu | output_seu;

  // ASSERTIONS
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |-> !fetch_active || fetch_is_last);
  a_length_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |-> (32'(i_length) >= EVENT_HEADER_WORDS + 1) && (32'(i_length) <= PACKET_WORDS_MAX));
  a_trailer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_valid && write_last |-> row_r[write_fill] == '0);
  // verilog_format: off
  a_rows_in_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_st_we && !o_done |=> o_st_we && (o_st_row == $past(o_st_row) + STORE_ROW_W'(1))
      && (o_st_slot == $past(o_st_slot)));
  // verilog_format: on
  a_done_last_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> o_st_we && (32'(o_st_row) * STORE_MACROS < 32'(o_done_length))
      && (32'(o_done_length) <= (32'(o_st_row) + 1) * STORE_MACROS));

endmodule
