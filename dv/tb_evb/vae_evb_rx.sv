// Readout receiver that frames, checks and compares every packet on the stream.
module vae_evb_rx
  import vae_evb_tb_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input longint      i_cycle,
    input logic [31:0] i_ro_data,
    input logic        i_ro_valid,
    input logic        i_ro_last,
    input logic        i_ro_ready
);

  timeunit 1ns; timeprecision 100ps;

  // PACKET STATE
  logic [31:0] words[$];
  longint      first_valid;  // -1 while no word of the next packet is on the port
  bit          open;

  // PREVIOUS CYCLE
  logic [31:0] held_data;
  logic        held_valid;
  logic        held_last;
  logic        held_ready;
  logic        held_rst_n;

  // EVENT NUMBER CHAIN
  bit          chained;
  logic [23:0] previous_event;

  initial begin
    first_valid = -1;
    open        = 1'b0;
    chained     = 1'b0;
    held_valid  = 1'b0;
    held_rst_n  = 1'b0;
  end

  function automatic string where(int index);
    return $sformatf("packet %0d (first word at crossing %0d phase %0d)", index,
                     crossing_of(first_valid - PREROLL_CYCLES), phase_of(first_valid - PREROLL_CYCLES));
  endfunction

  function automatic string show(logic [31:0] list[$]);
    string text = "";
    foreach (list[w]) text = {text, $sformatf(" %08h", list[w])};
    return text;
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      PACKET_CRC_BAD: return "complete with a failing CRC";
      PACKET_CRC_GOOD: return "complete with a good CRC";
      default: return "cut by reset";
    endcase
  endfunction

  // COMPARE WITH THE K AND O LINES
  function automatic void compare(int index, packet_kind_e kind);
    bit differs;
    if (expect_first.exists(index)) begin
      longint wanted = expect_first[index];
      longint seen = first_valid - longint'(PREROLL_CYCLES);
      first_words_compared++;
      if (seen != wanted)
        mismatch($sformatf("%s: first word on the port at crossing %0d phase %0d, expected crossing %0d phase %0d",
                           where(index), crossing_of(seen), phase_of(seen), crossing_of(wanted),
                           phase_of(wanted)));
    end
    if (!expect_kind.exists(index)) begin
      mismatch($sformatf("%s is not expected:%s", where(index), show(words)));
      return;
    end
    packets_compared++;
    if (expect_kind[index] != int'(kind))
      mismatch($sformatf("%s is %s, expected %s by expect line %0d", where(index), kind_name(int'(kind)),
                         kind_name(expect_kind[index]), expect_line[index]));
    differs = words.size() != expect_words[index].size();
    foreach (words[w]) if (w < expect_words[index].size() && words[w] !== expect_words[index][w]) differs = 1'b1;
    if (differs)
      mismatch($sformatf("%s differs from expect line %0d\n  expected%s\n  seen    %s", where(index),
                         expect_line[index], show(expect_words[index]), show(words)));
  endfunction

  // CHECKS OF A COMPLETE PACKET
  // A word with a double-bit error in the store goes out as zero and may be a header word, so
  // the header checks apply only to a packet whose trailer is its CRC-32, and the event number
  // chain starts again after any other.
  function automatic void close_complete();
    int index = int'(packets_seen);
    int length = words.size();
    bit crc_good = length >= 2 && crc32(words, length - 1) == words[length-1];
    packets_seen++;
    if (!crc_good) begin
      packets_crc_bad++;
      chained = 1'b0;
    end else begin
      logic [31:0] header0 = words[0];
      logic [31:0] header1 = length > 1 ? words[1] : '0;
      logic [23:0] event_number = header0[23:0];
      int miss = int'(header1[19:12]);
      if (header0[31:24] != 8'(MARKER))
        mismatch($sformatf("%s: header word 0 %08h has no marker", where(index), header0));
      if (length != int'(header1[8:3]) || length < int'(MIN_PACKET_WORDS) || length > int'(MAX_PACKET_WORDS))
        mismatch($sformatf("%s: %0d words with o_ro_last on the last, header word 1 %08h gives length %0d",
                           where(index), length, header1, header1[8:3]));
      if (chained) begin
        logic [23:0] step = event_number - previous_event;
        events_chained++;
        if (miss == int'(MISS_SATURATED) ? step < 24'd256 : step != 24'(1 + miss))
          mismatch($sformatf("%s: event number %06h after %06h with miss field %0d", where(index),
                             event_number, previous_event, miss));
      end
      chained = 1'b1;
      previous_event = event_number;
    end
    compare(index, crc_good ? PACKET_CRC_GOOD : PACKET_CRC_BAD);
    words.delete();
    open = 1'b0;
    first_valid = -1;
  endfunction

  function automatic void close_cut();
    int index = int'(packets_seen);
    packets_seen++;
    packets_cut++;
    compare(index, PACKET_CUT);
    words.delete();
    open = 1'b0;
  endfunction

  // ONE CYCLE AT THE FALLING EDGE
  always @(negedge i_clk) begin
    if (i_cycle >= 0 && !aborted) begin

      // HOLD WHILE NOT READY
      // Reset low in the cycle before clears the output stage, so that cycle is exempt.
      if (held_valid === 1'b1 && held_ready !== 1'b1 && held_rst_n === 1'b1 &&
          (i_ro_valid !== 1'b1 || i_ro_data !== held_data || i_ro_last !== held_last))
        mismatch($sformatf("crossing %0d phase %0d: o_ro_valid %0b o_ro_data %08h o_ro_last %0b, held %0b %08h %0b without i_ro_ready",
                           crossing_of(i_cycle - PREROLL_CYCLES), phase_of(i_cycle - PREROLL_CYCLES), i_ro_valid,
                           i_ro_data, i_ro_last, held_valid, held_data, held_last));

      // FRAMING
      if (i_ro_valid === 1'b1 && first_valid < 0) first_valid = i_cycle;
      if (i_ro_valid === 1'b1 && i_ro_ready === 1'b1) begin
        words.push_back(i_ro_data);
        words_taken++;
        open = 1'b1;
        if (i_ro_last === 1'b1) begin
          close_complete();
        end else if (words.size() >= RUNAWAY_WORDS) begin
          mismatch($sformatf("%s: %0d words without o_ro_last", where(int'(packets_seen)), words.size()));
          close_complete();
        end
      end
      if (i_rst_n !== 1'b1) begin
        if (open) close_cut();
        first_valid = -1;
        chained = 1'b0;
      end

      held_data  = i_ro_data;
      held_valid = i_ro_valid;
      held_last  = i_ro_last;
      held_ready = i_ro_ready;
      held_rst_n = i_rst_n;
    end
  end

  // ASSERTIONS
  a_valid_known :
  assert property (@(negedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown({i_ro_valid, i_ro_last}));

  a_data_known :
  assert property (@(negedge i_clk) disable iff (i_rst_n !== 1'b1) i_ro_valid |-> !$isunknown(i_ro_data));

endmodule
