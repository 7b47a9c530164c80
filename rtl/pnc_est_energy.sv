// =============================================================================
// pnc_est_energy.sv : window energy, running counters and package power
// =============================================================================

module pnc_est_energy
  import pnc_pkg::*;
#(
    localparam int N_PAIR   = 2 * N_DOM,
    localparam int PAIR_W   = $clog2(N_PAIR),
    localparam int COUNT_W  = 22,
    localparam int LTICK_W  = 13,
    localparam int ROW_W    = 2 * COUNT_W + LTICK_W,
    localparam int WINDOW_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Window flip from the counters
    input logic                i_flip,
    input logic                i_flip_bank,
    input logic [WINDOW_W-1:0] i_flip_k,

    // Count rows
    input  logic              i_rd_slot,
    output logic              o_rd_en,
    output logic              o_rd_bank,
    output logic [PAIR_W-1:0] o_rd_pair,
    input  logic [ ROW_W-1:0] i_rd_data,

    // Coefficients and leakage buckets
    input  logic [   N_KIND-1:0][N_CLASS-1:0][WEIGHT_W-1:0] i_act_weight,
    input  logic [   N_RAIL-1:0][  VID_W-1:0]               i_rail_vid,
    input  logic [   N_RAIL-1:0][ TEMP_W-1:0]               i_rail_temp,
    input  logic [   N_RAIL-1:0]                            i_rail_temp_valid,
    output logic                                            o_leak_rd_en,
    output logic [          7:0]                            o_leak_rd_addr,
    input  logic [   LEAK_W-1:0]                            i_leak_rd_data,
    input  logic [N_BE_KIND-1:0][ LEAK_W-1:0]               i_ret_leak,

    // Shared datapath client
    output logic                o_dp_req,
    output dp_op_t              o_dp_op,
    input  logic                i_dp_gnt,
    input  logic                i_dp_res_valid,
    input  logic   [DP_R_W-1:0] i_dp_res,

    // Running energy
    input  logic                i_energy_clear,
    input  logic [   DOM_W-1:0] i_energy_sel,
    input  logic                i_energy_sel_wr,
    output logic [ POWER_W-1:0] o_pkg_power,
    output logic                o_pkg_power_valid,
    output logic [ENERGY_W-1:0] o_pkg_energy,
    output logic [ENERGY_W-1:0] o_energy_snap,
    output logic                o_energy_snap_valid
);

  localparam int BUCKET_W = 3;
  localparam int E_W = 33;
  localparam int P_W = 38;
  localparam int HALF_W = ENERGY_W / 2;
  localparam int OP_W = 2;
  localparam logic [DP_SHIFT_W-1:0] SHIFT_WEIGHT = DP_SHIFT_W'(4);
  localparam logic [DP_SHIFT_W-1:0] SHIFT_LEAK = DP_SHIFT_W'(0);

  // ===========================================================================
  // Domain table
  // ===========================================================================
  function automatic logic [KIND_W-1:0] kind_of(input logic [DOM_W-1:0] d);
    // An arm that returns never reads as hit in Verilator 5.052
    // verilator coverage_off
    if (d < DOM_W'(DOM_L2_0)) return KIND_CORE;
    if (d < DOM_W'(DOM_LLC)) return KIND_L2;
    if (d <= DOM_W'(DOM_FABRIC)) return KIND_UNCORE;
    // verilator coverage_on
    return KIND_DEVICE;
  endfunction

  function automatic logic [RAIL_W-1:0] rail_of(input logic [DOM_W-1:0] d);
    // An arm that returns never reads as hit in Verilator 5.052
    // verilator coverage_off
    if (d < DOM_W'(DOM_L2_0)) return RAIL_W'(RAIL_CL0) + RAIL_W'(d[3:2]);
    if (d < DOM_W'(DOM_LLC)) return RAIL_W'(RAIL_CL0) + RAIL_W'(d[1:0]);
    if ((d >= DOM_W'(DOM_GPU)) && (d <= DOM_W'(DOM_GPU_S1))) return RAIL_W'(RAIL_GFX);
    // verilator coverage_on
    return RAIL_W'(RAIL_SOC);
  endfunction

  // ===========================================================================
  // Window under processing
  // ===========================================================================
  logic                              active_r;
  logic                              bank_r;
  logic [WINDOW_W-1:0]               k_r;
  logic [  N_RAIL-1:0][BUCKET_W-1:0] vid_bucket_r;
  logic [  N_RAIL-1:0][BUCKET_W-1:0] temp_bucket_r;
  logic                              power_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      bank_r   <= 1'b0;
      k_r      <= '0;
    end else begin
      if (i_flip) begin
        active_r <= 1'b1;
        bank_r   <= i_flip_bank;
        k_r      <= i_flip_k;
      end else if (power_done) begin
        active_r <= 1'b0;
      end
    end
  end

  // Leakage buckets of the rails, an invalid temperature taking the top bucket
  for (genvar r = 0; r < N_RAIL; r++) begin : g_bucket
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        vid_bucket_r[r]  <= '0;
        temp_bucket_r[r] <= '0;
      end else if (i_flip) begin
        vid_bucket_r[r]  <= i_rail_vid[r][VID_W-1-:BUCKET_W];
        temp_bucket_r[r] <= i_rail_temp_valid[r] ? i_rail_temp[r][TEMP_W-1-:BUCKET_W] : '1;
      end
    end
  end

  // ===========================================================================
  // Row reads
  // ===========================================================================
  // Each domain reads its second row (classes 2 and 3) first, so that with
  // free grants the last operation of either row is granted in an odd cycle,
  // when the next read can go out. The read goes out before that grant is
  // known, which keeps the grant off the RAM and leakage read paths. A row
  // that returns while the operation still waits is parked until the grant.
  logic [ DOM_W-1:0] rd_dom_r;
  logic              rd_half_r;
  logic              reads_done_r;
  logic              cap_r;
  logic              cap_take;
  logic [ ROW_W-1:0] buf_r;
  logic              buf_half_r;
  logic [ DOM_W-1:0] buf_dom_r;
  logic [LEAK_W-1:0] leak_r;
  logic [  OP_W-1:0] op_idx_r;
  logic [  OP_W-1:0] ops_left_r;
  logic              rd_go;
  logic [RAIL_W-1:0] rd_rail;
  logic              rd_ret;
  logic [       1:0] extra_r;
  logic              park_r;
  logic [ ROW_W-1:0] park_row_r;
  logic [LEAK_W-1:0] park_leak_r;
  logic [ ROW_W-1:0] row_data;
  logic [LEAK_W-1:0] row_leak;

  assign rd_go = active_r && !reads_done_r && i_rd_slot && !cap_r && !park_r &&
      (ops_left_r <= OP_W'(1));
  assign cap_take = (cap_r || park_r) && (ops_left_r == '0);
  assign row_data = park_r ? park_row_r : i_rd_data;
  assign row_leak = park_r ? park_leak_r : i_leak_rd_data;
  assign rd_rail = rail_of(rd_dom_r);

  // The second row of a core or L2 holds its retained ticks in the field
  // that holds the leaking ticks in the first row. A nonzero count adds a
  // third operation to the row, so with retention unused every domain keeps
  // its five operations and the release timing.
  assign rd_ret = rd_half_r && (rd_dom_r < DOM_W'(N_RET)) && (row_data[ROW_W-1-:LTICK_W] != '0);

  assign o_rd_en = rd_go;
  assign o_rd_bank = bank_r;
  assign o_rd_pair = PAIR_W'({rd_dom_r, rd_half_r});
  assign o_leak_rd_en = rd_go && !rd_half_r;
  assign o_leak_rd_addr = {kind_of(rd_dom_r), vid_bucket_r[rd_rail], temp_bucket_r[rd_rail]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_r <= 1'b0;
    end else if (cap_r && !cap_take) begin
      park_r <= 1'b1;
    end else if (cap_take) begin
      park_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap_r && !cap_take) begin
      park_row_r  <= i_rd_data;
      park_leak_r <= i_leak_rd_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_dom_r     <= '0;
      rd_half_r    <= 1'b1;
      reads_done_r <= 1'b0;
      cap_r        <= 1'b0;
    end else begin
      cap_r <= rd_go;
      if (i_flip) begin
        rd_dom_r     <= '0;
        rd_half_r    <= 1'b1;
        reads_done_r <= 1'b0;
      end else if (cap_take) begin
        rd_half_r <= !rd_half_r;
        if (!rd_half_r) begin
          rd_dom_r     <= rd_dom_r + DOM_W'(1);
          reads_done_r <= rd_dom_r == DOM_W'(N_DOM - 1);
        end
      end
    end
  end

  // ===========================================================================
  // Operation issue
  // ===========================================================================
  localparam int CLASS_W = $clog2(N_CLASS);

  logic [                COUNT_W-1:0] op_count;
  logic [                CLASS_W-1:0] op_class;
  logic                               op_leak;
  logic [               WEIGHT_W-1:0] op_weight;
  logic [               WEIGHT_W-1:0] weight_live;
  logic [               WEIGHT_W-1:0] weight_r;
  logic                               op_held_r;
  logic [N_KIND*N_CLASS*WEIGHT_W-1:0] weight_flat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_r      <= '0;
      buf_half_r <= 1'b0;
      buf_dom_r  <= '0;
      leak_r     <= '0;
      op_idx_r   <= '0;
      ops_left_r <= '0;
    end else if (cap_take) begin
      buf_r      <= row_data;
      buf_half_r <= rd_half_r;
      buf_dom_r  <= rd_dom_r;
      op_idx_r   <= '0;
      ops_left_r <= (rd_half_r && !rd_ret) ? OP_W'(2) : OP_W'(3);
      if (!rd_half_r) begin
        leak_r <= row_leak;
      end else if (rd_dom_r < DOM_W'(N_RET)) begin
        leak_r <= i_ret_leak[kind_of(rd_dom_r)==KIND_L2];
      end
    end else if (o_dp_req && i_dp_gnt) begin
      op_idx_r   <= op_idx_r + OP_W'(1);
      ops_left_r <= ops_left_r - OP_W'(1);
    end
  end

  assign op_leak = op_idx_r == OP_W'(2);
  assign op_class = {buf_half_r, op_idx_r[0]};
  assign weight_flat = i_act_weight;
  assign weight_live = weight_flat[{kind_of(buf_dom_r), op_class}*WEIGHT_W+:WEIGHT_W];

  // The weight is registered in the first cycle of a request and drives the
  // operation until its grant, so a weight write cannot change a waiting
  // operation
  assign op_weight = op_held_r ? weight_r : weight_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_held_r <= 1'b0;
      weight_r  <= '0;
    end else begin
      op_held_r <= o_dp_req && !i_dp_gnt;
      if (!op_held_r) begin
        weight_r <= weight_live;
      end
    end
  end

  always_comb begin
    unique case (op_idx_r)
      OP_W'(0): op_count = buf_r[0+:COUNT_W];
      OP_W'(1): op_count = buf_r[COUNT_W+:COUNT_W];
      default:  op_count = COUNT_W'(buf_r[ROW_W-1-:LTICK_W]);
    endcase
  end

  assign o_dp_req      = ops_left_r != '0;
  assign o_dp_op.a     = DP_A_W'(op_count);
  assign o_dp_op.b     = op_leak ? DP_B_W'(leak_r) : DP_B_W'(op_weight);
  assign o_dp_op.shift = op_leak ? SHIFT_LEAK : SHIFT_WEIGHT;
  assign o_dp_op.c     = '0;

  // ===========================================================================
  // Result sums
  // ===========================================================================
  localparam int RES_W = 3;

  logic [  E_W-1:0] acc_r;
  logic [RES_W-1:0] res_idx_r;
  logic [DOM_W-1:0] res_dom_r;
  logic             upd0;
  logic [  E_W-1:0] upd0_energy;

  // A domain with retained ticks returns a sixth result. The flag is kept
  // per domain parity, because the issue side runs at most one domain ahead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      extra_r <= '0;
    end else if (cap_take && rd_half_r) begin
      extra_r[rd_dom_r[0]] <= rd_ret;
    end
  end

  assign upd0 = i_dp_res_valid && (res_idx_r == RES_W'(4) + RES_W'(extra_r[res_dom_r[0]]));
  assign upd0_energy = acc_r + E_W'(i_dp_res);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r     <= '0;
      res_idx_r <= '0;
      res_dom_r <= '0;
    end else if (i_flip) begin
      acc_r     <= '0;
      res_idx_r <= '0;
      res_dom_r <= '0;
    end else if (i_dp_res_valid) begin
      if (upd0) begin
        acc_r     <= '0;
        res_idx_r <= '0;
        res_dom_r <= res_dom_r + DOM_W'(1);
      end else begin
        acc_r     <= upd0_energy;
        res_idx_r <= res_idx_r + RES_W'(1);
      end
    end
  end

  // ===========================================================================
  // Running energy update
  // ===========================================================================
  // Stage 0 reads the domain counter, stage 1 adds the low half, stage 2 adds
  // the high half with the carry and writes both halves together. A clear in
  // any stage drops the update.
  logic [ N_DOM-1:0] cleared_r;
  logic              u1_r;
  logic              u1_keep_r;
  logic              u1_last_r;
  logic              u1_zero_r;
  logic [ DOM_W-1:0] u1_dom_r;
  logic [   E_W-1:0] u1_energy_r;
  logic              u2_keep_r;
  logic              u2_last_r;
  logic [ DOM_W-1:0] u2_dom_r;
  logic [HALF_W-1:0] u2_lo_r;
  logic              u2_carry_r;
  logic [HALF_W-1:0] u2_hi_old_r;
  logic              u2_energy_hi_r;
  logic [HALF_W-1:0] u2_pkg_lo_r;
  logic              u2_pkg_carry_r;
  logic [HALF_W-1:0] pkg_lo_r;
  logic [HALF_W-1:0] pkg_hi_r;
  logic [   P_W-1:0] psum_r;
  logic [HALF_W-1:0] ram_lo;
  logic [HALF_W-1:0] ram_hi;
  logic [HALF_W-1:0] lo_old;
  logic [HALF_W-1:0] hi_old;
  logic [  HALF_W:0] lo_sum;
  logic [  HALF_W:0] pkg_lo_sum;
  logic [HALF_W-1:0] hi_sum;
  logic              u2_commit;

  assign lo_old     = u1_zero_r ? '0 : ram_lo;
  assign hi_old     = u1_zero_r ? '0 : ram_hi;
  assign lo_sum     = {1'b0, lo_old} + {1'b0, u1_energy_r[HALF_W-1:0]};
  assign pkg_lo_sum = {1'b0, pkg_lo_r} + {1'b0, u1_energy_r[HALF_W-1:0]};
  assign hi_sum     = u2_hi_old_r + HALF_W'(u2_energy_hi_r) + HALF_W'(u2_carry_r);
  assign u2_commit  = u2_keep_r && !i_energy_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u1_r           <= 1'b0;
      u1_keep_r      <= 1'b0;
      u1_last_r      <= 1'b0;
      u1_zero_r      <= 1'b0;
      u1_dom_r       <= '0;
      u1_energy_r    <= '0;
      u2_keep_r      <= 1'b0;
      u2_last_r      <= 1'b0;
      u2_dom_r       <= '0;
      u2_lo_r        <= '0;
      u2_carry_r     <= 1'b0;
      u2_hi_old_r    <= '0;
      u2_energy_hi_r <= 1'b0;
      u2_pkg_lo_r    <= '0;
      u2_pkg_carry_r <= 1'b0;
    end else begin
      // Stage 0 to 1
      u1_r      <= upd0;
      u1_keep_r <= upd0 && !i_energy_clear;
      if (upd0) begin
        u1_last_r   <= res_dom_r == DOM_W'(N_DOM - 1);
        u1_zero_r   <= cleared_r[res_dom_r];
        u1_dom_r    <= res_dom_r;
        u1_energy_r <= upd0_energy;
      end

      // Stage 1 to 2
      u2_keep_r <= u1_keep_r && !i_energy_clear;
      u2_last_r <= u1_r && u1_last_r;
      if (u1_r) begin
        u2_dom_r       <= u1_dom_r;
        u2_lo_r        <= lo_sum[HALF_W-1:0];
        u2_carry_r     <= lo_sum[HALF_W];
        u2_hi_old_r    <= hi_old;
        u2_energy_hi_r <= u1_energy_r[E_W-1];
        u2_pkg_lo_r    <= pkg_lo_sum[HALF_W-1:0];
        u2_pkg_carry_r <= pkg_lo_sum[HALF_W];
      end
    end
  end

  // Cleared flags and package counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cleared_r <= '1;
      pkg_lo_r  <= '0;
      pkg_hi_r  <= '0;
    end else if (i_energy_clear) begin
      cleared_r <= '1;
      pkg_lo_r  <= '0;
      pkg_hi_r  <= '0;
    end else if (u2_commit) begin
      cleared_r[u2_dom_r] <= 1'b0;
      pkg_lo_r            <= u2_pkg_lo_r;
      pkg_hi_r            <= pkg_hi_r + HALF_W'(u2_energy_hi_r) + HALF_W'(u2_pkg_carry_r);
    end
  end

  assign o_pkg_energy = {pkg_hi_r, pkg_lo_r};

  // ===========================================================================
  // Package power
  // ===========================================================================
  logic [POWER_W-1:0] power_r;
  logic               power_valid_r;
  logic [    P_W-1:0] power_shifted;

  assign power_shifted = (psum_r >> 4) >> k_r;
  assign power_done    = u2_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      psum_r        <= '0;
      power_r       <= '0;
      power_valid_r <= 1'b0;
    end else begin
      power_valid_r <= power_done;
      if (i_flip) begin
        psum_r <= '0;
      end else if (u1_r) begin
        psum_r <= psum_r + P_W'(u1_energy_r);
      end
      if (power_done) begin
        // Saturation needs over 150,000 control cycles per tick, and a deferred
        // window stays below 2^29 at any tick rate, so coverage skips it
        // verilator coverage_off
        power_r <= (power_shifted[P_W-1:POWER_W] != '0) ? '1 : power_shifted[POWER_W-1:0];
        // verilator coverage_on
      end
    end
  end

  assign o_pkg_power       = power_r;
  assign o_pkg_power_valid = power_valid_r;

  // ===========================================================================
  // Snapshot
  // ===========================================================================
  logic                snap_pend_r;
  logic [   DOM_W-1:0] snap_dom_r;
  logic                snap_rd_r;
  logic                snap_zero_r;
  logic                snap_valid_r;
  logic [ENERGY_W-1:0] snap_r;
  logic                snap_none;
  logic                snap_go;

  assign snap_none = snap_dom_r >= DOM_W'(N_DOM);
  assign snap_go   = snap_pend_r && !i_energy_sel_wr && (snap_none || !upd0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_pend_r  <= 1'b0;
      snap_dom_r   <= '0;
      snap_rd_r    <= 1'b0;
      snap_zero_r  <= 1'b0;
      snap_valid_r <= 1'b0;
      snap_r       <= '0;
    end else if (i_energy_sel_wr) begin
      snap_pend_r  <= 1'b1;
      snap_dom_r   <= i_energy_sel;
      snap_rd_r    <= 1'b0;
      snap_valid_r <= 1'b0;
    end else begin
      snap_rd_r <= 1'b0;
      if (snap_go) begin
        snap_pend_r <= 1'b0;
        if (snap_none) begin
          snap_r       <= '0;
          snap_valid_r <= 1'b1;
        end else begin
          snap_rd_r   <= 1'b1;
          snap_zero_r <= cleared_r[snap_dom_r] || i_energy_clear;
        end
      end
      if (snap_rd_r) begin
        snap_r       <= (snap_zero_r || i_energy_clear) ? '0 : {ram_hi, ram_lo};
        snap_valid_r <= 1'b1;
      end
    end
  end

  assign o_energy_snap       = snap_r;
  assign o_energy_snap_valid = snap_valid_r;

  // ===========================================================================
  // Domain counter register files
  // ===========================================================================
  logic             ram_re;
  logic [DOM_W-1:0] ram_raddr;

  assign ram_re    = upd0 || (snap_go && !snap_none);
  assign ram_raddr = upd0 ? res_dom_r : snap_dom_r;

  pnc_rf_1r1w #(
      .DEPTH(N_DOM),
      .WIDTH(HALF_W)
  ) u_energy_lo (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_lo),
      .i_we   (u2_commit),
      .i_waddr(u2_dom_r),
      .i_wdata(u2_lo_r)
  );

  pnc_rf_1r1w #(
      .DEPTH(N_DOM),
      .WIDTH(HALF_W)
  ) u_energy_hi (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_hi),
      .i_we   (u2_commit),
      .i_waddr(u2_dom_r),
      .i_wdata(hi_sum)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dp_req && !i_dp_gnt |=> o_dp_req && $stable(
      op_idx_r
  ) && $stable(
      buf_r
  ))
  else $error("datapath request dropped or changed before its grant");

  a_flip_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flip |-> !active_r)
  else $error("window flip while the previous window is processed");

  a_res_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dp_res_valid |-> active_r)
  else $error("datapath result with no window in processing");

  a_res_dom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dp_res_valid |-> res_dom_r < DOM_W'(N_DOM))
  else $error("more results than domains in a window");

  a_park_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flip |-> !park_r && !cap_r)
  else $error("window flip with a row read still open");

  a_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_take |-> !o_dp_req)
  else $error("row captured over operations still waiting");

  a_extra_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cap_take && rd_half_r |-> int'(res_dom_r) + 2 > int'(rd_dom_r))
  else $error("result count flag reused before its domain finished");

  a_update_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd0 |-> !u1_r)
  else $error("domain updates closer than the pipeline allows");
`endif
`endif

endmodule
