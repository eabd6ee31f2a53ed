// APB registers, settings, counters and interrupt of the event buffer.
module vae_evb_cfg
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned EVENTS = 32
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_psel,
    input  logic                                     i_penable,
    input  logic                                     i_pwrite,
    input  logic            [                  11:0] i_paddr,
    input  logic            [            WORD_W-1:0] i_pwdata,
    output logic            [            WORD_W-1:0] o_prdata,
    output logic                                     o_pready,
    output logic                                     o_pslverr,
    input  logic                                     i_run,
    input  logic            [           PHASE_W-1:0] i_phase,
    output evb_glob_cfg_t                            o_glob_cfg,      // active
    output evb_mod_cfg_t    [         N_MODULES-1:0] o_mod_cfg,
    output evb_thresholds_t [         N_MODULES-1:0] o_threshold,
    output logic            [         N_MODULES-1:0] o_realign,
    input  logic            [         N_MODULES-1:0] i_locked,
    input  logic            [       OCCUPANCY_W-1:0] i_occupancy,
    input  logic                                     i_busy,
    input  logic            [           EVENT_W-1:0] i_event_count,
    input  logic                                     i_strobe_err,
    input  logic                                     i_l1a,
    input  logic                                     i_miss,
    input  logic                                     i_l1a_err,
    input  logic            [      RING_COUNT_W-1:0] i_ring_corr,
    input  logic            [      RING_COUNT_W-1:0] i_ring_uncorr,
    input  logic            [     STORE_COUNT_W-1:0] i_store_corr,
    input  logic            [     STORE_COUNT_W-1:0] i_store_uncorr,
    input  logic                                     i_relock_cut,
    input  logic            [         N_MODULES-1:0] i_bx_mismatch,
    input  logic            [         N_MODULES-1:0] i_crc_err,
    input  logic            [         N_MODULES-1:0] i_lock_loss,
    input  logic            [         N_MODULES-1:0] i_mod_seu,       // aligner upsets
    input  logic                                     i_glob_seu,      // upsets outside this unit
    output logic                                     o_irq
);
endmodule
