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
  localparam logic [2:0] STEP_G = 3'd1;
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
  // retention bit, the coefficient bank, and a time field that does not
  // take part here.
  localparam int TAG_W = 1 + CTX_W + 3 + 1 + 1 + DUR_W;
  localparam int TAG_RET = DUR_W + 1;
  localparam int TAG_BANK = DUR_W;

  logic             issue;
  logic [TAG_W-1:0] issue_tag;
  logic             issue_client;
  logic [CTX_W-1:0] issue_id;
  logic [      2:0] issue_step;
  logic             issue_ret;
  logic             issue_bank;
  logic             result;
  logic [TAG_W-1:0] result_tag;
  logic             result_client;
  logic [CTX_W-1:0] result_id;
  logic [      2:0] result_step;
  logic             result_ret;
  logic             result_bank;

  assign issue         = u_be.u_datapath.i_valid;
  assign issue_tag     = u_be.u_datapath.i_tag;
  assign issue_client  = issue_tag[TAG_W-1];
  assign issue_id      = issue_tag[TAG_W-2-:CTX_W];
  assign issue_step    = issue_tag[TAG_W-2-CTX_W-:3];
  assign issue_ret     = issue_tag[TAG_RET];
  assign issue_bank    = issue_tag[TAG_BANK];
  assign result        = u_be.u_datapath.o_valid;
  assign result_tag    = u_be.u_datapath.o_tag;
  assign result_client = result_tag[TAG_W-1];
  assign result_id     = result_tag[TAG_W-2-:CTX_W];
  assign result_step   = result_tag[TAG_W-2-CTX_W-:3];
  assign result_ret    = result_tag[TAG_RET];
  assign result_bank   = result_tag[TAG_BANK];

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

  // Coefficient banks: the bank of each chain, the current bank, and the
  // load of the other bank by the first cycle after reset or a commit
  logic [  N_CTX-1:0]                  chain_bank_r;
  logic                                bank_r;
  logic                                boot_r;
  logic                                committed_r;
  logic                                other_busy;
  logic                                load;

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
  assign other_busy  = (busy_r & (chain_bank_r ^ {N_CTX{bank_r}})) != '0;
  assign load        = (commit_wait || boot_r) && !other_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r      <= 1'b0;
      boot_r      <= 1'b1;
      committed_r <= 1'b0;
    end else begin
      bank_r      <= bank_r ^ load;
      boot_r      <= 1'b0;
      committed_r <= load && !boot_r;
    end
    for (int x = 0; x < N_CTX; x++) begin
      if (start[x]) chain_bank_r[x] <= bank_r;
    end
  end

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
                                              && issue_ret == result_ret
                                              && issue_bank == result_bank));
      p_start_eligible : assert ((start & ~eligible) == '0);
      p_start_ret : assert (start == '0 || issue_ret == pending_ret_r[issue_id]);
      p_start_bank : assert (start == '0 || issue_bank == bank_r);
      p_start_taken : assert (chain_next || urgent_any || eligible == '0 || start != '0);
      p_cluster_first : assert (eligible[N_CTX-1:N_CORE] == '0 || start[N_CORE-1:0] == '0);
      p_gnt_priority :
      assert (dp_gnt == '0 || (!chain_next && start == '0 && (eligible == '0 || urgent_any)));

      // Commit: the pulse follows each load but the one after reset
      p_committed : assert (be_committed == committed_r);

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
      l_bank : assert (u_be.bank_r == bank_r && u_be.boot_r == boot_r);
      l_chain_bank : assert (((u_be.ctx_bank_r ^ chain_bank_r) & busy_r) == '0);
      if (!run_long) l_stage_reset : assert (stage_valid == issue_hist_r);
    end
  end

  logic [LATENCY-1:0] stage_bank;

  for (genvar i = 0; i < LATENCY; i++) begin : g_stage_bank
    assign stage_bank[i] = stage_tag[i][TAG_BANK];
  end

  // No chain in flight sees its bank loaded: the bank that the unit writes
  // is never the bank of a chain pass in any pipeline stage
  for (genvar i = 0; i < LATENCY; i++) begin : g_check_stage
    always_comb begin
      if (check) begin
        p_bank_in_use : assert (!u_be.load || !stage_chain[i] || stage_bank[i] == u_be.bank_r);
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
                                    && stage_tag[stage_r[x]][TAG_RET] == chain_ret_r[x]
                                    && stage_bank[stage_r[x]] == chain_bank_r[x]));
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
      p_dirty_sample :
      assert (!issue_cluster_chain || !((issue_step == STEP_F && issue_ret) || issue_step == STEP_E)
              || issue_op.a == DP_A_W'(dirty_ref_r[issue_cluster]));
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

  // ===========================================================================
  // Coefficient banks: every pass reads the set of its chain's bank
  // ===========================================================================
  // Reference copy of each bank, valid once loaded after the last reset
  be_coef_t [1:0] set_l2_r;
  be_coef_t [1:0] set_core_r;
  logic     [1:0] set_valid_r;
  logic           issue_set;
  be_coef_t       issue_l2;
  be_coef_t       issue_core;
  logic           res_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_valid_r <= '0;
    end else if (load) begin
      set_valid_r[!bank_r] <= 1'b1;
    end
    if (i_rst_n && load) begin
      set_l2_r[!bank_r]   <= i_be_shadow[1];
      set_core_r[!bank_r] <= i_be_shadow[0];
    end
  end

  assign issue_set  = chain_next ? chain_bank_r[result_id] : bank_r;
  assign issue_l2   = set_l2_r[issue_set];
  assign issue_core = set_core_r[issue_set];
  assign res_set    = chain_bank_r[res_ctx];

  logic issue_core_start;

  assign issue_core_start = issue && !issue_client && issue_id < CTX_W'(N_CORE)
                         && issue_step == STEP_T;

  always_comb begin
    if (check) begin
      p_set_loaded : assert (!issue || issue_client || set_valid_r[issue_set]);
      p_tx_operands :
      assert (!issue_cluster_chain || issue_step != STEP_TX
              || (issue_op.a == DP_A_W'(i_l2_dirty[issue_cluster])
                  && issue_op.b == issue_l2.x_line && issue_op.shift == 5'd16
                  && issue_op.c == DP_C_W'(issue_l2.x_fixed)));
      p_fb_ret :
      assert (!issue || issue_client || issue_step != STEP_FB || !issue_ret
              || issue_op.a == DP_A_W'((issue_id < CTX_W'(N_CORE)) ? issue_core.t_be_ret
                                                                  : issue_l2.t_be_ret));
      p_core_operands :
      assert (!issue_core_start || (issue_op.a == DP_A_W'(issue_core.e_fixed)
                                    && issue_op.b == issue_core.recip
                                    && issue_op.c == DP_C_W'(issue_core.t_restore)));
      p_cluster_operands :
      assert (!issue_cluster_chain
              || (issue_step == STEP_F && issue_op.b == DP_B_W'(issue_l2.c_line))
              || (issue_step == STEP_G && issue_op.b == issue_l2.k_tick
                  && issue_op.c == DP_C_W'(issue_l2.t_restore))
              || (issue_step == STEP_E && issue_op.b == issue_l2.e_line
                  && issue_op.c == DP_C_W'(issue_l2.e_fixed))
              || (issue_step == STEP_T && issue_op.b == issue_l2.recip)
              || issue_step == STEP_FB || issue_step == STEP_TX);
      p_res_tbe_ret :
      assert (!res_valid || res_ctx >= CTX_W'(N_CTX)
              || res_tbe_ret == ((res_ctx < CTX_W'(N_CORE)) ? set_core_r[res_set].t_be_ret
                                                            : set_l2_r[res_set].t_be_ret));
      p_res_core_tx :
      assert (!res_valid || res_ctx >= CTX_W'(N_CORE) || res_tx == set_core_r[res_set].x_fixed);
      p_core_tx : assert (!set_valid_r[bank_r] || core_tx == set_core_r[bank_r].x_fixed);
    end
  end

  // The current bank is loaded from the cycle after reset on, and so is the
  // bank of every chain in flight
  always_comb begin
    if (check) begin
      l_boot_idle : assert (!boot_r || (pending_r == '0 && busy_r == '0));
      l_set_current : assert (boot_r || set_valid_r[bank_r]);
    end
  end

  for (genvar x = 0; x < N_CTX; x++) begin : g_check_set
    always_comb begin
      if (check) begin
        l_set_chain : assert (!busy_r[x] || set_valid_r[chain_bank_r[x]]);
      end
    end
  end

  // The unit's banks hold the reference sets, in the fields that it keeps
  for (genvar b = 0; b < 2; b++) begin : g_check_bank
    always_comb begin
      if (check && set_valid_r[b]) begin
        l_bank_l2 : assert (u_be.l2_bank_r[b] == set_l2_r[b]);
        l_bank_core :
        assert (u_be.core_bank_r[b].e_fixed == set_core_r[b].e_fixed
                && u_be.core_bank_r[b].recip == set_core_r[b].recip
                && u_be.core_bank_r[b].t_restore == set_core_r[b].t_restore
                && u_be.core_bank_r[b].t_be_ret == set_core_r[b].t_be_ret
                && u_be.core_bank_r[b].x_fixed == set_core_r[b].x_fixed);
      end
    end
  end

endmodule
