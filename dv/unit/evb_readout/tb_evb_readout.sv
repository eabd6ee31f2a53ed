// Event store and readout against a cycle model of the readout rules.
module tb_evb_readout;
  import vae_pkg::*;
  import vae_evb_pkg::*;

  parameter int unsigned EVENTS = 32;

  localparam int unsigned ROUND_CYCLES = 4000;
  localparam int unsigned ROUNDS = 14;
  localparam int unsigned MAX_ERRORS = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic head_valid = 1'b0;
  logic head_copied = 1'b0;
  logic [EVB_SLOT_W-1:0] head_slot = '0;
  logic [LENGTH_W-1:0] head_length = '0;
  logic head_free;
  logic st_we = 1'b0;
  logic [EVB_SLOT_W-1:0] st_wslot = '0;
  logic [STORE_ROW_W-1:0] st_wrow = '0;
  logic [STORE_MACROS-1:0][WORD_W-1:0] st_wdata = '0;
  logic st_re;
  logic [EVB_SLOT_W-1:0] st_rslot;
  logic [STORE_ROW_W-1:0] st_rrow;
  logic [STORE_MACROS-1:0][WORD_W-1:0] st_rdata;
  logic [STORE_MACROS-1:0] st_rsbe;
  logic [STORE_MACROS-1:0] st_rdbe;
  logic [WORD_W-1:0] ro_data;
  logic ro_valid;
  logic ro_last;
  logic ro_ready = 1'b0;
  logic [STORE_COUNT_W-1:0] store_corr;
  logic [STORE_COUNT_W-1:0] store_uncorr;
  logic seu;

  always #5 clk = ~clk;

  vae_evb_store #(
      .EVENTS(EVENTS)
  ) u_store (
      .i_clk  (clk),
      .i_we   (st_we),
      .i_wslot(st_wslot),
      .i_wrow (st_wrow),
      .i_wdata(st_wdata),
      .i_re   (st_re),
      .i_rslot(st_rslot),
      .i_rrow (st_rrow),
      .o_rdata(st_rdata),
      .o_rsbe (st_rsbe),
      .o_rdbe (st_rdbe)
  );

  vae_evb_readout #(
      .EVENTS(EVENTS)
  ) u_readout (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_head_valid  (head_valid),
      .i_head_copied (head_copied),
      .i_head_slot   (head_slot),
      .i_head_length (head_length),
      .o_head_free   (head_free),
      .i_store_write (st_we),
      .o_re          (st_re),
      .o_rslot       (st_rslot),
      .o_rrow        (st_rrow),
      .i_rdata       (st_rdata),
      .i_rsbe        (st_rsbe),
      .i_rdbe        (st_rdbe),
      .o_ro_data     (ro_data),
      .o_ro_valid    (ro_valid),
      .o_ro_last     (ro_last),
      .i_ro_ready    (ro_ready),
      .o_store_corr  (store_corr),
      .o_store_uncorr(store_uncorr),
      .o_seu         (seu)
  );

  // PACKETS
  typedef enum int {
    CLEAN  = 0,
    SINGLE = 1,
    DOUBLE = 2
  } fault_e;

  class packet_c;
    int id;
    int slot;
    int length;
    int rows;
    logic [WORD_W-1:0] words[PACKET_WORDS_MAX];
    fault_e fault[PACKET_WORDS_MAX];
    int release_cycle;
    int rows_written;
    bit copied;
    int p1;
    bit lone;

    function logic [WORD_W-1:0] expected(input int index);
      return fault[index] == DOUBLE ? '0 : words[index];
    endfunction
  endclass

  packet_c desc_q  [$];  // descriptor queue of the trigger, oldest first
  packet_c write_q [$];  // packets whose rows are still to be written
  packet_c stream_q[$];  // packets not yet received completely

  // MODEL
  typedef struct {
    logic [WORD_W-1:0] data;
    bit last;
    int packet;
    int index;
  } word_t;

  word_t buffer_q[$];
  word_t flight_q[$];
  bit skid_valid;
  word_t skid_word;
  bit out_valid;
  word_t out_word;
  int head_row;
  int flight_corr;
  int flight_uncorr;

  // values the model predicts for the current cycle
  bit exp_re;
  bit exp_free;
  int exp_row_words;

  int cycle = 0;
  int errors = 0;
  int accepted = 0;
  int packet_count = 0;
  int received = 0;
  int lone_checked = 0;
  int single_faults = 0;
  int double_faults = 0;
  int blocked_reads = 0;
  int skid_loads = 0;
  int upsets = 0;
  int resets = 0;
  int misses = 0;
  int receive_index = 0;
  bit upset_now = 1'b0;

  // stimulus settings of the current round
  int ready_mode;
  int event_percent;
  bit random_writes;
  int stall_left = 0;
  bit stalled = 1'b0;

  task automatic error(input string message);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic model_reset();
    buffer_q.delete();
    flight_q.delete();
    skid_valid = 0;
    out_valid = 0;
    head_row = 0;
    flight_corr = 0;
    flight_uncorr = 0;
    desc_q.delete();
    write_q.delete();
    stream_q.delete();
    accepted = 0;
    receive_index = 0;
  endtask

  // read decision of the current cycle
  task automatic model_read();
    int remaining;
    exp_re = 0;
    exp_free = 0;
    exp_row_words = 0;
    if (desc_q.size() == 0 || !desc_q[0].copied || st_we) return;
    remaining = desc_q[0].length - int'(STORE_MACROS) * head_row;
    exp_row_words = remaining < int'(STORE_MACROS) ? remaining : int'(STORE_MACROS);
    if (buffer_q.size() + flight_q.size() + exp_row_words <= int'(READ_BUFFER_WORDS)) begin
      exp_re   = 1;
      exp_free = remaining <= int'(STORE_MACROS);
    end else begin
      blocked_reads++;
    end
  endtask

  // register updates at the clock edge
  task automatic model_step();
    bit give;
    word_t given;
    give = buffer_q.size() > 0 && !skid_valid;
    if (give) given = buffer_q.pop_front();
    if (!out_valid || ro_ready) begin
      out_valid = skid_valid || give;
      if (skid_valid) out_word = skid_word;
      else if (give) out_word = given;
      skid_valid = 0;
    end else if (give) begin
      skid_word  = given;
      skid_valid = 1;
      skid_loads++;
    end
    foreach (flight_q[i]) buffer_q.push_back(flight_q[i]);
    flight_q.delete();
    flight_corr   = 0;
    flight_uncorr = 0;
    if (exp_re) begin
      packet_c packet = desc_q[0];
      for (int k = 0; k < exp_row_words; k++) begin
        int index = int'(STORE_MACROS) * head_row + k;
        word_t word;
        word.data   = packet.expected(index);
        word.last   = index == packet.length - 1;
        word.packet = packet.id;
        word.index  = index;
        flight_q.push_back(word);
        if (packet.fault[index] == SINGLE) flight_corr++;
        if (packet.fault[index] == DOUBLE) flight_uncorr++;
      end
      head_row = exp_free ? 0 : head_row + 1;
    end
  endtask

  // STORE ACCESS
  // Word k of a row sits in field k mod 5 of macro k div 5.
  task automatic flip(input int word, input int address, input int bit_index);
    int position = CODEWORD_W * (word % STORE_RAM_WORDS) + bit_index;
    if (word < int'(STORE_RAM_WORDS)) u_store.g_macro[0].u_ram.mem_r[address][position] ^= 1'b1;
    else u_store.g_macro[1].u_ram.mem_r[address][position] ^= 1'b1;
  endtask

  task automatic apply_fault(input int word, input int address, input fault_e fault);
    int first = $urandom_range(0, CODEWORD_W - 1);
    int second = (first + $urandom_range(1, CODEWORD_W - 1)) % CODEWORD_W;
    if (fault == CLEAN) return;
    flip(word, address, first);
    if (fault == DOUBLE) flip(word, address, second);
  endtask

  function automatic fault_e pick_fault(input bit exposed);
    int roll = $urandom_range(0, 99);
    if (roll < (exposed ? 15 : 6)) return SINGLE;
    if (roll < (exposed ? 25 : 10)) return DOUBLE;
    return CLEAN;
  endfunction

  function automatic int pick_length();
    int edges[10] = '{3, 9, 10, 11, 19, 20, 21, 30, 41, 45};
    if ($urandom_range(0, 2) == 0) return edges[$urandom_range(0, 9)];
    return $urandom_range(3, PACKET_WORDS_MAX);
  endfunction

  // a new accepted event at boundary cycle b, so its P1 is b + PHASES
  task automatic new_event(input int boundary, input bit lone);
    packet_c packet = new();
    packet.id = packet_count++;
    packet.slot = accepted % EVENTS;
    packet.length = pick_length();
    packet.rows = (packet.length + STORE_MACROS - 1) / STORE_MACROS;
    packet.p1 = boundary + PHASES;
    packet.release_cycle = packet.p1 + T_STORE_WRITE;
    packet.rows_written = 0;
    packet.copied = 0;
    packet.lone = lone;
    for (int i = 0; i < packet.length; i++) begin
      packet.words[i] = $urandom;
      packet.fault[i] = pick_fault(i < EVENT_HEADER_WORDS || i == packet.length - 1);
      if (packet.fault[i] == SINGLE) single_faults++;
      if (packet.fault[i] == DOUBLE) double_faults++;
    end
    packet.words[0] = {EVENT_MARKER, 24'(packet.id)};
    accepted++;
    desc_q.push_back(packet);
    write_q.push_back(packet);
    stream_q.push_back(packet);
  endtask

  // store write of the current cycle
  task automatic drive_write(output packet_c written);
    packet_c packet;
    written = null;
    st_we = 1'b0;
    st_wslot = EVB_SLOT_W'($urandom);
    st_wrow = STORE_ROW_W'($urandom);
    for (int k = 0; k < STORE_MACROS; k++) st_wdata[k] = $urandom;
    if (write_q.size() == 0) return;
    packet = write_q[0];
    if (cycle < packet.release_cycle) return;
    if (random_writes && $urandom_range(0, 2) != 0) return;
    st_we = 1'b1;
    st_wslot = EVB_SLOT_W'(packet.slot);
    st_wrow = STORE_ROW_W'(packet.rows_written);
    for (int k = 0; k < STORE_MACROS; k++) begin
      int index = int'(STORE_MACROS) * packet.rows_written + k;
      if (index < packet.length) st_wdata[k] = packet.words[index];
    end
    written = packet;
  endtask

  // faults go into the row just written, before any read of it
  task automatic after_write(input packet_c packet);
    int row = packet.rows_written;
    int address = int'(STORE_ROWS) * packet.slot + row;
    for (int k = 0; k < STORE_MACROS; k++) begin
      int index = int'(STORE_MACROS) * row + k;
      if (index < packet.length) apply_fault(k, address, packet.fault[index]);
      else apply_fault(k, address, pick_fault(1'b1));
    end
    packet.rows_written++;
    if (packet.rows_written == packet.rows) begin
      packet.copied = 1;
      void'(write_q.pop_front());
    end
  endtask

  task automatic drive_head();
    head_valid  = desc_q.size() > 0;
    head_copied = $urandom_range(0, 1);
    head_slot   = EVB_SLOT_W'($urandom_range(0, EVENTS - 1));
    head_length = LENGTH_W'($urandom);
    if (head_valid) begin
      head_copied = desc_q[0].copied;
      head_slot   = EVB_SLOT_W'(desc_q[0].slot);
      if (desc_q[0].copied) head_length = LENGTH_W'(desc_q[0].length);
    end
  endtask

  task automatic drive_ready();
    case (ready_mode)
      0: ro_ready = 1'b1;
      1: ro_ready = $urandom_range(0, 1);
      2: ro_ready = $urandom_range(0, 9) != 0;
      3: ro_ready = $urandom_range(0, 9) == 0;
      default: begin
        if (stall_left == 0) begin
          stalled = !stalled;
          stall_left = stalled ? $urandom_range(50, 600) : $urandom_range(20, 200);
        end
        stall_left--;
        ro_ready = !stalled;
      end
    endcase
  endtask

  function automatic bit idle();
    return desc_q.size() == 0 && stream_q.size() == 0 && buffer_q.size() == 0
        && flight_q.size() == 0 && !out_valid && !skid_valid;
  endfunction

  // CHECKS
  logic [WORD_W-1:0] last_data;
  bit last_last;
  bit hold_due = 0;

  task automatic compare();
    if (st_re !== exp_re) error($sformatf("o_re %b, expected %b", st_re, exp_re));
    if (exp_re && (int'(st_rslot) != desc_q[0].slot || int'(st_rrow) != head_row))
      error($sformatf(
            "read slot %0d row %0d, expected %0d %0d", st_rslot, st_rrow, desc_q[0].slot, head_row
            ));
    if (head_free !== exp_free)
      error($sformatf("o_head_free %b, expected %b", head_free, exp_free));
    if (int'(store_corr) != flight_corr || int'(store_uncorr) != flight_uncorr)
      error($sformatf(
            "counts %0d %0d, expected %0d %0d", store_corr, store_uncorr, flight_corr, flight_uncorr
            ));
    if (ro_valid !== out_valid) error($sformatf("o_ro_valid %b, expected %b", ro_valid, out_valid));
    if (out_valid && (ro_data !== out_word.data || ro_last !== out_word.last))
      error($sformatf(
            "word %h last %b, expected %h %b (packet %0d word %0d)",
            ro_data,
            ro_last,
            out_word.data,
            out_word.last,
            out_word.packet,
            out_word.index
            ));
    if (hold_due && (!ro_valid || ro_data !== last_data || ro_last !== last_last))
      error("stream changed while held");
  endtask

  // receiver side, independent of the buffer model
  task automatic receive();
    packet_c packet;
    if (!(ro_valid && ro_ready)) return;
    if (stream_q.size() == 0) begin
      error("word with no packet outstanding");
      return;
    end
    packet = stream_q[0];
    if (ro_data !== packet.expected(
            receive_index
        ) || ro_last !== (receive_index == packet.length - 1))
      error($sformatf(
            "received packet %0d word %0d: %h last %b", packet.id, receive_index, ro_data, ro_last
            ));
    // a lone packet's first word is on the port three cycles after it counts as stored
    if (receive_index == 0 && packet.lone) begin
      lone_checked++;
      if (cycle != packet.p1 + int'(T_STORE_WRITE) + 3 + packet.rows)
        error($sformatf(
              "packet %0d first word in cycle %0d, P1 %0d, rows %0d",
              packet.id,
              cycle,
              packet.p1,
              packet.rows
              ));
    end
    receive_index++;
    if (receive_index == packet.length) begin
      receive_index = 0;
      received++;
      void'(stream_q.pop_front());
    end
  endtask

  // UPSETS
  task automatic inject();
    int copy = $urandom_range(0, 2);
    int unsigned bit_index = $urandom;
    case ($urandom_range(
        0, 6
    ))
      0: u_readout.u_row.copy_r[copy][bit_index%$bits(u_readout.u_row.copy_r[0])] ^= 1'b1;
      1: u_readout.u_flight.copy_r[copy][bit_index%$bits(u_readout.u_flight.copy_r[0])] ^= 1'b1;
      2: u_readout.u_fill.copy_r[copy][bit_index%$bits(u_readout.u_fill.copy_r[0])] ^= 1'b1;
      3:
      u_readout.u_write_ptr.copy_r[copy][bit_index%$bits(u_readout.u_write_ptr.copy_r[0])] ^= 1'b1;
      4: u_readout.u_read_ptr.copy_r[copy][bit_index%$bits(u_readout.u_read_ptr.copy_r[0])] ^= 1'b1;
      5: u_readout.u_last.copy_r[copy][bit_index%$bits(u_readout.u_last.copy_r[0])] ^= 1'b1;
      default: u_readout.u_out.copy_r[copy][bit_index%$bits(u_readout.u_out.copy_r[0])] ^= 1'b1;
    endcase
    upsets++;
  endtask

  // RESET
  task automatic reset_cycles(input int count);
    rst_n = 1'b0;
    head_valid = 1'b0;
    st_we = 1'b0;
    for (int i = 0; i < count; i++) begin
      ro_ready = $urandom_range(0, 1);
      @(negedge clk);
      if (i > 0 && (ro_valid !== 1'b0 || ro_last !== 1'b0 || ro_data !== '0))
        error($sformatf("stream %b %b %h in reset", ro_valid, ro_last, ro_data));
      @(posedge clk);
      #1;
      cycle++;
    end
    rst_n = 1'b1;
    model_reset();
    hold_due = 0;
    resets++;
  endtask

  // MAIN LOOP
  initial begin
    packet_c written;
    model_reset();
    @(posedge clk);
    #1;
    reset_cycles(3);
    for (int round = 0; round < ROUNDS; round++) begin
      int mode;
      mode = round % 7;
      ready_mode = mode == 0 ? 0 : mode == 1 ? 0 : mode == 2 ? 1 : mode == 3 ? 4 : mode == 4 ? 2
          : mode == 5 ? 3 : 4;
      event_percent = mode == 0 ? 0 : mode == 1 ? 90 : mode == 5 ? 70 : 50;
      random_writes = mode >= 4;
      if (round == 7) reset_cycles(2);
      for (int step = 0; step < ROUND_CYCLES; step++) begin
        // inputs of this cycle
        if (cycle % PHASES == 0) begin
          bit lone;
          lone = mode == 0 && idle() && write_q.size() == 0;
          if (lone || (mode != 0 && $urandom_range(0, 99) < event_percent)) begin
            if (desc_q.size() < EVENTS) new_event(cycle, lone);
            else misses++;
          end
        end
        drive_ready();
        drive_write(written);
        drive_head();
        model_read();

        // outputs of this cycle
        @(negedge clk);
        compare();
        receive();
        upset_now = 1'b0;
        if ($urandom_range(0, 39) == 0) begin
          inject();
          upset_now = 1'b1;
        end
        #1;
        if (seu !== upset_now) error($sformatf("o_seu %b, expected %b", seu, upset_now));
        hold_due  = ro_valid && !ro_ready;
        last_data = ro_data;
        last_last = ro_last;

        // clock edge
        @(posedge clk);
        model_step();
        if (head_free === 1'b1 && desc_q.size() > 0) void'(desc_q.pop_front());
        #1;
        if (written != null) after_write(written);
        cycle++;
      end
    end

    $display("cycles %0d, packets %0d, received %0d, lone packets %0d", cycle, packet_count,
             received, lone_checked);
    $display("faults single %0d double %0d, blocked reads %0d, skid loads %0d, upsets %0d",
             single_faults, double_faults, blocked_reads, skid_loads, upsets);
    $display("store full %0d, resets %0d, errors %0d", misses, resets, errors);
    if (errors == 0 && received > 500 && lone_checked > 20 && skid_loads > 100 && misses > 0)
      $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
