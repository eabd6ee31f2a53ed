// One group of SECDED codewords of a weight bank, from word BASE on.
module vae_wbank_words
  import vae_pkg::*;
#(
    parameter int unsigned BASE  = 0,
    parameter int unsigned WORDS = DENSE_SLICE_WORDS
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // writes, already qualified by bank
    input  logic                                   i_write,
    input  logic [BANK_ADDR_W-1:0]                 i_write_word,
    input  logic [ CODEWORD_W-1:0]                 i_write_codeword,
    input  logic                                   i_scrub_write,
    input  logic [BANK_ADDR_W-1:0]                 i_scrub_word,
    input  logic [ CODEWORD_W-1:0]                 i_scrub_codeword,
    // reads
    input  logic [BANK_ADDR_W-1:0]                 i_setup_word,
    output logic [ CODEWORD_W-1:0]                 o_setup_codeword,
    output logic [ CODEWORD_W-1:0]                 o_scrub_codeword,
    output logic [      WORDS-1:0][CODEWORD_W-1:0] o_words
);

  logic [WORDS-1:0][CODEWORD_W-1:0] mem_r;
  logic [WORDS-1:0][CODEWORD_W-1:0] mem_nxt;

  // STORAGE
  // An APB write wins over a scrub writeback to the same word. The group is a packed array, so
  // synthesis keeps it as flops and never infers a memory.
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      if (i_write && i_write_word == BANK_ADDR_W'(BASE + w)) begin
        mem_nxt[w] = i_write_codeword;
      end else if (i_scrub_write && i_scrub_word == BANK_ADDR_W'(BASE + w)) begin
        mem_nxt[w] = i_scrub_codeword;
      end else begin
        mem_nxt[w] = mem_r[w];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mem_r <= '0;
    else mem_r <= mem_nxt;
  end

  // READS
  // Each read gives zero when its word lies outside the group, so the caller can OR the groups.
  always_comb begin
    o_setup_codeword = '0;
    o_scrub_codeword = '0;
    for (int w = 0; w < WORDS; w++) begin
      o_setup_codeword |= mem_r[w] & {CODEWORD_W{i_setup_word == BANK_ADDR_W'(BASE + w)}};
      o_scrub_codeword |= mem_r[w] & {CODEWORD_W{i_scrub_word == BANK_ADDR_W'(BASE + w)}};
    end
  end

  assign o_words = mem_r;

  // ASSERTIONS
  if (BASE + WORDS > BANK_WORDS) begin : g_range_check
    $error("vae_wbank_words: words %0d to %0d lie outside the bank", BASE, BASE + WORDS - 1);
  end

  // The caller drops a writeback that meets an APB write to the same word.
  a_write_or_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_write && i_scrub_write && i_write_word == i_scrub_word));

endmodule
