// Event buffer testbench state shared by the drivers, the receiver and the RAM hooks.
package vae_evb_tb_pkg;

  // GRID
  localparam int unsigned PHASES = 9;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned PREROLL_CYCLES = RESET_CYCLES + 9;  // crossing 0 phase 0 is this cycle
  localparam int unsigned WATCHDOG_CROSSINGS = 200;

  // PACKETS
  localparam int unsigned MARKER = 32'hEB;
  localparam int unsigned MIN_PACKET_WORDS = 3;
  localparam int unsigned MAX_PACKET_WORDS = 45;
  localparam int unsigned RUNAWAY_WORDS = 64;  // no o_ro_last by then ends the packet
  localparam int unsigned EVENT_W = 24;
  localparam int unsigned MISS_SATURATED = 255;

  typedef enum int {
    PACKET_CRC_BAD = 0,
    PACKET_CRC_GOOD = 1,
    PACKET_CUT = 2
  } packet_kind_e;

  // RAM MACROS
  localparam int unsigned RING_ROWS = 512;
  localparam int unsigned RING_SUBROWS = 4;
  localparam int unsigned STORE_MACROS = 2;
  localparam int unsigned STORE_MACRO_WORDS = 5;  // words of a store row in one macro
  localparam int unsigned STORE_ROW_WORDS = STORE_MACROS * STORE_MACRO_WORDS;
  localparam int unsigned STORE_SLOT_ROWS = 5;
  localparam int unsigned CODE_BITS = 39;

  // MISMATCH REPORTING
  localparam int unsigned MISMATCH_LIMIT = 20;
  localparam int unsigned SHOW_LIMIT = 40;

  int unsigned mismatches;
  bit aborted;

  function automatic void mismatch(string text);
    mismatches++;
    if (mismatches <= SHOW_LIMIT) $display("MISMATCH %s", text);
    if (mismatches >= MISMATCH_LIMIT) aborted = 1'b1;
  endfunction

  // L1A AND READY SCHEDULES
  typedef struct {
    longint start;
    int unsigned percent;
    int unsigned seed;
  } ready_plan_t;

  bit l1a_at[longint];  // by cycle from the start of simulation
  ready_plan_t ready_plan[$];  // in file order

  function automatic int unsigned xorshift32(int unsigned x);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  // EXPECTED PACKETS
  logic [31:0] expect_words[int][$];  // K lines by packet index
  int expect_kind[int];
  int expect_line[int];
  longint expect_first[int];  // O lines, cycle from crossing 0 phase 0

  // RECEIVER FIGURES
  int unsigned packets_seen;
  int unsigned packets_cut;
  int unsigned packets_crc_bad;
  int unsigned packets_compared;
  int unsigned first_words_compared;
  int unsigned events_chained;
  longint words_taken;

  // RAM FAULTS
  typedef struct {
    bit store;
    int macro;
    int addr;
    int bit_index;
    int line;
  } ram_flip_t;

  ram_flip_t ram_flip = '{macro: -1, default: 0};  // no macro until the first request
  int unsigned ram_flip_request;
  int unsigned ram_flips_done;
  bit ram_fill;
  bit ram_fill_ready;
  int unsigned ram_fill_seed;
  int unsigned ram_macros_filled;

  // Each macro draws from its own stream, so the order in which the hooks run does not matter.
  function automatic logic [CODE_BITS-1:0] fill_word(ref longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[CODE_BITS-1:0];
  endfunction

  function automatic longint unsigned fill_state(int unsigned seed, int unsigned stream);
    longint unsigned state = {32'(seed), 32'(stream)} ^ 64'h9E37_79B9_7F4A_7C15;
    return state == 0 ? 64'd1 : state;
  endfunction

  // CRC-32 OF IEEE 802.3
  // Each word goes in most significant byte first, as zlib.crc32 takes the byte string.
  function automatic logic [31:0] crc32(logic [31:0] words[$], int count);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int w = 0; w < count; w++) begin
      for (int b = 3; b >= 0; b--) begin
        crc ^= 32'(words[w][8*b+:8]);
        for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // Cycles before crossing 0 belong to crossing -1 and below.
  function automatic longint crossing_of(longint index);
    longint phases = longint'(PHASES);
    return index >= 0 ? index / phases : -((phases - 1 - index) / phases);
  endfunction

  function automatic longint phase_of(longint index);
    return index - crossing_of(index) * longint'(PHASES);
  endfunction

endpackage
