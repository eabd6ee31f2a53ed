// RAM fault hooks that reach the ring and store macros of the bench's design by name.
module vae_evb_tb_ram
  import vae_evb_tb_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned EVENTS    = 32
) ();

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned RING_MACROS = 3 * N_MODULES;
  localparam int unsigned RING_WORDS = RING_ROWS * RING_SUBROWS;
  localparam int unsigned STORE_WORDS = STORE_SLOT_ROWS * EVENTS;

`ifndef VAE_EVB_TB_NO_RAM_HOOKS
  // Generate-block indices must be constants, so every macro has a hook of its own. The fill
  // runs at time zero once the case is read, ahead of the first clock edge.
  for (genvar j = 0; j < RING_MACROS; j++) begin : g_ring
    initial begin
      automatic longint unsigned state = 0;
      wait (ram_fill_ready);
      if (ram_fill) begin
        state = fill_state(ram_fill_seed, j);
        for (int addr = 0; addr < int'(RING_WORDS); addr++)
          vae_evb_tb.dut.u_ring.g_macro[j].u_ram.mem_r[addr] = fill_word(state);
        ram_macros_filled++;
      end
    end

    always @(ram_flip_request) begin
      if (!ram_flip.store && ram_flip.macro == j) begin
        vae_evb_tb.dut.u_ring.g_macro[j].u_ram.mem_r[ram_flip.addr][ram_flip.bit_index] ^= 1'b1;
        ram_flips_done++;
      end
    end
  end

  // Store word j of a row sits in field j mod 5 of macro j div 5. Each word has a fill stream of
  // its own, and a V line names the word, not the macro.
  for (genvar k = 0; k < STORE_MACROS; k++) begin : g_store
    initial begin
      automatic longint unsigned state = 0;
      wait (ram_fill_ready);
      if (ram_fill) begin
        for (int w = 0; w < int'(STORE_MACRO_WORDS); w++) begin
          state = fill_state(ram_fill_seed, RING_MACROS + STORE_MACRO_WORDS * k + w);
          for (int addr = 0; addr < int'(STORE_WORDS); addr++)
            vae_evb_tb.dut.u_store.g_macro[k].u_ram.mem_r[addr][CODE_BITS*w+:CODE_BITS] = fill_word(state);
        end
        ram_macros_filled++;
      end
    end

    always @(ram_flip_request) begin
      if (ram_flip.store && ram_flip.macro / int'(STORE_MACRO_WORDS) == k) begin
        automatic int position = int'(CODE_BITS) * (ram_flip.macro % int'(STORE_MACRO_WORDS)) + ram_flip.bit_index;
        vae_evb_tb.dut.u_store.g_macro[k].u_ram.mem_r[ram_flip.addr][position] ^= 1'b1;
        ram_flips_done++;
      end
    end
  end
`endif

endmodule
