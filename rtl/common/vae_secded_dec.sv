// Hsiao (39,32) SECDED decoder with single-bit correction.
module vae_secded_dec
  import vae_pkg::*;
(
    input  logic [CODEWORD_W-1:0] i_codeword,
    output logic [    WORD_W-1:0] o_data,
    output logic                  o_sbe,
    output logic                  o_dbe
);

  logic [    WORD_W-1:0] data;
  logic [   CHECK_W-1:0] check;
  // the data half of the re-encoded word is the input itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CODEWORD_W-1:0] recomputed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   CHECK_W-1:0] syndrome;
  logic [    WORD_W-1:0] flip;
  logic [   CHECK_W-1:0] check_flip;

  assign data  = i_codeword[WORD_W-1:0];
  assign check = i_codeword[CODEWORD_W-1:WORD_W];

  // SYNDROME
  vae_secded_enc u_enc (
      .i_data    (data),
      .o_codeword(recomputed)
  );

  assign syndrome = check ^ recomputed[CODEWORD_W-1:WORD_W];

  // CORRECTION
  for (genvar bit_index = 0; bit_index < WORD_W; bit_index++) begin : g_flip
    assign flip[bit_index] = syndrome == SECDED_COLUMN[bit_index];
  end

  for (genvar bit_index = 0; bit_index < CHECK_W; bit_index++) begin : g_check_flip
    assign check_flip[bit_index] = syndrome == CHECK_W'(1'b1) << bit_index;
  end

  assign o_data = data ^ flip;
  assign o_sbe  = |flip || |check_flip;
  assign o_dbe  = |syndrome && !o_sbe;

  // ASSERTIONS
  always_comb begin
    assert (!(o_sbe && o_dbe));
    assert ($onehot0(flip));
    if (o_dbe) assert (o_data == data);
  end

endmodule
