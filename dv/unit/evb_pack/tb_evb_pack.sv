// Pack unit testbench: replays copies from a stimulus file and checks every store write.
module tb_evb_pack
  import vae_pkg::*;
  import vae_evb_pkg::*;
#(
    parameter int unsigned N_MODULES = 3
);

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned MAX_EVENTS = 1024;
  localparam int unsigned MAX_WRITES = 8192;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned DRAIN_CYCLES = T_STORE_WRITE + STORE_ROWS + 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic copy_start;
  evb_mod_cfg_t [N_MODULES-1:0] mod_cfg;
  evb_thresholds_t [N_MODULES-1:0] threshold;
  logic result_valid;
  evb_copy_t result_copy;
  logic result_cut;
  bx_t event_bx;
  logic bx_bad;
  evb_result_t [N_MODULES-1:0] result;
  logic st_we;
  logic [EVB_SLOT_W-1:0] st_slot;
  logic [STORE_ROW_W-1:0] st_row;
  logic [STORE_MACROS-1:0][WORD_W-1:0] st_data;
  logic done;
  logic [EVB_SLOT_W-1:0] done_slot;
  logic [LENGTH_W-1:0] done_length;
  logic seu;

  vae_evb_pack #(
      .N_MODULES(N_MODULES)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_copy_start  (copy_start),
      .i_mod_cfg     (mod_cfg),
      .i_threshold   (threshold),
      .i_result_valid(result_valid),
      .i_result_copy (result_copy),
      .i_result_cut  (result_cut),
      .i_event_bx    (event_bx),
      .i_bx_bad      (bx_bad),
      .i_result      (result),
      .o_st_we       (st_we),
      .o_st_slot     (st_slot),
      .o_st_row      (st_row),
      .o_st_data     (st_data),
      .o_done        (done),
      .o_done_slot   (done_slot),
      .o_done_length (done_length),
      .o_seu         (seu)
  );

  always #1 clk = ~clk;

  // STIMULUS
  int events;
  int event_start[MAX_EVENTS];
  logic event_cut[MAX_EVENTS];
  logic event_before[MAX_EVENTS];
  logic event_bad[MAX_EVENTS];
  bx_t event_bx_of[MAX_EVENTS];
  logic [EVENT_W-1:0] event_number[MAX_EVENTS];
  logic [MISS_W-1:0] event_miss[MAX_EVENTS];
  logic [EVB_SLOT_W-1:0] event_slot[MAX_EVENTS];
  logic [1:0] event_mode[MAX_EVENTS][MAX_MODULES];
  evb_thresholds_t event_threshold[MAX_EVENTS][MAX_MODULES];
  evb_flags_t event_flags[MAX_EVENTS][MAX_MODULES];
  bx_t event_frame_bx[MAX_EVENTS][MAX_MODULES];
  evb_codes_t event_codes[MAX_EVENTS][MAX_MODULES];

  task automatic load_stimulus(input string path);
    int fd;
    int count;
    logic [31:0] fields[8];
    logic [31:0] mode;
    logic [31:0] flags;
    logic [31:0] frame_bx;
    logic [CODE_BITS-1:0] thresholds;
    logic [CODE_BITS-1:0] codes;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    events = 0;
    forever begin
      count = $fscanf(fd, "%h %h %h %h %h %h %h %h", fields[0], fields[1], fields[2], fields[3],
                      fields[4], fields[5], fields[6], fields[7]);
      if (count != 8) break;
      if (events == MAX_EVENTS) $fatal(1, "too many events in %s", path);
      event_start[events] = int'(fields[0]);
      event_cut[events] = fields[1][0];
      event_before[events] = fields[2][0];
      event_bad[events] = fields[3][0];
      event_bx_of[events] = BX_W'(fields[4]);
      event_number[events] = EVENT_W'(fields[5]);
      event_miss[events] = MISS_W'(fields[6]);
      event_slot[events] = EVB_SLOT_W'(fields[7]);
      for (int m = 0; m < MAX_MODULES; m++) begin
        count = $fscanf(fd, "%h %h %h %h %h", mode, thresholds, flags, frame_bx, codes);
        if (count != 5) $fatal(1, "short event line %0d in %s", events, path);
        event_mode[events][m] = mode[1:0];
        event_threshold[events][m] = thresholds;
        event_flags[events][m] = flags[4:0];
        event_frame_bx[events][m] = BX_W'(frame_bx);
        event_codes[events][m] = codes;
      end
      events++;
    end
    $fclose(fd);
  endtask

  // EXPECTED WRITES
  int writes;
  int write_cycle[MAX_WRITES];
  logic [EVB_SLOT_W-1:0] write_slot[MAX_WRITES];
  logic [STORE_ROW_W-1:0] write_row[MAX_WRITES];
  logic write_done[MAX_WRITES];
  logic [LENGTH_W-1:0] write_length[MAX_WRITES];
  logic [STORE_MACROS-1:0][WORD_W-1:0] write_data[MAX_WRITES];

  task automatic load_expected(input string path);
    int fd;
    int count;
    logic [31:0] fields[5];
    logic [31:0] word;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    writes = 0;
    forever begin
      count = $fscanf(fd, "%h %h %h %h %h", fields[0], fields[1], fields[2], fields[3], fields[4]);
      if (count != 5) break;
      if (writes == MAX_WRITES) $fatal(1, "too many writes in %s", path);
      write_cycle[writes] = int'(fields[0]);
      write_slot[writes] = EVB_SLOT_W'(fields[1]);
      write_row[writes] = STORE_ROW_W'(fields[2]);
      write_done[writes] = fields[3][0];
      write_length[writes] = LENGTH_W'(fields[4]);
      for (int w = 0; w < STORE_MACROS; w++) begin
        count = $fscanf(fd, "%h", word);
        if (count != 1) $fatal(1, "short write line %0d in %s", writes, path);
        write_data[writes][w] = word;
      end
      writes++;
    end
    $fclose(fd);
  endtask

  // DRIVERS
  // Settings outside their start cycle and copy fields outside their result cycle are random, so
  // a copy that takes them at the wrong time fails the comparison.
  task automatic drive_idle();
    copy_start = 1'b0;
    result_valid = 1'b0;
    for (int m = 0; m < N_MODULES; m++) begin
      mod_cfg[m].mode = evb_mode_e'($urandom_range(2));
      mod_cfg[m].delay = DELAY_W'($urandom);
      for (int i = 0; i < CELLS; i++) threshold[m][i] = CODE_W'($urandom);
      result[m].flags = evb_flags_t'($urandom);
      result[m].frame_bx = BX_W'($urandom);
      for (int i = 0; i < CELLS; i++) result[m].codes[i] = CODE_W'($urandom);
    end
    result_copy = '0;
    result_copy.event_number = EVENT_W'($urandom);
    result_copy.miss = MISS_W'($urandom);
    result_copy.slot = EVB_SLOT_W'($urandom);
    result_copy.x = CROSS_W'($urandom);
    result_copy.before_start = 1'($urandom);
    result_cut = 1'($urandom);
    event_bx = BX_W'($urandom);
    bx_bad = 1'($urandom);
  endtask

  // The ring keeps a copy's module results until a later copy replaces them: the flags and frame
  // BX with the later copy's results, and the codes from the first row capture (its P1 + 6) of a
  // later copy that reads the ring.
  task automatic drive_held(input int e, input int cycle);
    logic codes_kept;
    codes_kept = 1'b1;
    for (int later = e + 1; later < events && event_start[later] + 6 <= cycle; later++) begin
      if (!event_cut[later] && !event_before[later]) codes_kept = 1'b0;
    end
    for (int m = 0; m < N_MODULES; m++) begin
      result[m].flags = event_flags[e][m];
      result[m].frame_bx = event_frame_bx[e][m];
      if (codes_kept) result[m].codes = event_codes[e][m];
    end
  endtask

  task automatic drive_start(input int e);
    copy_start = 1'b1;
    for (int m = 0; m < N_MODULES; m++) begin
      mod_cfg[m].mode = evb_mode_e'(event_mode[e][m]);
      threshold[m] = event_threshold[e][m];
    end
  endtask

  task automatic drive_result(input int e);
    result_valid = 1'b1;
    result_copy.event_number = event_number[e];
    result_copy.miss = event_miss[e];
    result_copy.slot = event_slot[e];
    result_copy.before_start = event_before[e];
    result_cut = event_cut[e];
    event_bx = event_bx_of[e];
    bx_bad = event_bad[e];
    for (int m = 0; m < N_MODULES; m++) begin
      result[m].flags = event_flags[e][m];
      result[m].frame_bx = event_frame_bx[e][m];
      result[m].codes = event_codes[e][m];
    end
  endtask

  // UPSETS
  // A hook is bound into every vae_tmr_reg. Half of the upsets go to the registers that set a
  // packet's length or layout, which must be triplicated to carry a hook at all.
  int hook_hits[$];  // three bits a hook, one per copy
  int tag_hooks[$];

  function automatic string hook_of(input string path);
    return {"tb_evb_pack.u_dut.", path, ".u_tb_upset"};
  endfunction

  function automatic int find_hook(input string path, input bit tag);
    for (int unsigned h = 0; h < vae_tb_pkg::upset_count; h++) begin
      if (vae_tb_pkg::upset_name[h] == hook_of(path)) begin
        if (tag) tag_hooks.push_back(int'(h));
        return 0;
      end
    end
    $display("no triplicated register %s", path);
    return 1;
  endfunction

  task automatic find_hooks(output int missing);
    string general[$];
    string tags[$];
    general = '{"u_pointer", "g_slot[0].u_mode", "g_slot[1].u_mode", "g_slot[0].u_threshold",
                "g_slot[1].u_threshold", "u_crc.u_fetch", "u_crc.u_write", "u_crc.u_output"};
    tags = '{"g_context[0].u_state", "g_context[1].u_state", "u_fill", "u_packet",
             "u_zs.u_compare_tags", "u_zs.u_count_tags", "u_zs.u_squeeze_tags", "u_zs.u_length"};
    missing = 0;
    foreach (general[r]) missing += find_hook(general[r], 0);
    foreach (tags[r]) missing += find_hook(tags[r], 1);
    for (int unsigned h = 0; h < vae_tb_pkg::upset_count; h++) hook_hits.push_back(0);
  endtask

  task automatic upset();
    int unsigned h;
    if ($urandom_range(1) == 0) h = $urandom_range(vae_tb_pkg::upset_count - 1);
    else h = tag_hooks[$urandom_range(tag_hooks.size() - 1)];
    vae_tb_pkg::upset_target = int'(h);
    vae_tb_pkg::upset_copy = $urandom_range(2);
    vae_tb_pkg::upset_bit = $urandom_range(vae_tb_pkg::upset_width[h] - 1);
    vae_tb_pkg::upset_request++;
    hook_hits[h] |= 1 << vae_tb_pkg::upset_copy;
  endtask

  // CHECKS
  int errors;
  int next_write;
  int upsets_seen;

  task automatic check_outputs(input int cycle);
    if (seu) begin
      errors++;
      if (errors < 10) $display("cycle %0d: o_seu without an upset", cycle);
    end
    if (!st_we) begin
      if (done) begin
        errors++;
        if (errors < 10) $display("cycle %0d: o_done without a row write", cycle);
      end
      if (next_write < writes && write_cycle[next_write] == cycle) begin
        errors++;
        if (errors < 10) $display("cycle %0d: row write %0d missing", cycle, next_write);
        next_write++;
      end
      return;
    end
    if (next_write >= writes || write_cycle[next_write] != cycle) begin
      errors++;
      if (errors < 10) $display("cycle %0d: unexpected row write (slot %0d row %0d)", cycle, st_slot,
                                st_row);
      return;
    end
    if (st_slot != write_slot[next_write] || st_row != write_row[next_write]
        || st_data != write_data[next_write] || done != write_done[next_write]
        || (done && (done_slot != write_slot[next_write]
        || done_length != write_length[next_write]))) begin
      errors++;
      if (errors < 10) begin
        $display("cycle %0d: write %0d slot %0d row %0d done %0d length %0d, expected slot %0d row %0d done %0d length %0d",
                 cycle, next_write, st_slot, st_row, done, done_length, write_slot[next_write],
                 write_row[next_write], write_done[next_write], write_length[next_write]);
        for (int w = 0; w < STORE_MACROS; w++) begin
          $display("  word %0d: %08h expected %08h", w, st_data[w], write_data[next_write][w]);
        end
      end
    end
    next_write++;
  endtask

  // MAIN
  initial begin
    string stim_path;
    string expect_path;
    int upset_rate;
    int last_cycle;
    int start_index;
    int result_index;
    int missing;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim");
    if (!$value$plusargs("expect=%s", expect_path)) $fatal(1, "no +expect");
    if (!$value$plusargs("upsets=%d", upset_rate)) upset_rate = 0;
    load_stimulus(stim_path);
    load_expected(expect_path);
    errors = 0;
    next_write = 0;
    upsets_seen = 0;

    // reset, with random inputs that it must ignore
    drive_idle();
    for (int r = 0; r < RESET_CYCLES; r++) begin
      @(negedge clk);
      if (r > 0 && (st_we || done)) begin
        errors++;
        $display("reset cycle %0d: store write during reset", r);
      end
      drive_idle();
      copy_start = 1'($urandom);
      result_valid = 1'($urandom);
    end

    // the bound hooks have registered by now
    find_hooks(missing);
    errors += missing;

    last_cycle = (events > 0) ? event_start[events-1] + DRAIN_CYCLES : 0;
    start_index = 0;
    result_index = 0;
    for (int cycle = 0; cycle <= last_cycle; cycle++) begin
      if (cycle > 0) @(negedge clk);
      rst_n = 1'b1;
      check_outputs(cycle);
      drive_idle();
      if (result_index > 0) drive_held(result_index - 1, cycle);
      if (start_index < events && event_start[start_index] == cycle) begin
        drive_start(start_index);
        start_index++;
      end
      if (result_index < events && event_start[result_index] + T_RESULT == cycle) begin
        drive_result(result_index);
        result_index++;
      end
      if (upset_rate > 0 && missing == 0 && $urandom_range(upset_rate - 1) == 0) begin
        upset();
        #0.1;
        if (!seu) begin
          errors++;
          if (errors < 10)
            $display("cycle %0d: upset in %s not flagged", cycle,
                     vae_tb_pkg::upset_name[vae_tb_pkg::upset_target]);
        end
        upsets_seen++;
      end
    end

    if (next_write != writes) begin
      errors++;
      $display("%0d of %0d row writes seen", next_write, writes);
    end
    if (upset_rate > 0) begin
      if (int'(vae_tb_pkg::upset_done) != upsets_seen) begin
        errors++;
        $display("hooks applied %0d of %0d upsets", vae_tb_pkg::upset_done, upsets_seen);
      end
      foreach (hook_hits[h]) begin
        if (hook_hits[h] != 7) begin
          errors++;
          $display("upset hook %s missed copies %b", vae_tb_pkg::upset_name[h], 3'(~hook_hits[h]));
        end
      end
    end
    $display("%0d events, %0d row writes, %0d upsets", events, writes, upsets_seen);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
