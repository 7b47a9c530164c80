// =============================================================================
// pnc_seq_event.sv : ranked pending event of one sequencer
// =============================================================================

module pnc_seq_event
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // New event of the cycle, EVT_NONE for none
    input logic [EVT_CODE_W-1:0] i_code,

    // Pending event to the log
    output logic                  o_valid,
    output logic [EVT_CODE_W-1:0] o_code,
    input  logic                  i_ack
);

  // A lost retention ranks above timeouts, which rank above an abort, which
  // ranks above status events
  function automatic logic [1:0] rank_of(input logic [EVT_CODE_W-1:0] code);
    // An arm that returns never reads as hit in Verilator 5.052
    // verilator coverage_off
    if (code == EVT_RET_LOST) return 2'd3;
    if ((code >= EVT_TO_QUIESCE && code <= EVT_TO_PLL) || code == EVT_FLUSH_ERR
        || code == EVT_TO_RETAIN || code == EVT_TO_RRESTORE)
      return 2'd2;
    if (code == EVT_ABORT) return 2'd1;
    // verilator coverage_on
    return 2'd0;
  endfunction

  // ===========================================================================
  // Event register
  // ===========================================================================
  logic                  valid_r;
  logic [EVT_CODE_W-1:0] code_r;
  logic                  take;

  assign take = (i_code != EVT_NONE) && (!valid_r || i_ack || (rank_of(i_code) >= rank_of(code_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      code_r  <= EVT_NONE;
    end else if (take) begin
      valid_r <= 1'b1;
      code_r  <= i_code;
    end else if (i_ack) begin
      valid_r <= 1'b0;
    end
  end

  assign o_valid = valid_r;
  assign o_code  = code_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // A pending event stays until acknowledged, and only an event of equal or
  // higher rank replaces it
  a_pending_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r && !i_ack |=> valid_r);

  a_rank_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r && !i_ack && (i_code == EVT_NONE || rank_of(
      i_code
  ) < rank_of(
      code_r
  )) |=> $stable(
      code_r
  ));
`endif
`endif

endmodule
