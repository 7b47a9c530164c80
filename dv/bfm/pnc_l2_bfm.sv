// =============================================================================
// pnc_l2_bfm.sv : cluster L2 model with dirty count and flush
// =============================================================================

module pnc_l2_bfm
  import pnc_pkg::*;
  import pnc_bfm_pkg::*;
#(
    parameter int ID = 0
) (
    input logic i_clk,
    input logic i_cold_rst_n,

    // Domain controls
    input logic i_clk_en,
    input logic i_rst_n,
    input logic i_iso,
    input logic i_pwr_good,
    input logic i_ret_hold,

    // L2 port group
    output logic [DIRTY_W-1:0] o_dirty_gray,
    input  logic               i_flush_req,
    input  logic               i_flush_abort,
    output logic               o_flush_done,

    // Testbench controls: D lines every M cycles, flush L lines every N cycles
    input logic               i_dirty_en,
    input logic [       15:0] i_dirty_lines,
    input logic [       15:0] i_dirty_cycles,
    input logic [DIRTY_W-1:0] i_dirty_max,
    input logic [       15:0] i_flush_lines,
    input logic [       15:0] i_flush_cycles,
    input logic               i_rand_en,
    input logic [       31:0] i_seed,

    // Done held high after the next flush, or at once; a hold-after flush
    // with i_done_after set raises done that many cycles after the request.
    // An early done rises at once and falls with the first request after it.
    input done_mode_e        i_done_mode,
    input logic       [15:0] i_done_after,

    // Status
    output logic [DIRTY_W-1:0] o_dirty,
    output logic [       31:0] o_flushed,
    output logic               o_aborted,
    output logic               o_busy
);

  // ===========================================================================
  // Conditions
  // ===========================================================================
  logic               running;
  logic               flushing;
  logic [DIRTY_W-1:0] count_r;
  logic [DIRTY_W-1:0] count_nxt;
  logic [       16:0] dacc_r;
  logic [       16:0] facc_r;
  logic               dstep;
  logic               fstep;
  logic               done_r;
  logic [       31:0] flushed_r;
  logic [       31:0] rng_r;
  logic [       15:0] fcyc_r;
  logic [       15:0] fcyc;
  logic [       15:0] req_cycles_r;
  logic               done_early;
  logic               done_keep;
  logic               early_seen_r;

  // With random delays each flush runs at a bandwidth drawn at rest, from
  // the setting down to half of it.
  assign fcyc = i_rand_en ? fcyc_r : i_flush_cycles;

  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      rng_r  <= rng_seed(i_seed, 4, ID);
      fcyc_r <= '0;
    end else begin
      rng_r <= rng_next(rng_r);
      if (!i_flush_req) fcyc_r <= rng_pick(rng_r, int'(i_flush_cycles), 2 * int'(i_flush_cycles));
    end
  end

  assign running = i_clk_en && i_rst_n && !i_iso && i_pwr_good;
  assign flushing = i_flush_req && !done_r && i_clk_en && i_rst_n && i_pwr_good;

  // ===========================================================================
  // Rate accumulators
  // ===========================================================================
  // Both rates add their line count each cycle and step one line when the
  // sum passes the cycle count, so the count moves by at most one per cycle.
  assign dstep = running && i_dirty_en && !i_flush_req && (i_dirty_cycles != 0)
               && (dacc_r + i_dirty_lines >= {1'b0, i_dirty_cycles})
               && (count_r < i_dirty_max);
  assign fstep = flushing && (fcyc != 0) && (count_r != 0)
               && (facc_r + i_flush_lines >= {1'b0, fcyc});

  always_comb begin
    count_nxt = count_r;
    if (fstep) count_nxt = count_r - 1'b1;
    else if (dstep) count_nxt = count_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n || !i_pwr_good) begin
      dacc_r <= '0;
      facc_r <= '0;
    end else begin
      if (running && i_dirty_en && !i_flush_req && i_dirty_cycles != 0) begin
        if (dstep) dacc_r <= dacc_r + i_dirty_lines - i_dirty_cycles;
        else if (dacc_r + i_dirty_lines < {1'b0, i_dirty_cycles}) dacc_r <= dacc_r + i_dirty_lines;
      end
      if (flushing && fcyc != 0) begin
        if (fstep) facc_r <= facc_r + i_flush_lines - fcyc;
        else if (count_r != 0) facc_r <= facc_r + i_flush_lines;
        else facc_r <= '0;
      end else if (!i_flush_req) begin
        facc_r <= '0;
      end
    end
  end

  // ===========================================================================
  // Dirty count
  // ===========================================================================
  // An unpowered L2 holds no lines unless its arrays are in retention, which
  // keeps them through the switch-off; the checkers flag a switch-off that
  // drops any. The count port reads 0 while the L2 is unpowered.
  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      count_r      <= '0;
      o_dirty_gray <= '0;
    end else if (!i_pwr_good) begin
      if (!i_ret_hold) count_r <= '0;
      o_dirty_gray <= '0;
    end else begin
      count_r      <= count_nxt;
      o_dirty_gray <= count_nxt ^ (count_nxt >> 1);
    end
  end

  // ===========================================================================
  // Flush handshake
  // ===========================================================================
  // An abort stops at the next line boundary: a line in progress completes,
  // and done rises the cycle after it.
  // A held done ignores the request and stays high until the mode returns
  // to normal, so the PMU sees an L2 that never ends its handshake. An early
  // done is already high when the request rises and then ends that
  // handshake as the protocol asks, falling with the request.
  assign done_early = (i_done_mode == DONE_HOLD_AFTER) && (i_done_after != 0)
                    && (req_cycles_r >= i_done_after - 16'd1);
  assign done_keep = (i_done_mode == DONE_HOLD_AFTER) && done_r;

  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      req_cycles_r <= '0;
    end else if (!i_flush_req) begin
      req_cycles_r <= '0;
    end else if (i_clk_en && i_pwr_good && req_cycles_r != '1) begin
      req_cycles_r <= req_cycles_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      early_seen_r <= 1'b0;
    end else if (i_done_mode != DONE_EARLY) begin
      early_seen_r <= 1'b0;
    end else if (i_flush_req) begin
      early_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      done_r    <= 1'b0;
      flushed_r <= '0;
      o_aborted <= 1'b0;
    end else begin
      if (fstep) flushed_r <= flushed_r + 1;
      if (i_done_mode == DONE_HOLD_NOW) begin
        done_r <= 1'b1;
      end else if (i_done_mode == DONE_EARLY && !early_seen_r) begin
        done_r <= 1'b1;
      end else if (i_done_mode == DONE_EARLY && i_flush_req) begin
        done_r <= 1'b1;
      end else if (!i_flush_req) begin
        if (!done_keep) done_r <= 1'b0;
      end else if (!done_r && i_clk_en && i_pwr_good) begin
        if (count_r == 0 || done_early || (i_flush_abort && (facc_r == 0 || fstep))) begin
          done_r    <= 1'b1;
          o_aborted <= i_flush_abort && count_nxt != 0;
        end
      end
    end
  end

  assign o_flush_done = done_r;
  assign o_busy       = i_flush_req && !done_r;
  assign o_dirty      = count_r;
  assign o_flushed    = flushed_r;

endmodule
