// Event store of two one-port macros, each holding five SECDED words of a row.
module vae_evb_store
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned EVENTS = 32
) (
    input  logic                                i_clk,
    input  logic                                i_we,
    input  logic [  EVB_SLOT_W-1:0]             i_wslot,
    input  logic [ STORE_ROW_W-1:0]             i_wrow,
    input  logic [STORE_MACROS-1:0][WORD_W-1:0] i_wdata,
    input  logic                                i_re,     // ignored when i_we is high
    input  logic [  EVB_SLOT_W-1:0]             i_rslot,
    input  logic [ STORE_ROW_W-1:0]             i_rrow,
    output logic [STORE_MACROS-1:0][WORD_W-1:0] o_rdata,  // cycle after the read, corrected
    output logic [STORE_MACROS-1:0]             o_rsbe,
    output logic [STORE_MACROS-1:0]             o_rdbe
);

  localparam int unsigned DEPTH = STORE_ROWS * EVENTS;
  localparam int unsigned STORE_ADDR_W = $clog2(DEPTH);

  // ADDRESS
  logic [STORE_ADDR_W-1:0] write_addr;
  logic [STORE_ADDR_W-1:0] read_addr;
  logic [STORE_ADDR_W-1:0] addr;

  assign write_addr = STORE_ADDR_W'(STORE_ROWS * 32'(i_wslot) + 32'(i_wrow));
  assign read_addr = STORE_ADDR_W'(STORE_ROWS * 32'(i_rslot) + 32'(i_rrow));
  assign addr = i_we ? write_addr : read_addr;

  // MACROS
  // Macro m holds words 5m to 5m + 4 of a row, word w of the macro in bits 39w + 38 to 39w.
  for (genvar m = 0; m < STORE_RAMS; m++) begin : g_macro
    logic [STORE_RAM_WORDS-1:0][CODEWORD_W-1:0] wcode;
    logic [STORE_RAM_WORDS-1:0][CODEWORD_W-1:0] rcode;

    for (genvar w = 0; w < STORE_RAM_WORDS; w++) begin : g_word
      localparam int unsigned WORD = STORE_RAM_WORDS * m + w;

      vae_secded_enc u_enc (
          .i_data    (i_wdata[WORD]),
          .o_codeword(wcode[w])
      );

      vae_secded_dec u_dec (
          .i_codeword(rcode[w]),
          .o_data    (o_rdata[WORD]),
          .o_sbe     (o_rsbe[WORD]),
          .o_dbe     (o_rdbe[WORD])
      );
    end

    vae_ram_1rw #(
        .WIDTH(STORE_RAM_WORDS * CODEWORD_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (i_we || i_re),
        .i_we   (i_we),
        .i_addr (addr),
        .i_wdata(wcode),
        .o_rdata(rcode)
    );
  end

  // ASSERTIONS
  if (STORE_RAMS * STORE_RAM_WORDS != STORE_MACROS) begin : g_bad_split
    $error(
        "vae_evb_store: %0d macros of %0d words do not hold a row of %0d words",
        STORE_RAMS,
        STORE_RAM_WORDS,
        STORE_MACROS
    );
  end

  // Each check skips the first edge because the callers' control state only clears there.
  a_write_slot :
  assert property (@(posedge i_clk) ##1 (!i_we || (32'(i_wslot) < EVENTS && 32'(i_wrow) < STORE_ROWS)));
  a_read_slot :
  assert property (@(posedge i_clk) ##1 (!i_re || i_we || (32'(i_rslot) < EVENTS
      && 32'(i_rrow) < STORE_ROWS)));
  a_read_waits :
  assert property (@(posedge i_clk) ##1 (!(i_re && i_we)));

endmodule
