// APB3 master that plays the queued operations one at a time.
module vae_apb_bfm
  import vae_tb_pkg::*;
(
    input  logic        i_clk,
    input  longint      i_cycle,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  timeunit 1ns; timeprecision 100ps;

  apb_op_t     operation;
  apb_result_t result;

  task automatic drive_idle();
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'($urandom);
    o_paddr   = 12'($urandom);
    o_pwdata  = $urandom;
  endtask

  // Inputs change one time unit after the rising edge and the response is
  // sampled at the falling edge, so a combinational PREADY is seen in time.
  initial begin
    apb_busy = 1'b0;
    drive_idle();
    forever begin
      @(posedge i_clk);
      #1;
      if (apb_queue.size() == 0 || apb_queue[0].start > i_cycle) begin
        drive_idle();
        continue;
      end

      // SETUP PHASE
      operation      = apb_queue.pop_front();
      apb_busy       = 1'b1;
      result         = '{default: '0};
      result.index   = operation.index;
      result.setup   = i_cycle;
      o_psel         = 1'b1;
      o_penable      = 1'b0;
      o_pwrite       = operation.write;
      o_paddr        = operation.addr;
      o_pwdata       = operation.write ? operation.data : $urandom;

      // ACCESS PHASE
      @(posedge i_clk);
      #1;
      o_penable = 1'b1;
      forever begin
        @(negedge i_clk);
        if (i_pready === 1'b1) break;
        if (i_cycle - result.setup >= longint'(APB_TIMEOUT_CYCLES)) begin
          result.timeout = 1'b1;
          break;
        end
        @(posedge i_clk);
        #1;
      end

      result.done   = i_cycle;
      result.rdata  = i_prdata;
      result.slverr = i_pslverr;
      apb_results.push_back(result);
      apb_busy = 1'b0;
    end
  end

  // ASSERTIONS
  a_enable_after_setup :
  assert property (@(posedge i_clk) $rose(o_penable) |-> $past(o_psel) && !$past(o_penable));

  a_stable_in_access :
  assert property (@(posedge i_clk) o_penable && $past(o_penable) && $past(o_psel) && !$past(i_pready)
                   |-> $stable(o_paddr) && $stable(o_pwrite) && $stable(o_pwdata));

endmodule
