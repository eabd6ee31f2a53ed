// Test plan cover points of the event buffer, taken at the ports of the design.
module vae_evb_tb_cover
  import vae_evb_tb_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_bx_strobe,
    input logic        i_l1a,
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] o_prdata,
    input logic        o_pready,
    input logic        o_pslverr,
    input logic [31:0] o_ro_data,
    input logic        o_ro_valid,
    input logic        o_ro_last,
    input logic        i_ro_ready,
    input logic        o_busy,
    input logic        o_irq
);

  timeunit 1ns; timeprecision 100ps;

  localparam logic [11:0] IRQ_STATUS_ADDR = 12'h018;
  localparam logic [11:0] L1A_ERR_ADDR = 12'h088;
  localparam int unsigned RAW_CODE_WORDS = 11;
  localparam int unsigned CELLS = 48;
  localparam logic [7:0] MISS_MAX = 8'(MISS_SATURATED);

  typedef struct packed {
    logic crc_bad;
    logic longest;
    logic relock_only;
    logic before_start;
    logic bx_bad;
    logic missed;
    logic miss_saturated;
    logic mode_off;
    logic mode_raw;
    logic mode_zero_suppressed;
    logic all_kept;
    logic none_kept;
    logic no_frame;
    logic unlocked;
    logic bx_mismatch;
    logic stale;
    logic double_error;
  } packet_facts_t;

  // PORT EVENTS
  logic taken;
  logic stall;
  logic apb_done;
  logic apb_read;
  logic [31:0] irq_read;

  assign taken = o_ro_valid && i_ro_ready;
  assign stall = o_ro_valid && !i_ro_ready;
  assign apb_done = i_psel && i_penable && o_pready;
  assign apb_read = apb_done && !i_pwrite && !o_pslverr;
  assign irq_read = apb_read && i_paddr[11:2] == IRQ_STATUS_ADDR[11:2] ? o_prdata : '0;

  // PACKET DECODE
  // The header fields are read only from packets whose trailer is their CRC-32, because a
  // store word with a double-bit error goes out as zero and may be a header word.
  function automatic int unsigned subpacket_words(logic [31:0] header);
    int unsigned kept = int'(header[17:12]);
    if (header[4:0] != '0) return 1;
    if (header[11:10] == 2'd1) return 1 + RAW_CODE_WORDS;
    return 3 + (7 * kept + 31) / 32;
  endfunction

  function automatic packet_facts_t decode(logic [31:0] packet[$]);
    packet_facts_t facts = '0;
    int unsigned length = packet.size();
    int unsigned position = 2;
    logic [31:0] header;
    logic [N_MODULES-1:0] mask;
    if (length < MIN_PACKET_WORDS || crc32(packet, length - 1) != packet[length-1]) begin
      facts.crc_bad = 1'b1;
      return facts;
    end

    // EVENT HEADER
    header = packet[1];
    mask = header[9+:N_MODULES];
    facts.longest = length == MAX_PACKET_WORDS;
    facts.relock_only = length == MIN_PACKET_WORDS && header[1];
    facts.before_start = header[0];
    facts.bx_bad = header[2];
    facts.missed = header[19:12] != '0;
    facts.miss_saturated = header[19:12] == MISS_MAX;
    facts.mode_off = !header[1] && !(&mask);

    // SUBPACKETS
    for (int unsigned m = 0; m < N_MODULES; m++) begin
      if (!mask[m] || position + 1 >= length) continue;
      header = packet[position];
      facts.mode_raw |= header[11:10] == 2'd1;
      facts.mode_zero_suppressed |= header[11:10] == 2'd2;
      facts.all_kept |= header[11:10] == 2'd2 && header[4:0] == '0 && int'(header[17:12]) == CELLS;
      facts.none_kept |= header[11:10] == 2'd2 && header[4:0] == '0 && header[17:12] == '0;
      facts.no_frame |= header[0];
      facts.unlocked |= header[1];
      facts.bx_mismatch |= header[2];
      facts.stale |= header[3];
      facts.double_error |= header[4];
      position += subpacket_words(header);
    end
    return facts;
  endfunction

  // RECEIVER
  // Words are taken in reset cycles as well, and the first cycle with i_rst_n low then cuts
  // the packet, as the testbench receiver does. The outputs hold random start values up to the
  // second reset cycle, so nothing is taken before it.
  logic [31:0] words[$];
  packet_facts_t facts;
  logic reset_cut;
  logic outputs_defined;

  initial begin
    facts = '0;
    reset_cut = 1'b0;
    outputs_defined = 1'b0;
  end

  always @(posedge i_clk) begin
    facts <= '0;
    reset_cut <= 1'b0;
    if (!i_rst_n) outputs_defined <= 1'b1;
    if (taken && outputs_defined) begin
      words.push_back(o_ro_data);
      if (o_ro_last) begin
        facts <= decode(words);
        words.delete();
      end else if (words.size() >= RUNAWAY_WORDS) begin
        words.delete();
      end
    end
    if (!i_rst_n) begin
      reset_cut <= words.size() != 0;
      words.delete();
    end
  end

  // TIMER STOPPED
  // No strobe has been taken since the last reset, so an L1A sampled now meets a stopped timer.
  logic strobe_seen;

  initial strobe_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) strobe_seen <= 1'b0;
    else if (i_bx_strobe) strobe_seen <= 1'b1;
  end

  default clocking @(posedge i_clk);
  endclocking

  // PACKETS
  cp_packet_longest : cover property (facts.longest);
  cp_packet_relock_only : cover property (facts.relock_only);
  cp_packet_before_start : cover property (facts.before_start);
  cp_packet_bx_bad : cover property (facts.bx_bad);
  cp_packet_crc_bad : cover property (facts.crc_bad);
  cp_packet_missed : cover property (facts.missed);
  cp_packet_miss_saturated : cover property (facts.miss_saturated);

  // MODES AND SUBPACKET FLAGS
  cp_mode_off : cover property (facts.mode_off);
  cp_mode_raw : cover property (facts.mode_raw);
  cp_mode_zero_suppressed : cover property (facts.mode_zero_suppressed);
  cp_zero_suppressed_all_kept : cover property (facts.all_kept);
  cp_zero_suppressed_none_kept : cover property (facts.none_kept);
  cp_flag_no_frame : cover property (facts.no_frame);
  cp_flag_unlocked : cover property (facts.unlocked);
  cp_flag_bx_mismatch : cover property (facts.bx_mismatch);
  cp_flag_stale : cover property (facts.stale);
  cp_flag_double_error : cover property (facts.double_error);

  // STREAM AND BACKPRESSURE
  cp_stall : cover property (disable iff (!i_rst_n) stall);
  cp_stall_last : cover property (disable iff (!i_rst_n) stall && o_ro_last);
  cp_back_to_back : cover property (disable iff (!i_rst_n) taken && o_ro_last ##1 taken);

  // A stall followed by three words in consecutive cycles needs the skid register, because
  // the read-ahead buffer gives its next word without looking at i_ro_ready.
  cp_skid_resume : cover property (disable iff (!i_rst_n) stall ##1 taken [* 3]);

  cp_busy_stalled : cover property (disable iff (!i_rst_n) o_busy && stall);
  cp_busy_low_stalled : cover property (disable iff (!i_rst_n) !o_busy && stall);
  cp_busy_fall : cover property (disable iff (!i_rst_n) o_busy ##1 !o_busy);

  // TRIGGER
  cp_l1a_timer_stopped : cover property (disable iff (!i_rst_n)
      i_l1a && !strobe_seen && !i_bx_strobe ##1 i_rst_n);
  cp_l1a_error_count : cover property (disable iff (!i_rst_n)
      apb_read && i_paddr[11:2] == L1A_ERR_ADDR[11:2] && o_prdata != '0);

  // REGISTER PORT
  cp_apb_error : cover property (disable iff (!i_rst_n) apb_done && o_pslverr);
  cp_apb_write_stall : cover property (disable iff (!i_rst_n)
      i_psel && !i_penable ##1 i_psel && i_penable && i_pwrite && !o_pready);
  cp_irq : cover property (disable iff (!i_rst_n) o_irq);

  // Access held from the last reset cycle into its PSLVERR completion
  cp_apb_reset_held : cover property (i_psel && !i_rst_n ##1 i_psel && i_rst_n && !o_pready
                                      ##1 apb_done && o_pslverr);

  // INTERRUPT BITS READ
  cp_irq_strobe : cover property (disable iff (!i_rst_n) irq_read[0]);
  cp_irq_l1a_error : cover property (disable iff (!i_rst_n) irq_read[1]);
  cp_irq_miss : cover property (disable iff (!i_rst_n) irq_read[2]);
  cp_irq_ring_uncorr : cover property (disable iff (!i_rst_n) irq_read[3]);
  cp_irq_store_uncorr : cover property (disable iff (!i_rst_n) irq_read[4]);
  cp_irq_seu : cover property (disable iff (!i_rst_n) irq_read[5]);
  cp_irq_lock_loss_0 : cover property (disable iff (!i_rst_n) irq_read[8]);
  cp_irq_lock_loss_1 : cover property (disable iff (!i_rst_n) irq_read[9]);
  cp_irq_lock_loss_2 : cover property (disable iff (!i_rst_n) irq_read[10]);
  cp_irq_crc_error_0 : cover property (disable iff (!i_rst_n) irq_read[12]);
  cp_irq_crc_error_1 : cover property (disable iff (!i_rst_n) irq_read[13]);
  cp_irq_crc_error_2 : cover property (disable iff (!i_rst_n) irq_read[14]);
  cp_irq_bx_mismatch_0 : cover property (disable iff (!i_rst_n) irq_read[16]);
  cp_irq_bx_mismatch_1 : cover property (disable iff (!i_rst_n) irq_read[17]);
  cp_irq_bx_mismatch_2 : cover property (disable iff (!i_rst_n) irq_read[18]);

  // RESET
  cp_reset_in_packet : cover property (reset_cut);

endmodule
