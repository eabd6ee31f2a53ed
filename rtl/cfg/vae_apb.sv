// APB3 slave with the register decode, read-back and write strobes.
module vae_apb
  import vae_pkg::*;
  import vae_cfg_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned N_LANES   = 7
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    // APB
    input  logic                                                        i_psel,
    input  logic                                                        i_penable,
    input  logic                                                        i_pwrite,
    input  logic       [             11:0]                              i_paddr,
    input  logic       [             31:0]                              i_pwdata,
    output logic       [             31:0]                              o_prdata,
    output logic                                                        o_pready,
    output logic                                                        o_pslverr,
    // swap controller
    input  logic                                                        i_pending,
    input  logic                                                        i_busy,
    input  logic                                                        i_bank,
    input  logic                                                        i_last_refused,
    input  reason_e                                                     i_reason,
    input  logic                                                        i_settings_stall,
    input  logic                                                        i_bank_stall,
    output logic                                                        o_swap_write,
    output logic       [              1:0]                              o_swap_cmd,
    // settings read-back
    input  mod_cfg_t   [    N_MODULES-1:0]                              i_shadow_cfg,
    input  quota_t     [    N_MODULES-1:0]                              i_shadow_quota,
    input  logic       [    N_MODULES-1:0][       CELLS-1:0][CAL_W-1:0] i_shadow_cal,
    input  mod_cfg_t   [    N_MODULES-1:0]                              i_active_cfg,
    input  logic       [    N_MODULES-1:0][       CELLS-1:0][CAL_W-1:0] i_active_cal,
    input  out_cfg_t   [    N_MODULES-1:0]                              i_out_cfg,
    input  glob_cfg_t                                                   i_shadow_glob,
    input  glob_cfg_t                                                   i_active_glob,
    input  logic       [        LAT_W-1:0]                              i_out_latency,
    // settings writes
    output logic       [    N_MODULES-1:0]                              o_write_mode,
    output logic       [    N_MODULES-1:0]                              o_write_quota,
    output logic       [    N_MODULES-1:0]                              o_write_cal,
    output logic       [   CAL_WORD_W-1:0]                              o_cal_word,
    output logic                                                        o_write_latency,
    output logic                                                        o_write_bcr,
    output logic                                                        o_write_link,
    output logic       [             31:0]                              o_wdata,
    // weight bank
    output logic                                                        o_setup,
    output logic                                                        o_setup_bank,
    output logic       [  BANK_ADDR_W-1:0]                              o_setup_word,
    output logic                                                        o_bank_write,
    output logic                                                        o_bank_write_bank,
    output logic       [  BANK_ADDR_W-1:0]                              o_bank_write_word,
    input  logic       [       WORD_W-1:0]                              i_bank_read_data,
    // status, counters and interrupts
    input  logic                                                        i_run,
    input  logic       [    N_MODULES-1:0]                              i_locked,
    input  logic       [    N_MODULES-1:0]                              i_masked,
    input  logic       [    N_MODULES-1:0]                              i_misaligned,
    input  logic       [    N_MODULES-1:0][MOD_COUNTERS-1:0][CTR_W-1:0] i_mod_counters,
    input  logic       [GLOB_COUNTERS-1:0][       CTR_W-1:0]            i_glob_counters,
    input  logic       [             31:0]                              i_irq_status,
    input  werr_info_t                                                  i_werr_info,
    output logic       [    N_MODULES-1:0]                              o_realign,
    output logic                                                        o_clear,
    output logic       [             31:0]                              o_irq_w1c,
    output logic       [             31:0]                              o_irq_enable,
    output logic                                                        o_werr_clear,
    output logic                                                        o_mismatch
);

  localparam logic [31:0] IRQ_MASK = irq_mask(N_MODULES);
  localparam int unsigned CLEAR_BIT = 8;
  localparam logic [3:0] PAGE_VALID = 4'((1 << (N_MODULES + 1)) - 1);

  apb_decode_t decode_nxt;
  apb_decode_t decode_r;
  apb_decode_t decode_load;
  logic setup;
  logic access;
  logic stall;
  logic error;
  logic complete;
  logic orphan;
  logic write;
  logic [31:0] read_nxt;
  logic [31:0] read_r;
  logic [31:0] irq_enable_r;
  logic [2:0] mismatch;
  logic ready_q;
  logic [1:0] region;
  logic [MOD_W-1:0] page;
  logic [7:0] offset;
  logic [MOD_W-1:0] read_module;
  quota_t out_quota;

  // SETUP DECODE
  assign region = i_paddr[11:10];
  assign page   = i_paddr[9:8];
  assign offset = {i_paddr[7:2], 2'b00};

  always_comb begin
    logic read_only;

    decode_nxt = '0;
    decode_nxt.valid = 1'b1;
    decode_nxt.write = i_pwrite;
    decode_nxt.target = REG_ZERO;
    read_only = 1'b1;

    if (region == REGION_REGS && page == '0) begin
      case (offset)
        OFFSET_ID: decode_nxt.target = REG_ID;
        OFFSET_PARAMS: decode_nxt.target = REG_PARAMS;
        OFFSET_CTRL: begin
          decode_nxt.target = REG_CTRL;
          read_only = 1'b0;
        end
        OFFSET_SWAP_CMD: begin
          decode_nxt.target = REG_SWAP_CMD;
          read_only = 1'b0;
        end
        OFFSET_SWAP_STATUS: decode_nxt.target = REG_SWAP_STATUS;
        OFFSET_STATUS: decode_nxt.target = REG_STATUS;
        OFFSET_IRQ_STATUS: begin
          decode_nxt.target = REG_IRQ_STATUS;
          read_only = 1'b0;
        end
        OFFSET_IRQ_ENABLE: begin
          decode_nxt.target = REG_IRQ_ENABLE;
          read_only = 1'b0;
        end
        OFFSET_WERR_INFO: decode_nxt.target = REG_WERR_INFO;
        OFFSET_G_LATENCY: begin
          decode_nxt.target = REG_G_LATENCY;
          read_only = 1'b0;
        end
        OFFSET_G_BCR: begin
          decode_nxt.target = REG_G_BCR;
          read_only = 1'b0;
        end
        OFFSET_G_LINK: begin
          decode_nxt.target = REG_G_LINK;
          read_only = 1'b0;
        end
        OFFSET_A_LATENCY: decode_nxt.target = REG_A_LATENCY;
        OFFSET_A_BCR: decode_nxt.target = REG_A_BCR;
        OFFSET_A_LINK: decode_nxt.target = REG_A_LINK;
        OFFSET_A_OUT_LATENCY: decode_nxt.target = REG_A_OUT_LATENCY;
        default: begin
          if (offset >= OFFSET_GLOBAL_COUNTER && offset < OFFSET_GLOBAL_COUNTER + 8'(4 * GLOB_COUNTERS)) begin
            decode_nxt.target = REG_GLOBAL_COUNTER;
            decode_nxt.index  = BANK_ADDR_W'((offset - OFFSET_GLOBAL_COUNTER) >> 2);
          end else begin
            decode_nxt.error = 1'b1;
          end
        end
      endcase
    end else if (region == REGION_REGS) begin
      decode_nxt.module_index = page - 1'b1;
      if (!PAGE_VALID[page]) decode_nxt.error = 1'b1;
      else if (offset == OFFSET_MODE || offset == OFFSET_QUOTA) begin
        decode_nxt.target = offset == OFFSET_MODE ? REG_MODE : REG_QUOTA;
        read_only = 1'b0;
      end else if (offset >= OFFSET_CAL && offset < OFFSET_CAL + 8'(4 * CAL_WORDS)) begin
        decode_nxt.target = REG_CAL;
        decode_nxt.index = BANK_ADDR_W'((offset - OFFSET_CAL) >> 2);
        read_only = 1'b0;
      end else if (offset == OFFSET_A_MODE) decode_nxt.target = REG_A_MODE;
      else if (offset == OFFSET_A_QUOTA) decode_nxt.target = REG_A_QUOTA;
      else if (offset == OFFSET_A_OUT_MODE) decode_nxt.target = REG_A_OUT_MODE;
      else if (offset == OFFSET_LOCK_LOSS) begin
        decode_nxt.target = REG_MODULE_COUNTER;
        decode_nxt.index  = BANK_ADDR_W'(CTR_LOCK_LOSS);
      end else if (offset >= OFFSET_A_CAL && offset < OFFSET_A_CAL + 8'(4 * CAL_WORDS)) begin
        decode_nxt.target = REG_A_CAL;
        decode_nxt.index  = BANK_ADDR_W'((offset - OFFSET_A_CAL) >> 2);
      end else if (offset >= OFFSET_MODULE_COUNTER) begin
        decode_nxt.target = REG_MODULE_COUNTER;
        decode_nxt.index  = BANK_ADDR_W'((offset - OFFSET_MODULE_COUNTER) >> 2);
      end else decode_nxt.error = 1'b1;
    end else if (region == REGION_SHADOW || region == REGION_ACTIVE) begin
      decode_nxt.target = region == REGION_SHADOW ? REG_SHADOW_WORD : REG_ACTIVE_WORD;
      decode_nxt.index = i_paddr[9:2];
      read_only = region == REGION_ACTIVE;
      if (i_paddr[9:2] >= BANK_ADDR_W'(BANK_WORDS)) decode_nxt.error = 1'b1;
    end else begin
      decode_nxt.error = 1'b1;
    end

    if (i_pwrite && read_only) decode_nxt.error = 1'b1;
  end

  // READ DATA
  // Sampled in the setup phase, so every read completes in its first access cycle.
  assign read_module = decode_nxt.module_index < MOD_W'(N_MODULES) ? decode_nxt.module_index : '0;

  assign out_quota = '{
          guarantee: i_out_cfg[read_module].guarantee,
          cap: i_out_cfg[read_module].cap,
          quantum: i_out_cfg[read_module].quantum
      };

  always_comb begin
    read_nxt = '0;
    case (decode_nxt.target)
      REG_ID: read_nxt = ID_VALUE;
      REG_PARAMS: read_nxt = {24'd0, 4'(N_LANES), 4'(N_MODULES)};
      REG_SWAP_STATUS:
      read_nxt = {24'd0, 1'b0, i_reason, i_last_refused, i_bank, i_busy, i_pending};
      REG_STATUS: begin
        read_nxt[12] = i_run;
        for (int m = 0; m < N_MODULES; m++) begin
          read_nxt[m]   = i_locked[m];
          read_nxt[4+m] = i_masked[m];
          read_nxt[8+m] = i_misaligned[m];
        end
      end
      REG_IRQ_STATUS: read_nxt = i_irq_status & IRQ_MASK;
      REG_IRQ_ENABLE: read_nxt = irq_enable_r;
      REG_WERR_INFO:
      read_nxt = {16'd0, i_werr_info.word, 6'd0, i_werr_info.bank, i_werr_info.valid};
      REG_G_LATENCY: read_nxt = 32'(i_shadow_glob.latency);
      REG_G_BCR: read_nxt = 32'(i_shadow_glob.bcr_delay);
      REG_G_LINK:
      read_nxt = link_word(i_shadow_glob.lock_count, i_shadow_glob.unlock_count,
                           i_shadow_glob.mismatch_count);
      REG_A_LATENCY: read_nxt = 32'(i_active_glob.latency);
      REG_A_BCR: read_nxt = 32'(i_active_glob.bcr_delay);
      REG_A_LINK:
      read_nxt = link_word(i_active_glob.lock_count, i_active_glob.unlock_count,
                           i_active_glob.mismatch_count);
      REG_A_OUT_LATENCY: read_nxt = 32'(i_out_latency);
      REG_GLOBAL_COUNTER: read_nxt = 32'(i_glob_counters[decode_nxt.index]);
      REG_MODE: read_nxt = mode_word(i_shadow_cfg[read_module]);
      REG_QUOTA: read_nxt = quota_word(i_shadow_quota[read_module]);
      REG_CAL: read_nxt = i_shadow_cal[read_module][4*decode_nxt.index+:4];
      REG_A_MODE: read_nxt = mode_word(i_active_cfg[read_module]);
      REG_A_QUOTA: read_nxt = quota_word(out_quota);
      REG_A_OUT_MODE:
      read_nxt = out_mode_word(i_out_cfg[read_module].mode, i_out_cfg[read_module].top_n);
      REG_A_CAL: read_nxt = i_active_cal[read_module][4*decode_nxt.index+:4];
      REG_MODULE_COUNTER: read_nxt = 32'(i_mod_counters[read_module][decode_nxt.index]);
      default: ;
    endcase
    if (decode_nxt.error) read_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_r <= '0;
    else if (setup) read_r <= read_nxt;
  end

  // TRANSFER STATE
  assign setup = i_rst_n && i_psel && !i_penable;
  assign access = i_psel && i_penable && decode_r.valid;

  assign error = decode_r.error
      || (decode_r.target == REG_SWAP_CMD && decode_r.write && (i_pending || i_busy));

  always_comb begin
    stall = 1'b0;
    if (decode_r.write && !decode_r.error) begin
      case (decode_r.target)
        REG_G_LATENCY, REG_G_BCR, REG_G_LINK, REG_MODE, REG_QUOTA, REG_CAL:
        stall = i_settings_stall;
        REG_SHADOW_WORD: stall = i_bank_stall;
        default: ;
      endcase
    end
  end

  assign complete = ready_q && access && !stall;
  assign write = complete && decode_r.write && !error;

  always_comb begin
    decode_load = decode_r;
    if (complete) decode_load.valid = 1'b0;
    if (setup) decode_load = decode_nxt;
  end

  vae_tmr_reg #(
      .WIDTH($bits(apb_decode_t))
  ) u_decode (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (decode_load),
      .o_q       (decode_r),
      .o_mismatch(mismatch[0])
  );

  // PREADY follows PSEL and PENABLE within the access cycle, as APB3 allows, but never the
  // reset pin. It drops from the cycle after the first reset edge.
  vae_tmr_reg #(
      .WIDTH(1)
  ) u_ready (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (1'b1),
      .o_q       (ready_q),
      .o_mismatch(mismatch[2])
  );

  // An access phase with no decode behind it was cut by a reset, or set up during one. It
  // completes with PSLVERR so that the requester knows it was not carried out.
  assign orphan = i_psel && i_penable && !decode_r.valid;

  assign o_pready = ready_q && !(access && stall);
  assign o_pslverr = ready_q && ((complete && error) || orphan);
  assign o_prdata = (decode_r.target == REG_SHADOW_WORD || decode_r.target == REG_ACTIVE_WORD)
      && !decode_r.error ? i_bank_read_data : read_r;

  // WRITE STROBES
  always_comb begin
    for (int m = 0; m < N_MODULES; m++) begin
      o_write_mode[m] = write && decode_r.target == REG_MODE && decode_r.module_index == MOD_W'(m);
      o_write_quota[m] = write && decode_r.target == REG_QUOTA
          && decode_r.module_index == MOD_W'(m);
      o_write_cal[m] = write && decode_r.target == REG_CAL && decode_r.module_index == MOD_W'(m);
    end
  end

  assign o_cal_word = decode_r.index[CAL_WORD_W-1:0];
  assign o_write_latency = write && decode_r.target == REG_G_LATENCY;
  assign o_write_bcr = write && decode_r.target == REG_G_BCR;
  assign o_write_link = write && decode_r.target == REG_G_LINK;
  assign o_wdata = i_pwdata;
  assign o_swap_write = write && decode_r.target == REG_SWAP_CMD;
  assign o_swap_cmd = i_pwdata[1:0];

  assign o_setup = setup;
  assign o_setup_bank = region == REGION_ACTIVE ? i_bank : !i_bank;
  assign o_setup_word = i_paddr[9:2];
  assign o_bank_write = write && decode_r.target == REG_SHADOW_WORD;
  assign o_bank_write_bank = !i_bank;
  assign o_bank_write_word = decode_r.index;

  // COMMANDS
  assign o_realign = (write && decode_r.target == REG_CTRL) ? i_pwdata[N_MODULES-1:0] : '0;
  assign o_clear = write && decode_r.target == REG_CTRL && i_pwdata[CLEAR_BIT];
  assign o_irq_w1c = (write && decode_r.target == REG_IRQ_STATUS) ? i_pwdata & IRQ_MASK : '0;
  assign o_werr_clear = o_irq_w1c[IRQ_WERR];

  vae_tmr_reg #(
      .WIDTH(32)
  ) u_irq_enable (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (write && decode_r.target == REG_IRQ_ENABLE),
      .i_d       (i_pwdata & IRQ_MASK),
      .o_q       (irq_enable_r),
      .o_mismatch(mismatch[1])
  );

  assign o_irq_enable = irq_enable_r;
  assign o_mismatch   = |mismatch;

  // ASSERTIONS
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> !i_psel || i_penable);
  a_stable_during_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && stall |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));
  a_error_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pslverr |-> !o_swap_write && !o_bank_write && o_irq_w1c == '0 && !o_clear);
  a_read_no_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access && !decode_r.write |-> o_pready);
  a_enable_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (irq_enable_r & ~IRQ_MASK) == '0);

endmodule
