// Exhaustive single and double error check of the SECDED encoder and decoder.
module tb_secded;
  import vae_pkg::*;

  localparam int unsigned RANDOM_WORDS = 10000;

  logic [WORD_W-1:0] enc_data;
  logic [CODEWORD_W-1:0] enc_codeword;
  logic [CODEWORD_W-1:0] dec_codeword;
  logic [WORD_W-1:0] dec_data;
  logic dec_sbe;
  logic dec_dbe;

  int unsigned words = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;

  vae_secded_enc u_enc (
      .i_data    (enc_data),
      .o_codeword(enc_codeword)
  );

  vae_secded_dec u_dec (
      .i_codeword(dec_codeword),
      .o_data    (dec_data),
      .o_sbe     (dec_sbe),
      .o_dbe     (dec_dbe)
  );

  // REFERENCE CODE
  // Parity-check column of codeword bit i: the data columns, then a unit column per check bit.
  function automatic logic [CHECK_W-1:0] column(input int unsigned bit_index);
    if (bit_index < WORD_W) return SECDED_COLUMN[bit_index];
    return CHECK_W'(1) << (bit_index - WORD_W);
  endfunction

  function automatic logic [CHECK_W-1:0] syndrome(input logic [CODEWORD_W-1:0] codeword);
    logic [CHECK_W-1:0] result = '0;
    for (int unsigned bit_index = 0; bit_index < CODEWORD_W; bit_index++) begin
      if (codeword[bit_index]) result ^= column(bit_index);
    end
    return result;
  endfunction

  task automatic fail(input string what, input logic [WORD_W-1:0] data,
                      input logic [CODEWORD_W-1:0] error);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %s: data %h error %h got data %h sbe %b dbe %b", what, data, error, dec_data,
               dec_sbe, dec_dbe);
    end
  endtask

  task automatic check_code();
    for (int unsigned first = 0; first < CODEWORD_W; first++) begin
      if ($countones(column(first)) % 2 != 1) $fatal(1, "column %0d has even weight", first);
      for (int unsigned second = first + 1; second < CODEWORD_W; second++) begin
        if (column(first) == column(second)) $fatal(1, "columns %0d and %0d equal", first, second);
      end
    end
  endtask

  task automatic check_word(input logic [WORD_W-1:0] data);
    logic [CODEWORD_W-1:0] codeword;
    logic [CODEWORD_W-1:0] error;

    enc_data = data;
    #1;
    codeword = enc_codeword;
    words++;
    if (codeword[WORD_W-1:0] != data || syndrome(codeword) != '0) begin
      fail("encode", data, '0);
    end

    // clean word
    dec_codeword = codeword;
    #1;
    checks++;
    if (dec_data != data || dec_sbe || dec_dbe) fail("clean", data, '0);

    // every single-bit error
    for (int unsigned first = 0; first < CODEWORD_W; first++) begin
      error = CODEWORD_W'(1) << first;
      dec_codeword = codeword ^ error;
      #1;
      checks++;
      if (dec_data != data || !dec_sbe || dec_dbe) fail("single", data, error);
    end

    // every double-bit error, passed on uncorrected
    for (int unsigned first = 0; first < CODEWORD_W; first++) begin
      for (int unsigned second = first + 1; second < CODEWORD_W; second++) begin
        error = (CODEWORD_W'(1) << first) | (CODEWORD_W'(1) << second);
        dec_codeword = codeword ^ error;
        #1;
        checks++;
        if (dec_sbe || !dec_dbe || dec_data != dec_codeword[WORD_W-1:0]) begin
          fail("double", data, error);
        end
      end
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_code();

    // fixed patterns
    check_word('0);
    check_word('1);
    check_word(32'hAAAA_AAAA);
    check_word(32'h5555_5555);
    for (int unsigned bit_index = 0; bit_index < WORD_W; bit_index++) begin
      check_word(WORD_W'(1) << bit_index);
      check_word(~(WORD_W'(1) << bit_index));
    end

    // random words
    for (int unsigned word = 0; word < RANDOM_WORDS; word++) check_word($urandom);

    $display("words %0d, decodes %0d, errors %0d", words, checks, errors);
    if (errors == 0 && words >= RANDOM_WORDS) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
