// =============================================================================
// pnc_seq_timer.sv : handshake timeout counter of one sequencer
// =============================================================================

module pnc_seq_timer
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Firmware limits
    input logic [TIMEOUT_W-1:0] i_to_quiesce,
    input logic [TIMEOUT_W-1:0] i_to_save,
    input logic [TIMEOUT_W-1:0] i_to_restore,
    input logic [TIMEOUT_W-1:0] i_to_switch,
    input logic [TIMEOUT_W-1:0] i_to_ready,
    input logic [TIMEOUT_W-1:0] i_to_retain,
    input logic [TIMEOUT_W-1:0] i_to_rrestore,

    // Sequencer step
    input  seq_state_e i_state,
    input  logic       i_restart,
    output logic       o_expired
);

  localparam int CYCLE_W = 4;

  // ===========================================================================
  // Limit of the current step
  // ===========================================================================
  logic [TIMEOUT_W-1:0] limit;

  always_comb begin
    case (i_state)
      SEQ_N_QUIESCE, SEQ_A_UNWIND, SEQ_X_QUIESCE: limit = i_to_quiesce;
      SEQ_N_SAVE:                                 limit = i_to_save;
      SEQ_N_SWOFF, SEQ_X_SEG:                     limit = i_to_switch;
      SEQ_X_CLK:                                  limit = i_to_ready;
      SEQ_X_RESTORE:                              limit = i_to_restore;
      SEQ_N_RETAIN:                               limit = i_to_retain;
      SEQ_X_RRESTORE:                             limit = i_to_rrestore;
      default:                                    limit = '0;
    endcase
  end

  // ===========================================================================
  // Prescaler and count
  // ===========================================================================
  logic [  CYCLE_W-1:0] cycle_r;
  logic [TIMEOUT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
      count_r <= '0;
    end else if (i_restart) begin
      cycle_r <= '0;
      count_r <= '0;
    end else begin
      cycle_r <= cycle_r + CYCLE_W'(1);
      if ((&cycle_r) && !(&count_r)) begin
        count_r <= count_r + TIMEOUT_W'(1);
      end
    end
  end

  assign o_expired = (limit != '0) && (count_r >= limit);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // The count saturates, and a step without a limit never expires
  a_count_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (&count_r) && !i_restart |=> &count_r);

  a_no_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) limit == '0 |-> !o_expired);
`endif
`endif

endmodule
