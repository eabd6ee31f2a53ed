// Scheduler unit testbench: replays record beats from a stimulus file and logs every crossing.
module tb_sched
  import vae_pkg::*;
#(
    parameter int unsigned N_MODULES = 3,
    parameter int unsigned N_LANES   = 7
);

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned MAX_CROSSINGS = 4096;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned END_RESET = 5;  // starts in phase 4 of the last crossing
  localparam int unsigned GLOBAL_TARGETS = 7 + RING_DEPTH;
  localparam int unsigned MODULE_TARGETS = 4 + DESCRIPTORS + RING_DEPTH + 7;
  localparam int unsigned TARGETS = GLOBAL_TARGETS + MODULE_TARGETS * N_MODULES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run;
  logic [PHASE_W-1:0] phase;
  crossing_t crossing;
  logic flush;
  out_cfg_t [N_MODULES-1:0] out_cfg;
  logic [LAT_W-1:0] out_latency;
  tag_t enc_tag;
  werr_t enc_werr;
  logic [LATENTS-1:0][LATENT_W-1:0] latents;
  tag_t topn_tag;
  logic [FIXED_WORDS_MAX-1:0][LANE_W-1:0] topn_words;
  tag_t th_tag;
  logic [4:0] th_count;
  entry_t [CELLS_PER_CYCLE-1:0] th_entries;
  logic [SUM_W-1:0] th_sum;
  logic [N_LANES-1:0][LANE_W-1:0] lane_data;
  logic lane_strobe;
  logic [N_MODULES-1:0][DESC_W:0] trunc;
  logic [2:0] fixed_discard;
  logic rpt_valid;
  logic [N_MODULES-1:0] rpt_fixed_late;
  logic [N_MODULES-1:0] rpt_fixed_missing;
  logic [N_MODULES-1:0] rpt_th_overdue;
  logic [N_MODULES-1:0] seu;
  logic seu_global;

  vae_sched #(
      .N_MODULES(N_MODULES),
      .N_LANES  (N_LANES)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_run              (run),
      .i_phase            (phase),
      .i_crossing         (crossing),
      .i_flush            (flush),
      .i_out_cfg          (out_cfg),
      .i_out_latency      (out_latency),
      .i_enc_tag          (enc_tag),
      .i_enc_werr         (enc_werr),
      .i_latents          (latents),
      .i_topn_tag         (topn_tag),
      .i_topn_words       (topn_words),
      .i_th_tag           (th_tag),
      .i_th_count         (th_count),
      .i_th_entries       (th_entries),
      .i_th_sum           (th_sum),
      .o_lane_data        (lane_data),
      .o_lane_strobe      (lane_strobe),
      .o_trunc            (trunc),
      .o_fixed_discard    (fixed_discard),
      .o_rpt_valid        (rpt_valid),
      .o_rpt_fixed_late   (rpt_fixed_late),
      .o_rpt_fixed_missing(rpt_fixed_missing),
      .o_rpt_th_overdue   (rpt_th_overdue),
      .o_seu              (seu),
      .o_seu_global       (seu_global)
  );

  always #1 clk = ~clk;

  // STIMULUS STORE
  typedef struct {
    int cycle;
    tag_t tag;
    logic dbe;
    logic [63:0] latents;
    logic [FIXED_WORDS_MAX-1:0][LANE_W-1:0] words;
    int count;
    int sum;
    entry_t [CELLS_PER_CYCLE-1:0] entries;
  } beat_t;

  out_cfg_t [N_MODULES-1:0] cfg_of[MAX_CROSSINGS];
  int latency_of[MAX_CROSSINGS];
  int flush_cycle[$];
  int flush_cut[$];  // phases kept by the crossing before each relock boundary
  beat_t enc_beats[$];
  beat_t topn_beats[$];
  beat_t th_beats[$];
  int total_cycles;

  typedef struct {
    int cycle;
    int target;
    int copy;
    int bit_index;
  } upset_t;

  upset_t upsets[$];

  function automatic tag_t make_tag(int m, int c, int bx, int masked, int due, int mode, int top_n,
                                    int k);
    tag_t tag;
    tag = '0;
    tag.valid = 1'b1;
    tag.mod = MOD_W'(m);
    tag.slot_cycle = 2'(k);
    tag.crossing = CROSS_W'(c);
    tag.bx = BX_W'(bx);
    tag.masked = masked[0];
    tag.due = CROSS_W'(due);
    tag.mode = mode_e'(mode);
    tag.top_n = TOPN_W'(top_n);
    return tag;
  endfunction

  task automatic load_stimulus(input string path);
    int fd;
    string line;
    string kind;
    int code;
    int values[40];
    logic [63:0] wide;
    logic [31:0] w[5];
    logic [15:0] e[16];
    beat_t beat;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      code = $fgets(line, fd);
      if (code == 0 || line.len() < 2) continue;
      kind = line.substr(0, 0);
      beat = '{default: '0};
      case (kind)
        "P": begin
          code = $sscanf(line, "P %d %d %d", values[0], values[1], values[2]);
          if (values[0] != N_MODULES || values[1] != N_LANES)
            $fatal(1, "stimulus made for %0d modules and %0d lanes", values[0], values[1]);
          total_cycles = values[2];
        end
        "O": begin
          code = $sscanf(
              line,
              "O %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8],
              values[9],
              values[10],
              values[11],
              values[12],
              values[13],
              values[14],
              values[15],
              values[16]
          );
          latency_of[values[0]] = values[1];
          for (int m = 0; m < N_MODULES; m++) begin
            cfg_of[values[0]][m].mode = mode_e'(values[2+5*m]);
            cfg_of[values[0]][m].top_n = TOPN_W'(values[3+5*m]);
            cfg_of[values[0]][m].guarantee = GUAR_W'(values[4+5*m]);
            cfg_of[values[0]][m].cap = GUAR_W'(values[5+5*m]);
            cfg_of[values[0]][m].quantum = QUANTUM_W'(values[6+5*m]);
          end
        end
        "F": begin
          code = $sscanf(line, "F %d %d", values[0], values[1]);
          if (code != 2 || values[1] < 1 || values[1] > 8) $fatal(1, "bad relock line: %s", line);
          flush_cycle.push_back(values[0]);
          flush_cut.push_back(values[1]);
        end
        "U": begin
          code = $sscanf(line, "U %d %d %d %d", values[0], values[1], values[2], values[3]);
          if (values[1] >= TARGETS || values[2] > 2)
            $fatal(1, "upset of target %0d copy %0d, only %0d targets", values[1], values[2],
                   TARGETS);
          upsets.push_back('{values[0], values[1], values[2], values[3]});
        end
        "E": begin
          code = $sscanf(
              line,
              "E %d %d %d %d %d %d %d %d %d %h",
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8],
              wide
          );
          beat.cycle = values[0];
          beat.tag = make_tag(values[1], values[2], values[3], values[4], values[5], values[6],
                              values[7], 2);
          beat.dbe = values[8][0];
          beat.latents = wide;
          enc_beats.push_back(beat);
        end
        "N": begin
          code = $sscanf(
              line,
              "N %d %d %d %d %d %d %d %d %h %h %h %h %h",
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              w[0],
              w[1],
              w[2],
              w[3],
              w[4]
          );
          beat.cycle = values[0];
          beat.tag = make_tag(values[1], values[2], values[3], values[4], values[5], values[6],
                              values[7], 2);
          for (int i = 0; i < 5; i++) beat.words[i] = w[i];
          topn_beats.push_back(beat);
        end
        "H": begin
          code = $sscanf(
              line,
              "H %d %d %d %d %d %d %d %d %d %d %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8],
              values[9],
              values[10],
              e[0],
              e[1],
              e[2],
              e[3],
              e[4],
              e[5],
              e[6],
              e[7],
              e[8],
              e[9],
              e[10],
              e[11],
              e[12],
              e[13],
              e[14],
              e[15]
          );
          beat.cycle = values[0];
          beat.tag = make_tag(values[1], values[2], values[3], values[4], values[5], values[6],
                              values[7], values[8]);
          beat.count = values[9];
          beat.sum = values[10];
          for (int i = 0; i < 16; i++) beat.entries[i] = e[i][ENTRY_W-1:0];
          th_beats.push_back(beat);
        end
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  // UPSETS
  // Each target below flips one bit of one copy when the driver names it. The
  // bit index is taken modulo the register width.
  event upset_request;
  int upset_target = -1;
  int upset_copy;
  int upset_bit;
  int flips[TARGETS];

`define TB_FLIP(TARGET, PATH) \
  always @(upset_request) begin \
    if (upset_target == (TARGET)) begin \
      PATH.copy_r[upset_copy][upset_bit % $bits(PATH.copy_r[0])] ^= 1'b1; \
      flips[TARGET]++; \
    end \
  end

  `TB_FLIP(0, u_dut.u_tbuf.u_run)
  `TB_FLIP(1, u_dut.u_tbuf.u_ok)
  `TB_FLIP(2, u_dut.u_alloc.u_work_ctrl)
  `TB_FLIP(3, u_dut.u_alloc.u_extra)
  `TB_FLIP(4, u_dut.u_alloc.u_ptr)
  `TB_FLIP(5, u_dut.u_format.u_strobe)
  `TB_FLIP(6, u_dut.u_format.u_report)

  for (genvar e = 0; e < RING_DEPTH; e++) begin : g_upset_cross
    `TB_FLIP(7 + e, u_dut.u_ring.g_cross[e].u_cross)
  end

  for (genvar m = 0; m < N_MODULES; m++) begin : g_upset_mod
    localparam int BASE = GLOBAL_TARGETS + MODULE_TARGETS * m;
    localparam int RING = BASE + 4 + DESCRIPTORS;
    localparam int ALLOC = RING + RING_DEPTH;

    `TB_FLIP(BASE, u_dut.u_tbuf.g_mod[m].u_head)
    `TB_FLIP(BASE + 1, u_dut.u_tbuf.g_mod[m].u_tail)
    `TB_FLIP(BASE + 2, u_dut.u_tbuf.g_mod[m].u_wp)
    `TB_FLIP(BASE + 3, u_dut.u_tbuf.g_mod[m].u_rp)

    for (genvar i = 0; i < DESCRIPTORS; i++) begin : g_desc
      `TB_FLIP(BASE + 4 + i, u_dut.u_tbuf.g_mod[m].g_desc[i].u_desc)
    end

    for (genvar e = 0; e < RING_DEPTH; e++) begin : g_ring
      `TB_FLIP(RING + e, u_dut.u_ring.g_mod[m].g_entry[e].u_ctrl)
    end

    `TB_FLIP(ALLOC, u_dut.u_alloc.g_scan[m].u_scan)
    `TB_FLIP(ALLOC + 1, u_dut.u_alloc.g_fetch[m].u_fetch)
    `TB_FLIP(ALLOC + 2, u_dut.u_alloc.g_work[m].u_work)
    `TB_FLIP(ALLOC + 3, u_dut.u_alloc.g_plan[m].u_plan)
    `TB_FLIP(ALLOC + 4, u_dut.u_alloc.g_state[m].u_drr)
    `TB_FLIP(ALLOC + 5, u_dut.u_alloc.g_state[m].u_flags)
    `TB_FLIP(ALLOC + 6, u_dut.u_ring.g_mod[m].u_stale)
  end

`undef TB_FLIP

  // A relock boundary cuts the crossing before it short, so its last cycles never happen.
  function automatic bit skipped(input int cycle);
    foreach (flush_cycle[f]) begin
      if (cycle >= flush_cycle[f] - 9 + flush_cut[f] && cycle < flush_cycle[f]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // LANE CHECKS
  // Between strobes the lanes hold the words of the last strobe. After a relock boundary R they
  // hold them in R and read zero from R + 1 to the next boundary.
  logic [N_LANES-1:0][LANE_W-1:0] held;
  int lane_errors = 0;
  int relocks_seen = 0;

  task automatic lane_error(input string what);
    lane_errors++;
    if (lane_errors <= 10) $error("%s", what);
  endtask

  // DRIVE AND LOG
  initial begin
    string stim_path;
    string out_path;
    int out_fd;
    int cycle;
    int x;
    int trunc_total[3];
    int discard_total;
    int enc_next;
    int topn_next;
    int th_next;
    int flush_next;
    int upset_next;
    logic upset_now;
    int seu_cycles;
    int extra_reads;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "+stim= missing");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "+out= missing");
    load_stimulus(stim_path);
    out_fd = $fopen(out_path, "w");

    run = 1'b0;
    phase = '0;
    crossing = '0;
    flush = 1'b0;
    out_cfg = cfg_of[0];
    out_latency = '0;
    enc_tag = '0;
    enc_werr = '0;
    latents = '0;
    topn_tag = '0;
    topn_words = '0;
    th_tag = '0;
    th_count = '0;
    th_entries = '0;
    th_sum = '0;
    trunc_total = '{0, 0, 0};
    discard_total = 0;
    enc_next = 0;
    topn_next = 0;
    th_next = 0;
    flush_next = 0;
    upset_next = 0;
    seu_cycles = 0;
    foreach (flips[t]) flips[t] = 0;
    extra_reads = 0;

    // Every negedge below comes after the first reset edge.
    held = '0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      if (lane_data != '0 || lane_strobe || rpt_valid) lane_error("lanes not cleared by reset");
    end
    rst_n = 1'b1;

    for (cycle = 0; cycle < total_cycles; cycle++) begin
      if (skipped(cycle)) continue;
      @(negedge clk);
      x = cycle / 9 + 1;
      run = 1'b1;
      phase = PHASE_W'(cycle % 9);
      crossing = CROSS_W'(cycle / 9);

      // Reset over the last cycles. The timer stops from the cycle after the first reset edge.
      if (cycle >= total_cycles - END_RESET) rst_n = 1'b0;
      if (cycle > total_cycles - END_RESET) begin
        run = 1'b0;
        phase = '0;
        crossing = '0;
      end
      out_cfg = cfg_of[x];
      out_latency = LAT_W'(latency_of[x]);
      flush = (flush_next < flush_cycle.size()) && (flush_cycle[flush_next] == cycle);
      if (flush) flush_next++;

      enc_tag = '0;
      if ((enc_next < enc_beats.size()) && (enc_beats[enc_next].cycle == cycle)) begin
        enc_tag  = enc_beats[enc_next].tag;
        enc_werr = '{sbe: 1'b0, dbe: enc_beats[enc_next].dbe};
        latents  = enc_beats[enc_next].latents;
        enc_next++;
      end
      topn_tag = '0;
      if ((topn_next < topn_beats.size()) && (topn_beats[topn_next].cycle == cycle)) begin
        topn_tag   = topn_beats[topn_next].tag;
        topn_words = topn_beats[topn_next].words;
        topn_next++;
      end
      th_tag   = '0;
      th_count = '0;
      if ((th_next < th_beats.size()) && (th_beats[th_next].cycle == cycle)) begin
        th_tag = th_beats[th_next].tag;
        th_count = 5'(th_beats[th_next].count);
        th_entries = th_beats[th_next].entries;
        th_sum = SUM_W'(th_beats[th_next].sum);
        th_next++;
      end

      upset_now = (upset_next < upsets.size()) && (upsets[upset_next].cycle == cycle);
      if (upset_now) begin
        upset_target = upsets[upset_next].target;
        upset_copy = upsets[upset_next].copy;
        upset_bit = upsets[upset_next].bit_index;
        upset_next++;
        ->upset_request;
      end

      #0.5;
      if (!rst_n && cycle > total_cycles - END_RESET) begin
        if (lane_data != '0 || lane_strobe || rpt_valid)
          lane_error($sformatf("lanes not zero in cycle %0d after the first reset edge", cycle));
      end else if (flush) begin
        relocks_seen++;
        if (lane_strobe) lane_error($sformatf("lane strobe at the relock boundary %0d", cycle));
        if (lane_data != held)
          lane_error($sformatf("lanes changed at the relock boundary %0d", cycle));
      end else if (lane_strobe && phase != '0) begin
        lane_error($sformatf("lane strobe in phase %0d, cycle %0d", phase, cycle));
      end else if (!lane_strobe && lane_data != held) begin
        lane_error($sformatf("lanes changed without a strobe in cycle %0d", cycle));
      end
      if (lane_strobe) held = lane_data;
      if (flush) held = '0;

      if (lane_strobe) begin
        $fwrite(out_fd, "L %0d", cycle / 9);
        for (int n = 0; n < N_LANES; n++) $fwrite(out_fd, " %08x", lane_data[n]);
        $fwrite(out_fd, "\n");
        if (!rpt_valid) $error("report missing at crossing %0d", cycle / 9);
        $fwrite(out_fd, "R %0d %0d %0d %0d\n", cycle / 9, rpt_fixed_late, rpt_fixed_missing,
                rpt_th_overdue);
        $fwrite(out_fd, "C %0d %0d %0d %0d %0d\n", cycle / 9, trunc_total[0], trunc_total[1],
                trunc_total[2], discard_total);
      end
      for (int m = 0; m < N_MODULES; m++) trunc_total[m] += int'(trunc[m]);
      discard_total += int'(fixed_discard);
      if (rst_n && (fixed_discard != '0)) $fwrite(out_fd, "D %0d %0d\n", cycle, fixed_discard);
      if (upset_now || (seu != '0) || seu_global)
        $fwrite(out_fd, "S %0d %0d:%0d\n", cycle, seu, seu_global);
      if (!upset_now && ((seu != '0) || seu_global)) seu_cycles++;
      if (phase == PHASE_W'(PH_EXTRA)) extra_reads += int'(u_dut.u_alloc.extra_count);
    end

    if (enc_next != enc_beats.size() || th_next != th_beats.size() || topn_next != topn_beats.size())
      $error("beats left over");
    if (relocks_seen != flush_cycle.size())
      $error("%0d relock boundaries driven, %0d expected", relocks_seen, flush_cycle.size());
    $display("extra buffer reads: %0d", extra_reads);
    if ($test$plusargs("require_extra") && extra_reads == 0)
      $error("no extra buffer read exercised");
    if (seu_cycles != 0) $error("SEU reported in %0d cycles without an upset", seu_cycles);
    if (upset_next != upsets.size()) $error("upsets left over");
    if (upsets.size() != 0) begin
      for (int t = 0; t < TARGETS; t++) begin
        if (flips[t] != 1) $error("target %0d flipped %0d times", t, flips[t]);
      end
    end
    $fclose(out_fd);
    $finish;
  end

endmodule
