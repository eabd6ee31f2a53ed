// APB3 completer of the event buffer with the register decode, read-back and write strobes.
module vae_evb_apb
  import vae_pkg::*;
  import vae_evb_pkg::*;
  import vae_evb_cfg_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned EVENTS = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    // APB
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [11:0] i_paddr,
    input logic [WORD_W-1:0] i_pwdata,
    output logic [WORD_W-1:0] o_prdata,
    output logic o_pready,
    output logic o_pslverr,
    // apply
    input logic i_pending,
    input logic i_stall,
    output logic o_apply,
    // settings read-back
    input evb_glob_cfg_t i_shadow_glob,
    input evb_glob_cfg_t i_active_glob,
    input evb_mod_cfg_t [N_MODULES-1:0] i_shadow_mod,
    input evb_mod_cfg_t [N_MODULES-1:0] i_active_mod,
    input evb_thresholds_t [N_MODULES-1:0] i_shadow_threshold,
    input evb_thresholds_t [N_MODULES-1:0] i_active_threshold,
    // status read-back
    input logic i_run,
    input logic [N_MODULES-1:0] i_locked,
    input logic [OCCUPANCY_W-1:0] i_occupancy,
    input logic i_busy,
    input logic [EVENT_W-1:0] i_event_count,
    input logic [N_MODULES-1:0][EVB_MOD_COUNTERS-1:0][CTR_W-1:0] i_mod_counters,
    input logic [EVB_GLOB_COUNTERS-1:0][CTR_W-1:0] i_glob_counters,
    input logic [WORD_W-1:0] i_irq_status,
    input logic [WORD_W-1:0] i_irq_enable,
    // settings writes
    output logic o_write_l1_latency,
    output logic o_write_bcr,
    output logic o_write_link,
    output logic o_write_busy,
    output logic [N_MODULES-1:0] o_write_mode,
    output logic [N_MODULES-1:0] o_write_threshold,
    output logic [INDEX_W-1:0] o_threshold_index,
    output logic [WORD_W-1:0] o_wdata,
    // commands
    output logic [N_MODULES-1:0] o_realign,
    output logic o_clear,
    output logic [WORD_W-1:0] o_irq_w1c,
    output logic o_irq_enable_write,
    output logic o_mismatch
);

  evb_decode_t decode_nxt;
  evb_decode_t decode_r;
  logic decode_error;
  logic shadow_target;
  logic write;
  logic [WORD_W-1:0] read_nxt;
  logic [PAGE_W-1:0] page;
  logic [7:0] offset;
  logic [MOD_W-1:0] read_module;

  // SETUP DECODE
  assign page   = i_paddr[11:8];
  assign offset = {i_paddr[7:2], 2'b00};

  always_comb begin
    logic read_only;

    decode_nxt = '0;
    decode_nxt.target = REG_ZERO;
    decode_error = 1'b0;
    read_only = 1'b1;

    if (page == '0) begin
      case (offset)
        OFFSET_ID: decode_nxt.target = REG_ID;
        OFFSET_PARAMS: decode_nxt.target = REG_PARAMS;
        OFFSET_CTRL: begin
          decode_nxt.target = REG_CTRL;
          read_only = 1'b0;
        end
        OFFSET_APPLY: begin
          decode_nxt.target = REG_APPLY;
          read_only = 1'b0;
        end
        OFFSET_APPLY_STATUS: decode_nxt.target = REG_APPLY_STATUS;
        OFFSET_STATUS: decode_nxt.target = REG_STATUS;
        OFFSET_IRQ_STATUS: begin
          decode_nxt.target = REG_IRQ_STATUS;
          read_only = 1'b0;
        end
        OFFSET_IRQ_ENABLE: begin
          decode_nxt.target = REG_IRQ_ENABLE;
          read_only = 1'b0;
        end
        OFFSET_EVENT_COUNT: decode_nxt.target = REG_EVENT_COUNT;
        OFFSET_G_L1_LATENCY: begin
          decode_nxt.target = REG_G_L1_LATENCY;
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
        OFFSET_G_BUSY: begin
          decode_nxt.target = REG_G_BUSY;
          read_only = 1'b0;
        end
        OFFSET_A_L1_LATENCY: decode_nxt.target = REG_A_L1_LATENCY;
        OFFSET_A_BCR: decode_nxt.target = REG_A_BCR;
        OFFSET_A_LINK: decode_nxt.target = REG_A_LINK;
        OFFSET_A_BUSY: decode_nxt.target = REG_A_BUSY;
        default: begin
          if (offset >= OFFSET_GLOBAL_COUNTER
              && offset < OFFSET_GLOBAL_COUNTER + 8'(4 * EVB_GLOB_COUNTERS)) begin
            decode_nxt.target = REG_GLOBAL_COUNTER;
            decode_nxt.index  = INDEX_W'((offset - OFFSET_GLOBAL_COUNTER) >> 2);
          end else begin
            decode_error = 1'b1;
          end
        end
      endcase
    end else if (page <= PAGE_W'(N_MODULES)) begin
      decode_nxt.module_index = MOD_W'(page - 1'b1);
      if (offset == OFFSET_MODE) begin
        decode_nxt.target = REG_MODE;
        read_only = 1'b0;
      end else if (offset >= OFFSET_THRESHOLD
                   && offset < OFFSET_THRESHOLD + 8'(4 * THRESHOLD_WORDS)) begin
        decode_nxt.target = REG_THRESHOLD;
        decode_nxt.index = INDEX_W'((offset - OFFSET_THRESHOLD) >> 2);
        read_only = 1'b0;
      end else if (offset == OFFSET_A_MODE) begin
        decode_nxt.target = REG_A_MODE;
      end else if (offset >= OFFSET_A_THRESHOLD
                   && offset < OFFSET_A_THRESHOLD + 8'(4 * THRESHOLD_WORDS)) begin
        decode_nxt.target = REG_A_THRESHOLD;
        decode_nxt.index  = INDEX_W'((offset - OFFSET_A_THRESHOLD) >> 2);
      end else if (offset >= OFFSET_MODULE_COUNTER) begin
        decode_nxt.target = REG_MODULE_COUNTER;
        decode_nxt.index  = INDEX_W'((offset - OFFSET_MODULE_COUNTER) >> 2);
      end else begin
        decode_error = 1'b1;
      end
    end else begin
      decode_error = 1'b1;
    end

    if (i_pwrite && read_only) decode_error = 1'b1;

    // field ranges
    // APB holds PWDATA from the setup phase on, so the checks are made here and registered.
    if (i_pwrite) begin
      case (decode_nxt.target)
        REG_MODE:
        if (i_pwdata[1:0] == 2'd3 || i_pwdata[MODE_DELAY_LSB+:DELAY_W] > DELAY_W'(DELAY_MAX))
          decode_error = 1'b1;
        REG_G_L1_LATENCY:
        if (i_pwdata[L1_LAT_W-1:0] < L1_LAT_W'(L1_LAT_MIN)
            || i_pwdata[L1_LAT_W-1:0] > L1_LAT_W'(L1_LAT_MAX))
          decode_error = 1'b1;
        REG_G_BUSY: if (i_pwdata[BUSY_W-1:0] > BUSY_W'(EVENTS)) decode_error = 1'b1;
        default: ;
      endcase
    end
  end

  // READ DATA
  assign read_module = decode_nxt.module_index < MOD_W'(N_MODULES) ? decode_nxt.module_index : '0;

  always_comb begin
    logic [INDEX_W-1:0] word;

    word = decode_nxt.index < INDEX_W'(THRESHOLD_WORDS) ? decode_nxt.index : '0;
    read_nxt = '0;
    case (decode_nxt.target)
      REG_ID: read_nxt = EVB_ID;
      REG_PARAMS: begin
        read_nxt[3:0] = 4'(N_MODULES);
        read_nxt[PARAMS_EVENTS_LSB+:8] = 8'(EVENTS);
      end
      REG_APPLY_STATUS: read_nxt[0] = i_pending;
      REG_STATUS: begin
        read_nxt[N_MODULES-1:0] = i_locked;
        read_nxt[STATUS_RUN_BIT] = i_run;
        read_nxt[STATUS_BUSY_BIT] = i_busy;
        read_nxt[STATUS_OCCUPANCY_LSB+:OCCUPANCY_W] = i_occupancy;
      end
      REG_IRQ_STATUS: read_nxt = i_irq_status;
      REG_IRQ_ENABLE: read_nxt = i_irq_enable;
      REG_EVENT_COUNT: read_nxt = WORD_W'(i_event_count);
      REG_G_L1_LATENCY: read_nxt = WORD_W'(i_shadow_glob.l1_latency);
      REG_G_BCR: read_nxt = WORD_W'(i_shadow_glob.bcr_delay);
      REG_G_LINK: read_nxt = link_word(i_shadow_glob.lock_count, i_shadow_glob.unlock_count);
      REG_G_BUSY: read_nxt = WORD_W'(i_shadow_glob.busy_level);
      REG_A_L1_LATENCY: read_nxt = WORD_W'(i_active_glob.l1_latency);
      REG_A_BCR: read_nxt = WORD_W'(i_active_glob.bcr_delay);
      REG_A_LINK: read_nxt = link_word(i_active_glob.lock_count, i_active_glob.unlock_count);
      REG_A_BUSY: read_nxt = WORD_W'(i_active_glob.busy_level);
      REG_GLOBAL_COUNTER: read_nxt = WORD_W'(i_glob_counters[decode_nxt.index]);
      REG_MODE: read_nxt = mode_word(i_shadow_mod[read_module]);
      REG_THRESHOLD: read_nxt = threshold_word(i_shadow_threshold[read_module][4*word+:4]);
      REG_A_MODE: read_nxt = mode_word(i_active_mod[read_module]);
      REG_A_THRESHOLD: read_nxt = threshold_word(i_active_threshold[read_module][4*word+:4]);
      REG_MODULE_COUNTER: read_nxt = WORD_W'(i_mod_counters[read_module][decode_nxt.index[1:0]]);
      default: ;
    endcase
  end

  // HANDSHAKE
  always_comb begin
    case (decode_r.target)
      REG_G_L1_LATENCY, REG_G_BCR, REG_G_LINK, REG_G_BUSY, REG_MODE, REG_THRESHOLD:
      shadow_target = 1'b1;
      default: shadow_target = 1'b0;
    endcase
  end

  vae_apb_completer #(
      .DECODE_W($bits(evb_decode_t)),
      .ADDR_W  ($bits(i_paddr)),
      .DATA_W  (WORD_W)
  ) u_completer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .i_decode      (decode_nxt),
      .i_decode_error(decode_error),
      .i_read_data   (read_nxt),
      .o_decode      (decode_r),
      .i_stall       (shadow_target && i_stall),
      .i_write_error (decode_r.target == REG_APPLY && i_pending),
      .o_write       (write),
      .o_mismatch    (o_mismatch)
  );

  // WRITE STROBES
  always_comb begin
    for (int m = 0; m < N_MODULES; m++) begin
      o_write_mode[m] = write && decode_r.target == REG_MODE && decode_r.module_index == MOD_W'(m);
      o_write_threshold[m] = write && decode_r.target == REG_THRESHOLD
          && decode_r.module_index == MOD_W'(m);
    end
  end

  assign o_threshold_index = decode_r.index;
  assign o_write_l1_latency = write && decode_r.target == REG_G_L1_LATENCY;
  assign o_write_bcr = write && decode_r.target == REG_G_BCR;
  assign o_write_link = write && decode_r.target == REG_G_LINK;
  assign o_write_busy = write && decode_r.target == REG_G_BUSY;
  assign o_wdata = i_pwdata;

  // COMMANDS
  assign o_apply = write && decode_r.target == REG_APPLY && i_pwdata[0];
  assign o_realign = write && decode_r.target == REG_CTRL ? i_pwdata[N_MODULES-1:0] : '0;
  assign o_clear = write && decode_r.target == REG_CTRL && i_pwdata[CTRL_CLEAR_BIT];
  assign o_irq_w1c = write && decode_r.target == REG_IRQ_STATUS ? i_pwdata : '0;
  assign o_irq_enable_write = write && decode_r.target == REG_IRQ_ENABLE;

  // ASSERTIONS
  a_error_no_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pslverr |-> !o_apply && !o_clear && o_realign == '0 && o_irq_w1c == '0
      && !o_irq_enable_write && o_write_mode == '0 && o_write_threshold == '0);
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_write_l1_latency, o_write_bcr, o_write_link, o_write_busy, o_write_mode, o_write_threshold}
  ));
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decode_r.target == REG_THRESHOLD |-> decode_r.index < INDEX_W'(THRESHOLD_WORDS));

endmodule
