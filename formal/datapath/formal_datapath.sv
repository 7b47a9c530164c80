// =============================================================================
// formal_datapath.sv : shared datapath issue and return proof harness
// =============================================================================

module pnc_formal_datapath
  import pnc_pkg::*;
(
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input be_coef_t [  N_BE_KIND-1:0]               i_be_shadow,
    input logic                                     i_be_commit,
    input logic     [  N_BE_KIND-1:0][FACTOR_W-1:0] i_fallback_factor,
    input logic     [  N_CLUSTER-1:0][ DIRTY_W-1:0] i_l2_dirty,
    input logic                                     i_req,
    input logic     [      CTX_W-1:0]               i_req_ctx,
    input logic                                     i_req_ret,
    input logic     [N_DP_CLIENT-1:0]               i_dp_req,
    input dp_op_t   [N_DP_CLIENT-1:0]               i_dp_op
);

  localparam int LATENCY = 5;
  localparam int CORE_CHAIN = 10;
  localparam int CLUSTER_CHAIN = 25;
  localparam int CLUSTER_RET_CHAIN = 30;
  localparam int CLIENT_WAIT = 8;

  // Pass numbers of the issue tag, in the unit's order
  localparam logic [2:0] STEP_F = 3'd0;
  localparam logic [2:0] STEP_E = 3'd2;
  localparam logic [2:0] STEP_T = 3'd3;
  localparam logic [2:0] STEP_FB = 3'd4;
  localparam logic [2:0] STEP_TX = 3'd5;

  // ===========================================================================
  // Unit
  // ===========================================================================
  logic                   be_committed;
  logic                   res_valid;
  logic [      CTX_W-1:0] res_ctx;
  logic [      DUR_W-1:0] res_tbe;
  logic [      DUR_W-1:0] res_fallback;
  logic [      DUR_W-1:0] res_tx;
  logic [      DUR_W-1:0] res_tbe_ret;
  logic [      DUR_W-1:0] core_tx;
  logic [N_DP_CLIENT-1:0] dp_gnt;
  logic [N_DP_CLIENT-1:0] dp_res_valid;
  logic [     DP_R_W-1:0] dp_res;

  pnc_breakeven u_be (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_be_shadow      (i_be_shadow),
      .i_be_commit      (i_be_commit),
      .o_be_committed   (be_committed),
      .i_fallback_factor(i_fallback_factor),
      .i_l2_dirty       (i_l2_dirty),
      .i_req            (i_req),
      .i_req_ctx        (i_req_ctx),
      .i_req_ret        (i_req_ret),
      .o_res_valid      (res_valid),
      .o_res_ctx        (res_ctx),
      .o_res_tbe        (res_tbe),
      .o_res_fallback   (res_fallback),
      .o_res_tx         (res_tx),
      .o_res_tbe_ret    (res_tbe_ret),
      .o_core_tx        (core_tx),
      .i_dp_req         (i_dp_req),
      .i_dp_op          (i_dp_op),
      .o_dp_gnt         (dp_gnt),
      .o_dp_res_valid   (dp_res_valid),
      .o_dp_res         (dp_res)
  );

  // ===========================================================================
  // Datapath issue and result, seen at its ports
  // ===========================================================================
  // The tag is the unit's own: client flag, context or client, pass, the
  // retention bit, and a time field that does not take part here.
  localparam int TAG_W = 1 + CTX_W + 3 + 1 + DUR_W;

  logic             issue;
  logic [TAG_W-1:0] issue_tag;
  logic             issue_client;
  logic [CTX_W-1:0] issue_id;
  logic [      2:0] issue_step;
  logic             issue_ret;
  logic             result;
  logic [TAG_W-1:0] result_tag;
  logic             result_client;
  logic [CTX_W-1:0] result_id;
  logic [      2:0] result_step;
  logic             result_ret;

  assign issue         = u_be.u_datapath.i_valid;
  assign issue_tag     = u_be.u_datapath.i_tag;
  assign issue_client  = issue_tag[TAG_W-1];
  assign issue_id      = issue_tag[TAG_W-2-:CTX_W];
  assign issue_step    = issue_tag[TAG_W-2-CTX_W-:3];
  assign issue_ret     = issue_tag[DUR_W];
  assign result        = u_be.u_datapath.o_valid;
  assign result_tag    = u_be.u_datapath.o_tag;
  assign result_client = result_tag[TAG_W-1];
  assign result_id     = result_tag[TAG_W-2-:CTX_W];
  assign result_step   = result_tag[TAG_W-2-CTX_W-:3];
  assign result_ret    = result_tag[DUR_W];

  // ===========================================================================
  // Reference state
  // ===========================================================================
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  logic [  N_CTX-1:0]                  pending_r;
  logic [  N_CTX-1:0]                  pending_ret_r;
  logic [  N_CTX-1:0]                  chain_ret_r;
  logic [  N_CTX-1:0]                  busy_r;
  logic [LATENCY-1:0]                  issue_hist_r;
  logic [LATENCY-1:0][      TAG_W-1:0] tag_hist_r;
  logic [LATENCY-1:0][N_DP_CLIENT-1:0] gnt_hist_r;
  logic [LATENCY-1:0]                  run_hist_r;
  logic [N_DP_CLIENT-1:0][        3:0] held_r;
  logic [N_DP_CLIENT-1:0]              urgent;
  logic                                urgent_any;

  logic [  N_CTX-1:0]                  request;
  logic [  N_CTX-1:0]                  start;
  logic [  N_CTX-1:0]                  done;
  logic                                chain_next;
  logic [        2:0]                  next_step;
  logic [  N_CTX-1:0]                  ret_load;
  logic                                commit_wait;
  logic                                run_long;

  always_comb begin
    request = '0;
    start   = '0;
    done    = '0;
    if (i_req && i_req_ctx < CTX_W'(N_CTX)) request[i_req_ctx] = 1'b1;
    // A cluster chain starts with TX when it has retention and with F otherwise
    if (issue && !issue_client && issue_id < CTX_W'(N_CTX)) begin
      if ((issue_id < CTX_W'(N_CORE)) ? issue_step == STEP_T
                                      : (issue_step == STEP_TX || (issue_step == STEP_F && !issue_ret))) begin
        start[issue_id] = 1'b1;
      end
    end
    if (res_valid && res_ctx < CTX_W'(N_CTX)) done[res_ctx] = 1'b1;
  end

  assign chain_next  = result && !result_client && result_step != STEP_FB;
  assign next_step   = (result_step == STEP_TX) ? STEP_F : result_step + 3'd1;
  assign ret_load    = request & ~start;
  assign commit_wait = i_be_commit && !be_committed;
  assign run_long    = &run_hist_r;

  // A client is urgent once its request was held without a grant in each of
  // the CLIENT_WAIT cycles before
  always_comb begin
    for (int k = 0; k < N_DP_CLIENT; k++) begin
      urgent[k] = i_dp_req[k] && held_r[k] == 4'(CLIENT_WAIT);
    end
  end

  assign urgent_any = urgent != '0;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < N_DP_CLIENT; k++) begin
      if (!i_rst_n || !i_dp_req[k] || dp_gnt[k]) held_r[k] <= '0;
      else if (held_r[k] != 4'(CLIENT_WAIT)) held_r[k] <= held_r[k] + 4'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r     <= '0;
      pending_ret_r <= '0;
      busy_r       <= '0;
      issue_hist_r <= '0;
      gnt_hist_r   <= '0;
      run_hist_r   <= '0;
    end else begin
      pending_r    <= (pending_r & ~start) | (request & ~pending_r);
      pending_ret_r <= (pending_ret_r & ~ret_load) | (ret_load & {N_CTX{i_req_ret}});
      busy_r       <= (busy_r | start) & ~done;
      issue_hist_r <= {issue_hist_r[LATENCY-2:0], issue};
      gnt_hist_r   <= {gnt_hist_r[LATENCY-2:0], dp_gnt};
      run_hist_r   <= {run_hist_r[LATENCY-2:0], 1'b1};
    end
    tag_hist_r <= {tag_hist_r[LATENCY-2:0], issue_tag};
  end

  always_ff @(posedge i_clk) begin
    for (int x = 0; x < N_CTX; x++) begin
      if (start[x]) chain_ret_r[x] <= pending_ret_r[x];
    end
  end

  // Position of each chain in flight: its pass and the stage of that pass
  logic [N_CTX-1:0][2:0] pass_r;
  logic [N_CTX-1:0][2:0] stage_r;

  for (genvar x = 0; x < N_CTX; x++) begin : g_age
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || start[x]) begin
        pass_r[x]  <= '0;
        stage_r[x] <= '0;
      end else if (busy_r[x]) begin
        if (stage_r[x] == 3'(LATENCY - 1)) begin
          stage_r[x] <= '0;
          pass_r[x]  <= pass_r[x] + 3'd1;
        end else begin
          stage_r[x] <= stage_r[x] + 3'd1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic check;
  logic [N_CTX-1:0] eligible;

  assign check    = !init_r && i_rst_n;
  assign eligible = pending_r & ~busy_r;

  always_comb begin
    if (check) begin
      // Datapath: one result per issue, five cycles later, with its own tag
      p_result_follows : assert (!run_long || result == issue_hist_r[LATENCY-1]);
      p_result_tag : assert (!run_long || !result || result_tag == tag_hist_r[LATENCY-1]);
      p_no_early_result : assert (run_long || !result);

      // Clients: one grant, only on request, result to the client granted
      p_gnt_one : assert ((dp_gnt & (dp_gnt - N_DP_CLIENT'(1))) == '0);
      p_gnt_requested : assert ((dp_gnt & ~i_dp_req) == '0);
      p_client_result : assert (dp_res_valid == (run_long ? gnt_hist_r[LATENCY-1] : '0));
      p_gnt_issue :
      assert (dp_gnt == '0 || (issue && issue_client && issue_id == CTX_W'(dp_gnt[1])));

      // Break-even priority: a chain goes on at once, then eligible starts,
      // clusters first, and clients only in slots left free
      p_chain_next :
      assert (!chain_next || (issue && !issue_client
                                              && issue_id == result_id
                                              && issue_step == next_step
                                              && issue_ret == result_ret));
      p_start_eligible : assert ((start & ~eligible) == '0);
      p_start_ret : assert (start == '0 || issue_ret == pending_ret_r[issue_id]);
      p_start_commit : assert (start == '0 || !commit_wait);
      p_start_taken :
      assert (chain_next || commit_wait || urgent_any || eligible == '0 || start != '0);
      p_cluster_first : assert (eligible[N_CTX-1:N_CORE] == '0 || start[N_CORE-1:0] == '0);
      p_gnt_priority :
      assert (dp_gnt == '0 || (!chain_next && start == '0
                               && (eligible == '0 || commit_wait || urgent_any)));

      // Client share: an urgent client stops the starts and takes the next
      // slot that no chain pass takes
      p_urgent_first : assert (!urgent_any || start == '0);
      p_urgent_gnt : assert (!urgent_any || chain_next || (dp_gnt & urgent) != '0);

      // Chains: a result only for a chain in flight, at its chain length
      p_res_in_flight : assert (!res_valid || (res_ctx < CTX_W'(N_CTX) && busy_r[res_ctx]));
    end
  end

  // Pipeline contents against the pending and in-flight bits of the
  // specification, used as induction lemmas
  logic [LATENCY-1:0]            stage_valid;
  logic [LATENCY-1:0][TAG_W-1:0] stage_tag;
  logic [LATENCY-1:0]            stage_chain;
  logic [LATENCY-1:0][CTX_W-1:0] stage_id;
  logic [LATENCY-1:0][      2:0] stage_step;

  assign stage_valid = {
    u_be.u_datapath.res_valid_r,
    u_be.u_datapath.add_valid_r,
    u_be.u_datapath.mul2_valid_r,
    u_be.u_datapath.mul1_valid_r,
    u_be.u_datapath.op_valid_r
  };
  assign stage_tag = {
    u_be.u_datapath.res_tag_r,
    u_be.u_datapath.add_tag_r,
    u_be.u_datapath.mul2_tag_r,
    u_be.u_datapath.mul1_tag_r,
    u_be.u_datapath.op_tag_r
  };

  for (genvar i = 0; i < LATENCY; i++) begin : g_stage
    assign stage_chain[i] = stage_valid[i] && !stage_tag[i][TAG_W-1];
    assign stage_id[i]    = stage_tag[i][TAG_W-2-:CTX_W];
    assign stage_step[i]  = stage_tag[i][TAG_W-2-CTX_W-:3];
  end

  always_comb begin
    if (check) begin
      l_pending : assert (u_be.pending_r == pending_r);
      l_pending_ret : assert (u_be.pending_ret_r == pending_ret_r);
      l_busy : assert (u_be.busy_r == busy_r);
      l_wait : assert (u_be.wait_r == held_r);
      if (!run_long) l_stage_reset : assert (stage_valid == issue_hist_r);
    end
  end

  for (genvar i = 0; i < LATENCY; i++) begin : g_check_stage
    always_comb begin
      if (check) begin
        l_stage_busy :
        assert (!stage_chain[i] || (stage_id[i] < CTX_W'(N_CTX) && busy_r[stage_id[i]]));
        l_stage_step :
        assert (!stage_chain[i] || (stage_id[i] < CTX_W'(N_CORE)
                               ? stage_step[i] == STEP_T || stage_step[i] == STEP_FB
                               : stage_step[i] <= STEP_FB || stage_step[i] == STEP_TX));
      end
    end

    for (genvar j = i + 1; j < LATENCY; j++) begin : g_pair
      always_comb begin
        if (check) begin
          l_stage_once : assert (!(stage_chain[i] && stage_chain[j] && stage_id[i] == stage_id[j]));
        end
      end
    end
  end

  // A chain of P passes delivers its result 5P cycles after its start. A
  // cluster chain with retention runs TX and then the passes of one without.
  for (genvar x = 0; x < N_CTX; x++) begin : g_check_ctx
    localparam bit IS_CORE = x < N_CORE;
    localparam logic [2:0] PASSES = IS_CORE ? 3'(CORE_CHAIN / LATENCY) : 3'(CLUSTER_CHAIN / LATENCY);
    localparam logic [2:0] RET_PASSES = IS_CORE ? PASSES : 3'(CLUSTER_RET_CHAIN / LATENCY);
    localparam logic [2:0] FIRST = IS_CORE ? STEP_T : STEP_F;

    logic       ret_chain;
    logic [2:0] passes;
    logic [2:0] step_now;

    assign ret_chain = !IS_CORE && chain_ret_r[x];
    assign passes    = ret_chain ? RET_PASSES : PASSES;
    assign step_now  = !ret_chain ? FIRST + pass_r[x]
                     : (pass_r[x] == '0) ? STEP_TX : STEP_F + pass_r[x] - 3'd1;

    always_comb begin
      if (check) begin
        p_chain_time :
        assert (!busy_r[x]
                               || done[x] == (pass_r[x] == passes - 3'd1
                                              && stage_r[x] == 3'(LATENCY - 1)));
        p_chain_bound : assert (!busy_r[x] || (pass_r[x] < passes && stage_r[x] < 3'(LATENCY)));
        l_chain_stage :
        assert (!busy_r[x]
                                || (stage_chain[stage_r[x]] && stage_id[stage_r[x]] == CTX_W'(x)
                                    && stage_step[stage_r[x]] == step_now
                                    && stage_tag[stage_r[x]][DUR_W] == chain_ret_r[x]));
      end
    end
  end

  // ===========================================================================
  // Retention routing: operands of TX, F and E, and T_x of the result
  // ===========================================================================
  logic [N_CLUSTER-1:0][DIRTY_W-1:0] dirty_ref_r;
  logic [N_CLUSTER-1:0][  DUR_W-1:0] tx_ref_r;
  logic [      DUR_W-1:0]            result_sat;
  logic [    CTX_W-1:0]              issue_cluster_ctx;
  logic [      1:0]                  issue_cluster;
  logic [      1:0]                  result_cluster;
  dp_op_t                            issue_op;

  assign result_sat     = (u_be.u_datapath.o_res[DP_R_W-1:DUR_W] != '0) ? WAIT_INF
                                                                          : u_be.u_datapath.o_res[DUR_W-1:0];
  assign issue_op       = u_be.u_datapath.i_op;
  assign issue_cluster_ctx = issue_id - CTX_W'(N_CORE);
  assign issue_cluster  = issue_cluster_ctx[1:0];
  assign result_cluster = result_id[1:0];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < N_CLUSTER; k++) begin
      if (start[N_CORE+k]) dirty_ref_r[k] <= i_l2_dirty[k];
      if (result && !result_client && result_step == STEP_TX && result_cluster == 2'(k)) begin
        tx_ref_r[k] <= result_sat;
      end
    end
  end

  logic issue_cluster_chain;

  assign issue_cluster_chain = issue && !issue_client && issue_id >= CTX_W'(N_CORE)
                            && issue_id < CTX_W'(N_CTX);

  always_comb begin
    if (check) begin
      p_tx_operands :
      assert (!issue_cluster_chain || issue_step != STEP_TX
              || (issue_op.a == DP_A_W'(i_l2_dirty[issue_cluster])
                  && issue_op.b == u_be.l2_coef_r.x_line && issue_op.shift == 5'd16
                  && issue_op.c == DP_C_W'(u_be.l2_coef_r.x_fixed)));
      p_dirty_sample :
      assert (!issue_cluster_chain || !((issue_step == STEP_F && issue_ret) || issue_step == STEP_E)
              || issue_op.a == DP_A_W'(dirty_ref_r[issue_cluster]));
      p_fb_ret :
      assert (!issue || issue_client || issue_step != STEP_FB || !issue_ret
              || issue_op.a == DP_A_W'((issue_id < CTX_W'(N_CORE)) ? u_be.core_t_be_ret_r
                                                                  : u_be.l2_coef_r.t_be_ret));
      p_res_tx :
      assert (!res_valid || res_ctx < CTX_W'(N_CORE) || res_ctx >= CTX_W'(N_CTX)
              || res_tx == (result_ret ? tx_ref_r[result_cluster] : WAIT_INF));
    end
  end

  // Each cluster chain holds its dirty sample until E, and a chain with
  // retention its T_x from the TX result on
  for (genvar k = 0; k < N_CLUSTER; k++) begin : g_check_cluster
    always_comb begin
      if (check) begin
        l_hold_dirty :
        assert (!busy_r[N_CORE+k] || pass_r[N_CORE+k] > (chain_ret_r[N_CORE+k] ? 3'd2 : 3'd1)
                || u_be.hold_r[k] == dirty_ref_r[k]);
        l_hold_tx :
        assert (!busy_r[N_CORE+k] || !chain_ret_r[N_CORE+k] || pass_r[N_CORE+k] == '0
                || u_be.tx_r[k] == tx_ref_r[k]);
      end
    end
  end

endmodule
