// Empty stand-in for the weight banks, which have no path to the bank pointer or the settings.
module vae_wbank
  import vae_pkg::*;
  import vae_cfg_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    // APB setup phase
    input  logic                                                i_setup,
    input  logic                                                i_setup_bank,
    input  logic        [        BANK_ADDR_W-1:0]               i_setup_word,
    input  logic        [             WORD_W-1:0]               i_setup_wdata,
    // APB write, access phase
    input  logic                                                i_write,
    input  logic                                                i_write_bank,
    input  logic        [        BANK_ADDR_W-1:0]               i_write_word,
    output logic        [             WORD_W-1:0]               o_read_data,
    // datapath
    output conv_wt_t    [                    1:0]               o_conv_wt,
    output werr_t       [                    1:0]               o_conv_err,
    input  logic                                                i_dense_req,
    input  logic                                                i_dense_req_bank,
    input  logic        [                    1:0]               i_dense_req_slice,
    output logic        [DENSE_SLICE_WEIGHTS-1:0][WEIGHT_W-1:0] o_dense_slice,
    output werr_t                                               o_dense_slice_err,
    output dense_bias_t [                    1:0]               o_dense_bias,
    output werr_t       [                    1:0]               o_dense_bias_err,
    // errors and scrubber
    input  logic                                                i_werr_clear,
    output werr_info_t                                          o_werr_info,
    output logic                                                o_scrub_fix,
    output logic                                                o_scrub_pass,
    output logic                                                o_scrub_dbe,
    output logic                                                o_mismatch
);

  assign o_read_data = '0;
  assign o_conv_wt = '0;
  assign o_conv_err = '0;
  assign o_dense_slice = '0;
  assign o_dense_slice_err = '0;
  assign o_dense_bias = '0;
  assign o_dense_bias_err = '0;
  assign o_werr_info = '0;
  assign o_scrub_fix = '0;
  assign o_scrub_pass = '0;
  assign o_scrub_dbe = '0;
  assign o_mismatch = '0;

endmodule
