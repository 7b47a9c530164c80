// =============================================================================
// pnc_seq_ret.sv : retention handshake and status of one sequencer
// =============================================================================

module pnc_seq_ret
  import pnc_pkg::*;
#(
    parameter bit EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick,

    // Sequencer step
    input seq_state_e                  i_state,
    input seq_state_e                  i_state_nxt,
    input logic                        i_req_nxt,
    input logic                        i_ret_nxt,
    input logic                        i_promo_nxt,
    input logic       [EVT_CODE_W-1:0] i_evt,

    // Promotion wait
    input logic             i_promo_load,
    input logic [DUR_W-1:0] i_promo_wait,

    // Retention acknowledge, synchronized
    input logic i_ret_ack,

    // Handshake state
    output logic o_req,
    output logic o_ret,
    output logic o_lost,
    output logic o_quiet,
    output logic o_promo_due,

    // Status
    output logic o_busy,
    output logic o_fail,
    output logic o_entry,
    output logic o_promo_start
);

  localparam int QUIET_W = 2;
  localparam logic [QUIET_W-1:0] QUIET_CYCLES = 2'd2;

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic               req_r;
  logic               held_r;
  logic               held_nxt;
  logic               ret_r;
  logic [QUIET_W-1:0] quiet_r;
  logic [QUIET_W-1:0] quiet_nxt;
  logic               busy_r;
  logic               busy_nxt;
  logic               fail_r;
  logic               fail_nxt;
  logic [  DUR_W-1:0] promo_wait_r;
  logic [  DUR_W-1:0] promo_wait_nxt;
  logic               entry_r;
  logic               promo_start_r;
  logic               settled;
  logic               fault_evt;

  // ===========================================================================
  // Handshake
  // ===========================================================================
  // The acknowledge is held once seen high with the request high, until the
  // request falls
  assign held_nxt = i_req_nxt && (held_r || (req_r && i_ret_ack));

  // Consecutive cycles with the request and the acknowledge low, saturating
  always_comb begin
    if (req_r || i_ret_ack) begin
      quiet_nxt = '0;
    end else if (quiet_r == QUIET_CYCLES) begin
      quiet_nxt = quiet_r;
    end else begin
      quiet_nxt = quiet_r + QUIET_W'(1);
    end
  end

  // ===========================================================================
  // Busy and fail
  // ===========================================================================
  assign settled = (i_state_nxt == SEQ_RUN) || (i_state_nxt == SEQ_OFF);

  always_comb begin
    case (i_evt)
      EVT_TO_QUIESCE, EVT_TO_FLUSH, EVT_TO_SAVE, EVT_TO_SWITCH, EVT_TO_RESTORE, EVT_TO_READY,
      EVT_FLUSH_ERR, EVT_TO_RETAIN, EVT_TO_RRESTORE, EVT_RET_LOST:
      fault_evt = 1'b1;
      default: fault_evt = 1'b0;
    endcase
  end

  assign busy_nxt = (i_state_nxt == SEQ_N_RETAIN) || (busy_r && !settled);
  assign fail_nxt = !settled && (fail_r || (busy_r && fault_evt));

  // ===========================================================================
  // Promotion wait, counted in RET
  // ===========================================================================
  always_comb begin
    promo_wait_nxt = promo_wait_r;
    if (i_promo_load) begin
      promo_wait_nxt = i_promo_wait;
    end else if (i_state == SEQ_RET && i_tick && promo_wait_r != '0 && promo_wait_r != WAIT_INF) begin
      promo_wait_nxt = promo_wait_r - DUR_W'(1);
    end
  end

  // ===========================================================================
  // Flops
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r         <= 1'b0;
      held_r        <= 1'b0;
      ret_r         <= 1'b0;
      quiet_r       <= '0;
      busy_r        <= 1'b0;
      fail_r        <= 1'b0;
      promo_wait_r  <= '0;
      entry_r       <= 1'b0;
      promo_start_r <= 1'b0;
    end else begin
      req_r <= EN && i_req_nxt;
      held_r <= EN && held_nxt;
      ret_r <= EN && i_ret_nxt;
      quiet_r <= EN ? quiet_nxt : '0;
      busy_r <= EN && busy_nxt;
      fail_r <= EN && fail_nxt;
      promo_wait_r <= EN ? promo_wait_nxt : '0;
      entry_r       <= EN && (i_state == SEQ_N_SWOFF) && ret_r
                       && (i_state_nxt == SEQ_RET || i_state_nxt == SEQ_X_SEG);
      promo_start_r <= EN && (i_state == SEQ_RET) && (i_state_nxt == SEQ_X_SEG) && i_promo_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_req         = req_r;
  assign o_ret         = ret_r;
  assign o_lost        = req_r && held_r && !i_ret_ack;
  assign o_quiet       = !req_r && !i_ret_ack && (quiet_r == QUIET_CYCLES);
  assign o_promo_due   = promo_wait_r == '0;
  assign o_busy        = busy_r;
  assign o_fail        = fail_r;
  assign o_entry       = entry_r;
  assign o_promo_start = promo_start_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // The request rises only with the acknowledge low, and the acknowledge is
  // held only while the request is high
  a_req_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(req_r) |-> !$past(i_ret_ack));

  a_held_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> req_r);

  a_fail_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fail_r |-> busy_r);

  a_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !EN |-> !req_r && !ret_r && !busy_r && !entry_r && !promo_start_r);
`endif
`endif

endmodule
