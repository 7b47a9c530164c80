// =============================================================================
// pnc_pll_bfm.sv : PLL model with update handshake and lock time
// =============================================================================

module pnc_pll_bfm
  import pnc_pkg::*;
  import pnc_bfm_pkg::*;
#(
    parameter int ID = 0
) (
    input logic i_clk,
    input logic i_por_n,

    // PLL port group
    input  logic              i_en,
    input  logic              i_update,
    input  logic [FREQ_W-1:0] i_freq,
    output logic              o_lock,

    // Testbench controls
    input logic [15:0] i_lock_cycles,
    input logic        i_stuck,
    input logic        i_withhold,
    input logic        i_rand_en,
    input logic [31:0] i_seed,

    // Status and response records
    output logic [FREQ_W-1:0] o_freq_out,
    output logic [      15:0] o_relocks,
    output logic              o_busy,
    output logic              o_withheld,
    output logic [      15:0] o_resp_last
);

  // ===========================================================================
  // Lock sequencing
  // ===========================================================================
  // Enabling starts a lock. An update seen while locked drops lock two
  // cycles later as its acknowledge, takes the new word and relocks after
  // the lock time; an update raised while locking is served at the next
  // lock. A disabled PLL is never locked. With random delays each lock
  // takes a time drawn from half of i_lock_cycles to all of it.
  // An enable or update taken while i_withhold is high never locks while
  // i_withhold stays high; o_withheld is high from the cycle after it is
  // taken until the cycle after i_withhold falls, and the lock then takes
  // the full lock time. Disabling the PLL ends the withheld lock.
  typedef enum logic [1:0] {
    P_OFF     = 2'd0,
    P_LOCKING = 2'd1,
    P_LOCKED  = 2'd2,
    P_DROP    = 2'd3
  } pll_state_e;

  pll_state_e              state_r;
  logic       [      15:0] cnt_r;
  logic                    served_r;
  logic                    relock_r;
  logic       [FREQ_W-1:0] freq_r;
  logic       [      15:0] relocks_r;
  logic       [      31:0] rng_r;
  logic       [      15:0] lock_r;
  logic       [      15:0] span_r;
  logic       [      15:0] lock_cycles;
  logic                    withheld_r;
  logic                    lock_run;

  assign lock_cycles = i_rand_en ? lock_r : i_lock_cycles;
  assign lock_run    = !i_stuck && !withheld_r;
  assign o_withheld  = withheld_r;

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      rng_r  <= rng_seed(i_seed, 3, ID);
      lock_r <= '0;
    end else begin
      rng_r <= rng_next(rng_r);
      if (state_r != P_LOCKING)
        lock_r <= rng_pick(rng_r, int'(i_lock_cycles) / 2, int'(i_lock_cycles));
    end
  end

  // Busy from an enable or an update until lock, response time recorded
  assign o_busy = i_en && ((state_r != P_LOCKED) || (i_update && !served_r));

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      span_r      <= '0;
      o_resp_last <= '0;
    end else if (o_busy) begin
      span_r <= span_r + 1'b1;
      if (state_r == P_LOCKING && lock_run && cnt_r + 1 >= lock_cycles)
        o_resp_last <= span_r + 1'b1;
    end else begin
      span_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      state_r    <= P_OFF;
      cnt_r      <= '0;
      served_r   <= 1'b0;
      relock_r   <= 1'b0;
      freq_r     <= '0;
      relocks_r  <= '0;
      o_lock     <= 1'b0;
      withheld_r <= 1'b0;
    end else begin
      if (!i_update) served_r <= 1'b0;
      if (!i_withhold) withheld_r <= 1'b0;
      if (!i_en) begin
        state_r    <= P_OFF;
        o_lock     <= 1'b0;
        cnt_r      <= '0;
        relock_r   <= 1'b0;
        withheld_r <= 1'b0;
      end else begin
        case (state_r)
          P_OFF: begin
            freq_r     <= i_freq;
            cnt_r      <= '0;
            state_r    <= P_LOCKING;
            withheld_r <= i_withhold;
          end
          P_LOCKING: begin
            if (lock_run && cnt_r + 1 >= lock_cycles) begin
              o_lock <= 1'b1;
              served_r <= relock_r && i_update;
              relock_r <= 1'b0;
              cnt_r <= '0;
              state_r <= P_LOCKED;
            end else if (lock_run) begin
              cnt_r <= cnt_r + 1'b1;
            end
          end
          P_LOCKED: begin
            if (i_update && !served_r) begin
              cnt_r      <= '0;
              state_r    <= P_DROP;
              withheld_r <= i_withhold;
            end
          end
          default: begin
            if (cnt_r >= 16'd1) begin
              o_lock    <= 1'b0;
              freq_r    <= i_freq;
              cnt_r     <= '0;
              relocks_r <= relocks_r + 1'b1;
              relock_r  <= 1'b1;
              state_r   <= P_LOCKING;
            end else begin
              cnt_r <= cnt_r + 1'b1;
            end
          end
        endcase
      end
    end
  end

  assign o_freq_out = freq_r;
  assign o_relocks  = relocks_r;

endmodule
