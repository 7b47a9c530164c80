// =============================================================================
// pnc_power_est.sv : activity and leakage based power estimation
// =============================================================================

module pnc_power_est
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick,

    // Configuration
    input logic [       3:0]                            i_window_log2,
    input logic [N_KIND-1:0][N_CLASS-1:0][WEIGHT_W-1:0] i_act_weight,
    input logic                                         i_energy_clear,
    input logic [ DOM_W-1:0]                            i_energy_sel,
    input logic                                         i_energy_sel_wr,

    // Domains and rails
    input logic       [ N_DOM-1:0][N_CLASS-1:0] i_dom_activity,
    input seq_state_e [ N_DOM-1:0]              i_dom_state,
    input logic       [N_RAIL-1:0][  VID_W-1:0] i_rail_vid,
    input logic       [N_RAIL-1:0][ TEMP_W-1:0] i_rail_temp,
    input logic       [N_RAIL-1:0]              i_rail_temp_valid,

    // Retention
    /* verilator lint_off UNUSEDSIGNAL */  // domains 20 to 26 have no retention
    input logic [    N_DOM-1:0]             i_dom_ret,
    input logic [    N_DOM-1:0]             i_dom_down,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [N_BE_KIND-1:0][LEAK_W-1:0] i_ret_leak,

    // Leakage table read port
    output logic              o_leak_rd_en,
    output logic [       7:0] o_leak_rd_addr,
    input  logic [LEAK_W-1:0] i_leak_rd_data,

    // Shared datapath client
    output logic                o_dp_req,
    output dp_op_t              o_dp_op,
    input  logic                i_dp_gnt,
    input  logic                i_dp_res_valid,
    input  logic   [DP_R_W-1:0] i_dp_res,

    // Power and energy
    output logic [ POWER_W-1:0] o_pkg_power,
    output logic                o_pkg_power_valid,
    output logic [ENERGY_W-1:0] o_pkg_energy,
    output logic [ENERGY_W-1:0] o_energy_snap,
    output logic                o_energy_snap_valid
);

  localparam int N_PAIR = 2 * N_DOM;
  localparam int PAIR_W = $clog2(N_PAIR);
  localparam int ROW_W = 57;

  logic              rd_slot;
  logic              rd_en;
  logic              rd_bank;
  logic [PAIR_W-1:0] rd_pair;
  logic [ ROW_W-1:0] rd_data;
  logic              flip;
  logic              flip_bank;
  logic [       3:0] flip_k;
  logic [ N_RET-1:0] retained;

  // A domain leaks at its retention rate while it is retained and down
  assign retained = i_dom_ret[N_RET-1:0] & i_dom_down[N_RET-1:0];

  // ===========================================================================
  // Counters, drain and windows
  // ===========================================================================
  pnc_est_count u_count (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick        (i_tick),
      .i_window_log2 (i_window_log2),
      .i_dom_activity(i_dom_activity),
      .i_dom_state   (i_dom_state),
      .i_retained    (retained),
      .o_rd_slot     (rd_slot),
      .i_rd_en       (rd_en),
      .i_rd_bank     (rd_bank),
      .i_rd_pair     (rd_pair),
      .o_rd_data     (rd_data),
      .i_proc_done   (o_pkg_power_valid),
      .o_flip        (flip),
      .o_flip_bank   (flip_bank),
      .o_flip_k      (flip_k)
  );

  // ===========================================================================
  // Window energy and running counters
  // ===========================================================================
  pnc_est_energy u_energy (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flip             (flip),
      .i_flip_bank        (flip_bank),
      .i_flip_k           (flip_k),
      .i_rd_slot          (rd_slot),
      .o_rd_en            (rd_en),
      .o_rd_bank          (rd_bank),
      .o_rd_pair          (rd_pair),
      .i_rd_data          (rd_data),
      .i_act_weight       (i_act_weight),
      .i_rail_vid         (i_rail_vid),
      .i_rail_temp        (i_rail_temp),
      .i_rail_temp_valid  (i_rail_temp_valid),
      .o_leak_rd_en       (o_leak_rd_en),
      .o_leak_rd_addr     (o_leak_rd_addr),
      .i_leak_rd_data     (i_leak_rd_data),
      .i_ret_leak         (i_ret_leak),
      .o_dp_req           (o_dp_req),
      .o_dp_op            (o_dp_op),
      .i_dp_gnt           (i_dp_gnt),
      .i_dp_res_valid     (i_dp_res_valid),
      .i_dp_res           (i_dp_res),
      .i_energy_clear     (i_energy_clear),
      .i_energy_sel       (i_energy_sel),
      .i_energy_sel_wr    (i_energy_sel_wr),
      .o_pkg_power        (o_pkg_power),
      .o_pkg_power_valid  (o_pkg_power_valid),
      .o_pkg_energy       (o_pkg_energy),
      .o_energy_snap      (o_energy_snap),
      .o_energy_snap_valid(o_energy_snap_valid)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  a_power_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pkg_power_valid |=> !o_pkg_power_valid)
  else $error("package power strobe longer than one cycle");

  a_leak_with_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_leak_rd_en |-> rd_en)
  else $error("leakage read outside a row read");
`endif
`endif

endmodule
