// Threshold entry buffer with per-module regions, descriptor queues and record writer.
module vae_tbuf
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
) (
    input  logic                                                                i_clk,
    input  logic                                                                i_rst_n,
    input  logic                                                                i_flush,
    input  tag_t                                                                i_th_tag,
    input  logic     [                4:0]                                      i_th_count,
    input  entry_t   [CELLS_PER_CYCLE-1:0]                                      i_th_entries,
    input  logic     [          SUM_W-1:0]                                      i_th_sum,
    input  logic                                                                i_commit,
    input  logic     [      N_MODULES-1:0][DESCRIPTORS-1:0][RECORD_WORDS_W-1:0] i_commit_remaining,
    input  logic     [          MOD_W-1:0]                                      i_read_mod,
    input  logic     [       REGION_W-1:0]                                      i_read_start,
    output entry_t   [     TBUF_BANKS-1:0]                                      o_read_data,
    output th_desc_t [      N_MODULES-1:0][DESCRIPTORS-1:0]                     o_desc,
    output logic     [      N_MODULES-1:0][DESCRIPTORS-1:0][         SUM_W-1:0] o_desc_sum,
    output logic     [      N_MODULES-1:0][    QUEUE_W-1:0]                     o_head,
    output logic     [      N_MODULES-1:0][    QUEUE_W-1:0]                     o_tail,
    output logic     [      N_MODULES-1:0][      PTR_W-1:0]                     o_wp,
    output logic     [      N_MODULES-1:0][      PTR_W-1:0]                     o_rp,
    output logic     [      N_MODULES-1:0]                                      o_push,
    output logic     [      N_MODULES-1:0]                                      o_write_drop,
    output logic     [      N_MODULES-1:0]                                      o_seu,
    output logic                                                                o_seu_global
);

  localparam int unsigned RAM_DEPTH = N_MODULES * BANK_ROWS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  // BEAT DECODE
  // The slot cycle, bank, top-N and threshold fields of the tag are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t th_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  assign th_tag = i_th_tag;

  logic beat;
  logic [MOD_W-1:0] beat_mod;
  logic first_beat;
  logic last_beat;

  assign beat = th_tag.valid && !i_flush && (th_tag.mode == MODE_THRESHOLD)
      && !th_tag.masked && (32'(th_tag.mod) < N_MODULES);
  assign beat_mod = th_tag.mod;
  assign first_beat = th_tag.slot_cycle == 2'd0;
  assign last_beat = th_tag.slot_cycle == 2'd2;

  // WRITER STATE
  logic [ENTRY_COUNT_W-1:0] run_q;
  logic ok_q;
  logic run_mismatch;
  logic ok_mismatch;
  logic [ENTRY_COUNT_W-1:0] running;
  logic ok_before;
  logic [ENTRY_COUNT_W-1:0] total;
  logic [PTR_W-1:0] beat_wp;
  logic [PTR_W-1:0] beat_rp;
  logic [PTR_W-1:0] used;
  logic [REGION_W-1:0] base;
  logic fits;
  logic desc_free;
  logic store;

  assign running = first_beat ? '0 : run_q;
  assign ok_before = first_beat || ok_q;
  assign total = running + ENTRY_COUNT_W'(i_th_count);
  assign beat_wp = o_wp[beat_mod];
  assign beat_rp = o_rp[beat_mod];
  assign used = beat_wp - beat_rp;
  assign base = beat_wp[REGION_W-1:0] + REGION_W'(running);

  // The free space and the free descriptors are those left by the allocation
  // of the crossing now on the lanes. The allocation being built in this
  // crossing commits only at its last phase, after every beat of the record.
  assign fits = ok_before && (PTR_W'(total) <= PTR_W'(REGION_ENTRIES) - used);
  assign desc_free = (o_tail[beat_mod] - o_head[beat_mod]) < QUEUE_W'(DESCRIPTORS);
  assign store = beat && last_beat && fits && desc_free;

  vae_tmr_reg #(
      .WIDTH(ENTRY_COUNT_W)
  ) u_run (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (beat || i_flush),
      .i_d       (i_flush ? '0 : total),
      .o_q       (run_q),
      .o_mismatch(run_mismatch)
  );

  vae_tmr_reg #(
      .WIDTH(1)
  ) u_ok (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (beat || i_flush),
      .i_d       (fits && !i_flush),
      .o_q       (ok_q),
      .o_mismatch(ok_mismatch)
  );

  // ENTRY BANKS
  logic [RAM_ADDR_W-1:0] read_addr_base;
  logic [RAM_ADDR_W-1:0] write_addr_base;

  assign read_addr_base  = RAM_ADDR_W'(32'(i_read_mod) * BANK_ROWS);
  assign write_addr_base = RAM_ADDR_W'(32'(beat_mod) * BANK_ROWS);

  for (genvar b = 0; b < TBUF_BANKS; b++) begin : g_bank
    logic [BANK_SEL_W-1:0] lane;
    logic [BANK_SEL_W-1:0] read_lane;
    // the low offset bits are the bank index itself
    /* verilator lint_off UNUSEDSIGNAL */
    logic [REGION_W-1:0] write_offset;
    logic [REGION_W-1:0] read_offset;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [BANK_SEL_W-1:0] write_row;
    logic [BANK_SEL_W-1:0] read_row;
    logic we;

    // entry `lane` of the beat lands in this bank
    assign lane = BANK_SEL_W'(b) - base[BANK_SEL_W-1:0];
    assign write_offset = base[REGION_W-1:0] + REGION_W'(lane);
    assign read_lane = BANK_SEL_W'(b) - i_read_start[BANK_SEL_W-1:0];
    assign read_offset = i_read_start + REGION_W'(read_lane);
    assign write_row = write_offset[REGION_W-1:BANK_SEL_W];
    assign read_row = read_offset[REGION_W-1:BANK_SEL_W];
    assign we = beat && fits && (5'(lane) < i_th_count);

    vae_ram_1r1w #(
        .WIDTH(ENTRY_W),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (we),
        .i_waddr(write_addr_base + RAM_ADDR_W'(write_row)),
        .i_wdata(i_th_entries[lane]),
        .i_raddr(read_addr_base + RAM_ADDR_W'(read_row)),
        .o_rdata(o_read_data[b])
    );
  end

  // QUEUES
  logic [N_MODULES-1:0] mod_mismatch;

  for (genvar m = 0; m < N_MODULES; m++) begin : g_mod
    logic push;
    logic [QUEUE_W-1:0] count;
    logic [DESCRIPTORS-1:0] in_queue;
    logic [DESCRIPTORS-1:0] alive;
    logic [DESC_W-1:0] first_alive;
    logic any_alive;
    logic [QUEUE_W-1:0] new_head;
    logic [PTR_W-1:0] new_rp;
    logic [DESCRIPTORS-1:0] desc_mismatch;
    logic [3:0] ptr_mismatch;
    th_desc_t pushed;

    assign push = store && (32'(beat_mod) == m);
    assign o_push[m] = push;
    assign o_write_drop[m] = beat && last_beat && !store && (32'(beat_mod) == m);
    assign count = o_tail[m] - o_head[m];

    assign pushed = '{
            start: o_wp[m],
            count: total,
            crossing: th_tag.crossing,
            bx: th_tag.bx,
            deadline: th_tag.due + CROSS_W'(TRUNC_SLACK),
            remaining: record_words(total)
        };

    // in-queue descriptors that still hold unsent words after the commit
    always_comb begin
      for (int i = 0; i < DESCRIPTORS; i++) begin
        logic [DESC_W-1:0] position;
        position = DESC_W'(i) - o_head[m][DESC_W-1:0];
        in_queue[i] = QUEUE_W'(position) < count;
      end
      alive = '0;
      for (int o = 0; o < DESCRIPTORS; o++) begin
        logic [DESC_W-1:0] index;
        index = o_head[m][DESC_W-1:0] + DESC_W'(o);
        alive[o] = (QUEUE_W'(o) < count) && (i_commit_remaining[m][index] != '0);
      end
      first_alive = '0;
      any_alive   = 1'b0;
      for (int o = DESCRIPTORS - 1; o >= 0; o--) begin
        if (alive[o]) begin
          first_alive = DESC_W'(o);
          any_alive   = 1'b1;
        end
      end
    end

    // The head stops at the oldest record that still has words to send, so
    // its region start is where the free space ends.
    assign new_head = any_alive ? o_head[m] + QUEUE_W'(first_alive) : o_tail[m];
    assign new_rp   = any_alive ? o_desc[m][new_head[DESC_W-1:0]].start : o_wp[m];

    vae_tmr_reg #(
        .WIDTH(QUEUE_W)
    ) u_head (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (i_flush || i_commit),
        .i_d       (i_flush ? '0 : new_head),
        .o_q       (o_head[m]),
        .o_mismatch(ptr_mismatch[0])
    );

    vae_tmr_reg #(
        .WIDTH(QUEUE_W)
    ) u_tail (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (i_flush || push),
        .i_d       (i_flush ? '0 : o_tail[m] + QUEUE_W'(1)),
        .o_q       (o_tail[m]),
        .o_mismatch(ptr_mismatch[1])
    );

    vae_tmr_reg #(
        .WIDTH(PTR_W)
    ) u_wp (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (i_flush || push),
        .i_d       (i_flush ? '0 : o_wp[m] + PTR_W'(total)),
        .o_q       (o_wp[m]),
        .o_mismatch(ptr_mismatch[2])
    );

    vae_tmr_reg #(
        .WIDTH(PTR_W)
    ) u_rp (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (i_flush || i_commit),
        .i_d       (i_flush ? '0 : new_rp),
        .o_q       (o_rp[m]),
        .o_mismatch(ptr_mismatch[3])
    );

    // DESCRIPTORS
    for (genvar i = 0; i < DESCRIPTORS; i++) begin : g_desc
      logic push_here;
      logic commit_here;
      th_desc_t next;

      assign push_here   = push && (o_tail[m][DESC_W-1:0] == DESC_W'(i));
      assign commit_here = i_commit && in_queue[i] && !i_flush;

      always_comb begin
        next = o_desc[m][i];
        if (push_here) next = pushed;
        else next.remaining = i_commit_remaining[m][i];
      end

      vae_tmr_reg #(
          .WIDTH($bits(th_desc_t))
      ) u_desc (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_load    (push_here || commit_here),
          .i_d       (next),
          .o_q       (o_desc[m][i]),
          .o_mismatch(desc_mismatch[i])
      );

      always_ff @(posedge i_clk) begin
        if (push_here) o_desc_sum[m][i] <= i_th_sum;
      end
    end

    assign mod_mismatch[m] = |{desc_mismatch, ptr_mismatch};
  end

  assign o_seu = mod_mismatch;
  assign o_seu_global = run_mismatch || ok_mismatch;

  // ASSERTIONS
  a_beat_size :
  assert property (@(posedge i_clk) !i_rst_n || !beat || (i_th_count <= 5'(CELLS_PER_CYCLE)));

  for (genvar m = 0; m < N_MODULES; m++) begin : g_check
    a_queue_bound :
    assert property (@(posedge i_clk) !i_rst_n || ((o_tail[m] - o_head[m]) <= QUEUE_W'(DESCRIPTORS)));

    a_region_bound :
    assert property (@(posedge i_clk) !i_rst_n || ((o_wp[m] - o_rp[m]) <= PTR_W'(REGION_ENTRIES)));

    a_empty_region :
    assert property (@(posedge i_clk) !i_rst_n || (o_tail[m] != o_head[m]) || (o_wp[m] == o_rp[m]));

    // words leave in queue order, so only the oldest pending record is part-sent
    logic [DESCRIPTORS-1:0] part_sent;

    always_comb begin
      logic pending_seen;
      pending_seen = 1'b0;
      for (int o = 0; o < DESCRIPTORS; o++) begin
        logic [DESC_W-1:0] index;
        index = o_head[m][DESC_W-1:0] + DESC_W'(o);
        part_sent[o] = 1'b0;
        if ((QUEUE_W'(o) < (o_tail[m] - o_head[m])) && (o_desc[m][index].remaining != '0)) begin
          part_sent[o] = pending_seen &&
              (o_desc[m][index].remaining != record_words(o_desc[m][index].count));
          pending_seen = 1'b1;
        end
      end
    end

    a_one_part_sent :
    assert property (@(posedge i_clk) !i_rst_n || (part_sent == '0));

    a_push_not_commit :
    assert property (@(posedge i_clk) !i_rst_n || !o_push[m] || !i_commit
        || !g_mod[m].in_queue[o_tail[m][DESC_W-1:0]]);
  end

  // QUEUE SHAPE
  // Queued records lie back to back from the read pointer to the write pointer.
  a_run_bound :
  assert property (@(posedge i_clk) !i_rst_n || !beat || first_beat
      || (32'(run_q) <= CELLS_PER_CYCLE * 32'(th_tag.slot_cycle)));

  for (genvar m = 0; m < N_MODULES; m++) begin : g_shape
    logic [QUEUE_W-1:0] count;
    logic [PTR_W-1:0] filled;
    logic [DESCRIPTORS-1:0] chained;
    logic [DESCRIPTORS-1:0] enclosed;
    logic [DESCRIPTORS-1:0] sized;

    assign count  = o_tail[m] - o_head[m];
    assign filled = o_wp[m] - o_rp[m];

    always_comb begin
      for (int o = 0; o < DESCRIPTORS; o++) begin
        logic [DESC_W-1:0] index;
        logic [PTR_W-1:0] record_end;
        logic [PTR_W-1:0] next_start;
        logic [PTR_W-1:0] start_offset;
        logic [PTR_W:0] end_offset;
        index = o_head[m][DESC_W-1:0] + DESC_W'(o);
        record_end = o_desc[m][index].start + PTR_W'(o_desc[m][index].count);
        next_start = (QUEUE_W'(o + 1) < count) ? o_desc[m][index+DESC_W'(1)].start : o_wp[m];
        start_offset = o_desc[m][index].start - o_rp[m];
        end_offset = (PTR_W + 1)'(start_offset) + (PTR_W + 1)'(o_desc[m][index].count);
        chained[o] = (QUEUE_W'(o) >= count) || (record_end == next_start);
        enclosed[o] = (QUEUE_W'(o) >= count) || (end_offset <= (PTR_W + 1)'(filled));
        sized[o] = (QUEUE_W'(o) >= count) || ((o_desc[m][index].count <= ENTRY_COUNT_W'(CELLS))
            && (o_desc[m][index].remaining <= record_words(o_desc[m][index].count)));
      end
    end

    a_head_start :
    assert property (@(posedge i_clk) !i_rst_n || (count == '0)
        || (o_desc[m][o_head[m][DESC_W-1:0]].start == o_rp[m]));

    a_back_to_back :
    assert property (@(posedge i_clk) !i_rst_n || (&chained));

    a_record_inside :
    assert property (@(posedge i_clk) !i_rst_n || (&enclosed));

    a_record_size :
    assert property (@(posedge i_clk) !i_rst_n || (&sized));
  end

endmodule
