// Buffer pointers never leave their module's region, and writes land only in free space.
module fv_sched_region
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 2
) (
    input logic                                                      i_clk,
    input logic                                                      i_rst_n,
    input logic                                                      i_flush,
    input tag_t                                                      i_th_tag,
    input logic [          4:0]                                      i_th_count,
    input logic                                                      i_commit,
    input logic [N_MODULES-1:0][DESCRIPTORS-1:0][RECORD_WORDS_W-1:0] i_commit_remaining,
    input logic [    MOD_W-1:0]                                      i_read_mod,
    input logic [ REGION_W-1:0]                                      i_read_start
);

  localparam int unsigned RAM_ADDR_W = $clog2(N_MODULES * BANK_ROWS);

  logic [N_MODULES-1:0][QUEUE_W-1:0] head;
  logic [N_MODULES-1:0][QUEUE_W-1:0] tail;
  logic [N_MODULES-1:0][  PTR_W-1:0] wp;
  logic [N_MODULES-1:0][  PTR_W-1:0] rp;

  vae_tbuf #(
      .N_MODULES(N_MODULES)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_th_tag          (i_th_tag),
      .i_th_count        (i_th_count),
      .i_th_entries      ('0),
      .i_th_sum          ('0),
      .i_commit          (i_commit),
      .i_commit_remaining(i_commit_remaining),
      .i_read_mod        (i_read_mod),
      .i_read_start      (i_read_start),
      .o_read_data       (),
      .o_desc            (),
      .o_desc_sum        (),
      .o_head            (head),
      .o_tail            (tail),
      .o_wp              (wp),
      .o_rp              (rp),
      .o_push            (),
      .o_write_drop      (),
      .o_seu             (),
      .o_seu_global      ()
  );

  // ENVIRONMENT
  // Beats follow the slot schedule: module m in phases 3m to 3m + 2, one
  // beat per slot cycle, with the same tag fields for the whole record.
  logic first_r = 1'b1;
  logic [PHASE_W-1:0] phase_r;
  tag_t tag_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    tag_r   <= i_th_tag;
    if (!i_rst_n || (phase_r == PHASE_W'(PHASES - 1))) phase_r <= '0;
    else phase_r <= phase_r + PHASE_W'(1);
  end

  always_comb begin
    if (first_r)
      assume (!i_rst_n);
      else assume (i_rst_n);
    assume (i_th_count <= 5'(CELLS_PER_CYCLE));
    assume (32'(i_read_mod) < N_MODULES);
    assume (32'(i_th_tag.mod) == 32'(phase_r) / SLOT_CYCLES);
    assume (32'(i_th_tag.slot_cycle) == 32'(phase_r) % SLOT_CYCLES);
    if (i_th_tag.slot_cycle != 2'd0) begin
      assume (i_th_tag.valid == tag_r.valid);
      assume (i_th_tag.mode == tag_r.mode);
      assume (i_th_tag.masked == tag_r.masked);
    end
  end

  // A commit only takes words away, and words leave in queue order. The
  // buffer reads the commit words only in a commit cycle.
  always_comb begin
    for (int m = 0; m < N_MODULES; m++) begin
      logic pending_seen;
      pending_seen = 1'b0;
      for (int o = 0; o < DESCRIPTORS; o++) begin
        logic [DESC_W-1:0] index;
        index = head[m][DESC_W-1:0] + DESC_W'(o);
        if (i_commit && (QUEUE_W'(o) < (tail[m] - head[m]))) begin
          assume (i_commit_remaining[m][index] <= u_dut.o_desc[m][index].remaining);
          if (i_commit_remaining[m][index] != '0) begin
            if (pending_seen)
              assume (i_commit_remaining[m][index] == u_dut.o_desc[m][index].remaining);
            pending_seen = 1'b1;
          end
        end
      end
    end
  end

  // PROPERTY
  always_comb begin
    if (!first_r) begin
      for (int m = 0; m < N_MODULES; m++) begin
        assert ((wp[m] - rp[m]) <= PTR_W'(REGION_ENTRIES));
        assert ((tail[m] - head[m]) <= QUEUE_W'(DESCRIPTORS));
      end
    end
  end

  // STATE INVARIANTS
  // The buffer carries the same facts as concurrent assertions, except the
  // agreement of register copies, which holds only because no upset is
  // injected in the proof.
  always_comb begin
    if (!first_r) begin
      assert (phase_r < PHASE_W'(PHASES));
      assert ((u_dut.o_seu == '0) && !u_dut.o_seu_global);
      if (u_dut.beat && (i_th_tag.slot_cycle != '0))
        assert (32'(u_dut.run_q) <= CELLS_PER_CYCLE * 32'(i_th_tag.slot_cycle));
    end
  end

  for (genvar m = 0; m < N_MODULES; m++) begin : g_queue
    fv_queue_check u_check (
        .i_check(!first_r),
        .i_desc (u_dut.o_desc[m]),
        .i_head (head[m]),
        .i_tail (tail[m]),
        .i_wp   (wp[m]),
        .i_rp   (rp[m])
    );
  end

  for (genvar b = 0; b < TBUF_BANKS; b++) begin : g_bank
    logic [PTR_W-1:0] offset;
    logic [PTR_W-1:0] used;

    assign offset = u_dut.beat_wp + PTR_W'(u_dut.running) + PTR_W'(u_dut.g_bank[b].lane);
    assign used   = u_dut.beat_wp - u_dut.beat_rp;

    always_comb begin
      if (!first_r) begin
        if (u_dut.g_bank[b].we) begin
          assert (32'(u_dut.g_bank[b].u_ram.i_waddr) / BANK_ROWS == 32'(u_dut.beat_mod));
          assert ((offset - u_dut.beat_rp) < PTR_W'(REGION_ENTRIES));
          assert ((offset - u_dut.beat_rp) >= used);
        end
        assert (32'(u_dut.g_bank[b].u_ram.i_raddr) / BANK_ROWS == 32'(i_read_mod));
      end
    end
  end

endmodule
