// =============================================================================
// tb_rst_clk_timers.sv : wake timer register model and fire checker
// =============================================================================

`timescale 1ns / 1ps

module tb_rst_clk_timers
  import pnc_pkg::*;
#(
    parameter int TB_W       = TICK_W,
    parameter int LATENCY    = 16,
    parameter int SLOW_TIMER = N_CORE - 1,
    parameter int SLOW_CLEAR = 40
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic [  TB_W-1:0]           i_now_exp,
    input  logic                        i_now_valid,
    input  logic                        i_aon_reset,
    input  logic [N_CORE-1:0]           i_fire,
    output logic [N_CORE-1:0]           o_arm,
    output logic [N_CORE-1:0][TB_W-1:0] o_deadline
);

  // ===========================================================================
  // Results
  // ===========================================================================
  int              errors;
  int              fires;
  int              fire_all_events;
  int              fire_count      [N_CORE];
  logic [TB_W-1:0] fire_now        [N_CORE];

  // ===========================================================================
  // Register model
  // ===========================================================================
  // The register file clears an arm bit at the end of the fire cycle. One
  // timer clears later than a full sweep, to show that it still fires once.
  int              clear_wait      [N_CORE];

  initial begin
    o_arm      = '0;
    o_deadline = '0;
    for (int i = 0; i < N_CORE; i++) begin
      clear_wait[i] = 0;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      o_arm <= '0;
      for (int i = 0; i < N_CORE; i++) begin
        clear_wait[i] = 0;
      end
    end else begin
      for (int i = 0; i < N_CORE; i++) begin
        if (i_fire[i]) begin
          clear_wait[i] = (i == SLOW_TIMER) ? SLOW_CLEAR : 1;
        end
        if (clear_wait[i] > 0) begin
          clear_wait[i] = clear_wait[i] - 1;
          if (clear_wait[i] == 0) begin
            o_arm[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Arm timer i with a deadline; waits for the bit to be free
  task automatic arm(input int i, input logic [TB_W-1:0] deadline);
    @(posedge i_clk);
    while (o_arm[i] || clear_wait[i] > 0 || !i_rst_n) begin
      @(posedge i_clk);
    end
    o_arm[i]      <= 1'b1;
    o_deadline[i] <= deadline;
  endtask

  task automatic disarm(input int i);
    @(posedge i_clk);
    while (clear_wait[i] > 0) begin
      @(posedge i_clk);
    end
    o_arm[i] <= 1'b0;
  endtask

  task automatic set_deadline(input int i, input logic [TB_W-1:0] deadline);
    @(posedge i_clk);
    o_deadline[i] <= deadline;
  endtask

  function automatic logic reached(input logic [TB_W-1:0] now, input logic [TB_W-1:0] deadline);
    logic [TB_W-1:0] diff;
    diff = now - deadline;
    return !diff[TB_W-1];
  endfunction

  // ===========================================================================
  // Fire checker
  // ===========================================================================
  // due_run counts the cycles in a row in which a timer was due; a fire must
  // follow after 1 to LATENCY of them. A fire also needs an arming that has
  // not fired yet, except at the always-on reset, where every live timer
  // fires in the pulse cycle.
  int                due_run        [N_CORE];
  int                fires_in_arming[N_CORE];
  logic [N_CORE-1:0] live_prev;
  logic              live;

  initial begin
    errors          = 0;
    fires           = 0;
    fire_all_events = 0;
    live_prev       = '0;
    for (int i = 0; i < N_CORE; i++) begin
      due_run[i]         = 0;
      fires_in_arming[i] = 0;
      fire_count[i]      = 0;
      fire_now[i]        = '0;
    end
  end

  always @(negedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      live_prev = '0;
      for (int i = 0; i < N_CORE; i++) begin
        due_run[i]         = 0;
        fires_in_arming[i] = 0;
      end
    end else begin
      if (i_aon_reset) begin
        fire_all_events++;
        if (i_fire !== live_prev) begin
          errors++;
          $display("%t TIMER ERROR fire at always-on reset: expected %h seen %h", $time, live_prev,
                   i_fire);
        end
      end

      for (int i = 0; i < N_CORE; i++) begin
        if (o_arm[i] === 1'b0 && i_fire[i] === 1'b0) begin
          due_run[i]         = 0;
          fires_in_arming[i] = 0;
          live_prev[i]       = 1'b0;
          continue;
        end
        if (i_fire[i] === 1'b1) begin
          fires++;
          fire_count[i]++;
          fire_now[i] = i_now_exp;
          fires_in_arming[i]++;
          if (!i_aon_reset && (due_run[i] < 1 || due_run[i] > LATENCY)) begin
            errors++;
            $display("%t TIMER ERROR timer %0d fired after %0d due cycles (deadline %h now %h)",
                     $time, i, due_run[i], o_deadline[i], i_now_exp);
          end
          if (fires_in_arming[i] > 1) begin
            errors++;
            $display("%t TIMER ERROR timer %0d fired twice in one arming", $time, i);
          end
        end else if (i_fire[i] !== 1'b0) begin
          errors++;
          $display("%t TIMER ERROR timer %0d fire is %b", $time, i, i_fire[i]);
        end

        if (!o_arm[i]) begin
          fires_in_arming[i] = 0;
        end
        live = o_arm[i] && fires_in_arming[i] == 0;
        if (live && i_now_valid && reached(i_now_exp, o_deadline[i])) begin
          due_run[i]++;
        end else begin
          due_run[i] = 0;
        end
        if (due_run[i] > LATENCY) begin
          errors++;
          $display("%t TIMER ERROR timer %0d due for %0d cycles without a fire", $time, i,
                   due_run[i]);
          due_run[i] = 0;
        end
        live_prev[i] = live;
      end
    end
  end

endmodule
