// =============================================================================
// pnc_breakeven.sv : break-even chains and shared datapath arbitration
// =============================================================================

module pnc_breakeven
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Coefficients
    input  be_coef_t [N_BE_KIND-1:0]               i_be_shadow,
    input  logic                                   i_be_commit,
    output logic                                   o_be_committed,
    input  logic     [N_BE_KIND-1:0][FACTOR_W-1:0] i_fallback_factor,
    input  logic     [N_CLUSTER-1:0][ DIRTY_W-1:0] i_l2_dirty,

    // Requests and results
    input  logic             i_req,
    input  logic [CTX_W-1:0] i_req_ctx,
    input  logic             i_req_ret,
    output logic             o_res_valid,
    output logic [CTX_W-1:0] o_res_ctx,
    output logic [DUR_W-1:0] o_res_tbe,
    output logic [DUR_W-1:0] o_res_fallback,
    output logic [DUR_W-1:0] o_res_tx,
    output logic [DUR_W-1:0] o_res_tbe_ret,
    output logic [DUR_W-1:0] o_core_tx,

    // Datapath clients
    input  logic   [N_DP_CLIENT-1:0] i_dp_req,
    input  dp_op_t [N_DP_CLIENT-1:0] i_dp_op,
    output logic   [N_DP_CLIENT-1:0] o_dp_gnt,
    output logic   [N_DP_CLIENT-1:0] o_dp_res_valid,
    output logic   [     DP_R_W-1:0] o_dp_res
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================
  localparam int BE_CORE = 0;
  localparam int BE_L2 = 1;
  localparam int CLUSTER_W = $clog2(N_CLUSTER);
  localparam int CORE_W = $clog2(N_CORE);
  localparam int CLIENT_W = (N_DP_CLIENT > 1) ? $clog2(N_DP_CLIENT) : 1;
  localparam int PICK_W = 16;
  localparam int N_BANK = 2;

  // A client request held this many cycles without a grant goes ahead of new
  // chains at the next slot that no chain pass takes
  localparam int CLIENT_WAIT = 8;
  localparam int WAIT_W = $clog2(CLIENT_WAIT + 1);

  // Chain passes in order; a core chain runs T and FB only, and a cluster
  // chain with retention starts with TX
  typedef enum logic [2:0] {
    STEP_F  = 3'd0,
    STEP_G  = 3'd1,
    STEP_E  = 3'd2,
    STEP_T  = 3'd3,
    STEP_FB = 3'd4,
    STEP_TX = 3'd5
  } step_e;

  typedef struct packed {
    logic             client;
    logic [CTX_W-1:0] id;
    step_e            step;
    logic             ret;
    logic             bank;
    logic [DUR_W-1:0] tbe;
  } tag_t;

  // Fields of the core set that a core chain reads
  typedef struct packed {
    logic [E_FIXED_W-1:0] e_fixed;
    logic [RECIP_W-1:0]   recip;
    logic [DUR_W-1:0]     t_restore;
    logic [DUR_W-1:0]     t_be_ret;
    logic [DUR_W-1:0]     x_fixed;
  } core_coef_t;

  localparam logic [DP_SHIFT_W-1:0] SHIFT_F = DP_SHIFT_W'(0);
  localparam logic [DP_SHIFT_W-1:0] SHIFT_G = DP_SHIFT_W'(28);
  localparam logic [DP_SHIFT_W-1:0] SHIFT_E = DP_SHIFT_W'(8);
  localparam logic [DP_SHIFT_W-1:0] SHIFT_T = DP_SHIFT_W'(16);
  localparam logic [DP_SHIFT_W-1:0] SHIFT_FB = DP_SHIFT_W'(4);
  localparam logic [DP_SHIFT_W-1:0] SHIFT_TX = DP_SHIFT_W'(16);

  // A zero factor adds this to the fallback pass so that it saturates
  localparam logic [DP_C_W-1:0] C_INFINITE = DP_C_W'(1) << DUR_W;

  typedef logic [$clog2(PICK_W)-1:0] pick_t;

  // Round robin: lowest request at or after the pointer, else lowest overall
  function automatic pick_t rr_pick(input logic [PICK_W-1:0] req, input pick_t ptr);
    logic  [PICK_W-1:0] upper;
    logic  [PICK_W-1:0] pool;
    pick_t              index;
    upper = req & ({PICK_W{1'b1}} << ptr);
    pool  = (upper != '0) ? upper : req;
    index = '0;
    for (int i = PICK_W - 1; i >= 0; i--) begin
      if (pool[i]) begin
        index = pick_t'(i);
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // Coefficient banks
  // ===========================================================================
  core_coef_t [N_BANK-1:0] core_bank_r;
  be_coef_t   [N_BANK-1:0] l2_bank_r;
  logic                    bank_r;
  logic       [ N_CTX-1:0] ctx_bank_r;
  logic       [ N_CTX-1:0] busy_r;
  logic                    boot_r;
  logic                    committed_r;
  logic                    commit_wait;
  logic                    load_wait;
  logic                    other_busy;
  logic                    load;
  core_coef_t              core_shadow;

  // A commit loads the other bank once no chain in flight runs on it, and
  // that bank becomes current in the next cycle. The first cycle after reset
  // loads like a commit, so the register file's reset values are in force
  // without a firmware commit.
  assign commit_wait = i_be_commit && !committed_r;
  assign load_wait   = commit_wait || boot_r;
  assign other_busy  = (busy_r & (bank_r ? ~ctx_bank_r : ctx_bank_r)) != '0;
  assign load        = load_wait && !other_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boot_r      <= 1'b1;
      committed_r <= 1'b0;
      bank_r      <= 1'b0;
    end else begin
      boot_r      <= 1'b0;
      committed_r <= load && !boot_r;
      bank_r      <= bank_r ^ load;
    end
  end

  assign core_shadow.e_fixed   = i_be_shadow[BE_CORE].e_fixed;
  assign core_shadow.recip     = i_be_shadow[BE_CORE].recip;
  assign core_shadow.t_restore = i_be_shadow[BE_CORE].t_restore;
  assign core_shadow.t_be_ret  = i_be_shadow[BE_CORE].t_be_ret;
  assign core_shadow.x_fixed   = i_be_shadow[BE_CORE].x_fixed;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < N_BANK; b++) begin
      if (load && (bank_r != 1'(b))) begin
        core_bank_r[b] <= core_shadow;
        l2_bank_r[b]   <= i_be_shadow[BE_L2];
      end
    end
  end

  assign o_be_committed = committed_r;

  // ===========================================================================
  // Datapath results
  // ===========================================================================
  logic                  dp_valid;
  logic  [   DP_R_W-1:0] dp_res;
  tag_t                  dp_tag;
  logic                  chain_res;
  logic                  chain_cont;
  logic  [CLUSTER_W-1:0] res_cluster;
  logic  [    DUR_W-1:0] res_sat;
  step_e                 next_step;
  logic                  res_kind;
  logic  [ FACTOR_W-1:0] res_factor;
  logic  [    DUR_W-1:0] res_tbe_ret;
  logic  [    DUR_W-1:0] tx_r        [N_CLUSTER];
  logic                  res_bank;

  assign chain_res   = dp_valid && !dp_tag.client;
  assign chain_cont  = chain_res && (dp_tag.step != STEP_FB);
  assign res_cluster = dp_tag.id[CLUSTER_W-1:0];
  assign res_sat     = (dp_res[DP_R_W-1:DUR_W] != '0) ? WAIT_INF : dp_res[DUR_W-1:0];
  assign res_kind    = (dp_tag.id >= CTX_W'(N_CORE));
  assign res_factor  = i_fallback_factor[res_kind];
  assign res_bank    = dp_tag.bank;
  assign res_tbe_ret = res_kind ? l2_bank_r[res_bank].t_be_ret : core_bank_r[res_bank].t_be_ret;

  always_comb begin
    unique case (dp_tag.step)
      STEP_TX: next_step = STEP_F;
      STEP_F:  next_step = STEP_G;
      STEP_G:  next_step = STEP_E;
      STEP_E:  next_step = STEP_T;
      default: next_step = STEP_FB;
    endcase
  end

  assign o_res_valid    = chain_res && (dp_tag.step == STEP_FB);
  assign o_res_ctx      = dp_tag.id;
  assign o_res_tbe      = dp_tag.tbe;
  assign o_res_fallback = res_sat;
  assign o_res_tbe_ret  = res_tbe_ret;
  assign o_core_tx      = core_bank_r[bank_r].x_fixed;

  // A cluster chain without retention has no T_x
  always_comb begin
    if (!res_kind) begin
      o_res_tx = core_bank_r[res_bank].x_fixed;
    end else if (dp_tag.ret) begin
      o_res_tx = tx_r[res_cluster];
    end else begin
      o_res_tx = WAIT_INF;
    end
  end

  always_comb begin
    for (int i = 0; i < N_DP_CLIENT; i++) begin
      o_dp_res_valid[i] = dp_valid && dp_tag.client && (dp_tag.id == CTX_W'(i));
    end
  end

  assign o_dp_res = dp_res;

  // ===========================================================================
  // Chain starts
  // ===========================================================================
  logic [    N_CTX-1:0] pending_r;
  logic [    N_CTX-1:0] pending_ret_r;
  logic [    N_CTX-1:0] eligible;
  logic [   CORE_W-1:0] core_rr_r;
  logic [CLUSTER_W-1:0] l2_rr_r;
  logic [   CORE_W-1:0] core_pick;
  logic [CLUSTER_W-1:0] l2_pick;
  logic                 start_en;
  logic                 start_l2;
  logic                 start_core;
  logic [    N_CTX-1:0] start_vec;

  logic                 client_urgent;

  assign eligible = pending_r & ~busy_r;
  assign start_en = !chain_cont && !client_urgent;

  assign core_pick = CORE_W'(rr_pick(PICK_W'(eligible[N_CORE-1:0]), pick_t'(core_rr_r)));
  assign l2_pick = CLUSTER_W'(rr_pick(PICK_W'(eligible[N_CTX-1:N_CORE]), pick_t'(l2_rr_r)));

  assign start_l2 = start_en && (eligible[N_CTX-1:N_CORE] != '0);
  assign start_core = start_en && !start_l2 && (eligible[N_CORE-1:0] != '0);

  always_comb begin
    start_vec = '0;
    if (start_l2) begin
      start_vec[N_CORE+int'(l2_pick)] = 1'b1;
    end else if (start_core) begin
      start_vec[CTX_W'(core_pick)] = 1'b1;
    end
  end

  // ===========================================================================
  // Client grant
  // ===========================================================================
  logic [N_DP_CLIENT-1:0][WAIT_W-1:0] wait_r;
  logic [N_DP_CLIENT-1:0]             urgent;
  logic [N_DP_CLIENT-1:0]             client_pool;
  logic [   CLIENT_W-1:0]             client_rr_r;
  logic [   CLIENT_W-1:0]             client_pick;
  logic                               client_go;
  logic [   CLIENT_W-1:0]             client_next;

  always_comb begin
    for (int k = 0; k < N_DP_CLIENT; k++) begin
      urgent[k] = i_dp_req[k] && (wait_r[k] == WAIT_W'(CLIENT_WAIT));
    end
  end

  assign client_urgent = urgent != '0;
  assign client_pool   = client_urgent ? urgent : i_dp_req;
  assign client_pick   = CLIENT_W'(rr_pick(PICK_W'(client_pool), pick_t'(client_rr_r)));
  assign client_go     = !chain_cont && !start_l2 && !start_core && (i_dp_req != '0);

  assign client_next   = (int'(client_pick) == N_DP_CLIENT - 1) ? '0 : client_pick + CLIENT_W'(1);

  always_comb begin
    o_dp_gnt = '0;
    if (client_go) begin
      o_dp_gnt[client_pick] = 1'b1;
    end
  end

  // ===========================================================================
  // Operand select
  // ===========================================================================
  logic                                iss_valid;
  dp_op_t                              iss_op;
  tag_t                                iss_tag;
  logic   [N_CLUSTER-1:0][DIRTY_W-1:0] hold_r;

  always_comb begin
    iss_valid = 1'b0;
    iss_op    = '0;
    iss_tag   = '0;

    if (chain_cont) begin
      iss_valid = 1'b1;
      iss_tag.id = dp_tag.id;
      iss_tag.step = next_step;
      iss_tag.ret = dp_tag.ret;
      iss_tag.bank = dp_tag.bank;
      unique case (next_step)
        STEP_F: begin
          iss_op.a     = DP_A_W'(hold_r[res_cluster]);
          iss_op.b     = DP_B_W'(l2_bank_r[res_bank].c_line);
          iss_op.shift = SHIFT_F;
        end
        STEP_G: begin
          iss_op.a     = dp_res[DP_A_W-1:0];
          iss_op.b     = l2_bank_r[res_bank].k_tick;
          iss_op.shift = SHIFT_G;
          iss_op.c     = DP_C_W'(l2_bank_r[res_bank].t_restore);
        end
        STEP_E: begin
          iss_op.a     = DP_A_W'(hold_r[res_cluster]);
          iss_op.b     = l2_bank_r[res_bank].e_line;
          iss_op.shift = SHIFT_E;
          iss_op.c     = DP_C_W'(l2_bank_r[res_bank].e_fixed);
        end
        STEP_T: begin
          iss_op.a     = dp_res[DP_A_W-1:0];
          iss_op.b     = l2_bank_r[res_bank].recip;
          iss_op.shift = SHIFT_T;
          iss_op.c     = DP_C_W'(hold_r[res_cluster]);
        end
        default: begin
          iss_op.a     = DP_A_W'(dp_tag.ret ? res_tbe_ret : res_sat);
          iss_op.b     = DP_B_W'(res_factor);
          iss_op.shift = SHIFT_FB;
          iss_op.c     = (res_factor == '0) ? C_INFINITE : '0;
          iss_tag.tbe  = res_sat;
        end
      endcase
    end else if (start_l2) begin
      iss_valid   = 1'b1;
      iss_tag.id  = CTX_W'(N_CORE) + CTX_W'(l2_pick);
      iss_tag.ret = pending_ret_r[N_CORE+int'(l2_pick)];
      iss_tag.bank = bank_r;
      iss_op.a    = DP_A_W'(i_l2_dirty[l2_pick]);
      if (iss_tag.ret) begin
        iss_tag.step = STEP_TX;
        iss_op.b     = l2_bank_r[bank_r].x_line;
        iss_op.shift = SHIFT_TX;
        iss_op.c     = DP_C_W'(l2_bank_r[bank_r].x_fixed);
      end else begin
        iss_tag.step = STEP_F;
        iss_op.b     = DP_B_W'(l2_bank_r[bank_r].c_line);
        iss_op.shift = SHIFT_F;
      end
    end else if (start_core) begin
      iss_valid    = 1'b1;
      iss_tag.id   = CTX_W'(core_pick);
      iss_tag.ret  = pending_ret_r[CTX_W'(core_pick)];
      iss_tag.step = STEP_T;
      iss_tag.bank = bank_r;
      iss_op.a     = DP_A_W'(core_bank_r[bank_r].e_fixed);
      iss_op.b     = core_bank_r[bank_r].recip;
      iss_op.shift = SHIFT_T;
      iss_op.c     = DP_C_W'(core_bank_r[bank_r].t_restore);
    end else if (client_go) begin
      iss_valid      = 1'b1;
      iss_tag.client = 1'b1;
      iss_tag.id     = CTX_W'(client_pick);
      iss_op         = i_dp_op[client_pick];
    end
  end

  pnc_datapath #(
      .TAG_W($bits(tag_t))
  ) u_datapath (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(iss_valid),
      .i_op   (iss_op),
      .i_tag  (iss_tag),
      .o_valid(dp_valid),
      .o_res  (dp_res),
      .o_tag  (dp_tag)
  );

  // ===========================================================================
  // Context state
  // ===========================================================================
  logic [N_CTX-1:0] req_vec;
  logic [N_CTX-1:0] done_vec;

  always_comb begin
    req_vec  = '0;
    done_vec = '0;
    if (i_req && (i_req_ctx < CTX_W'(N_CTX))) begin
      req_vec[i_req_ctx] = 1'b1;
    end
    if (o_res_valid) begin
      done_vec[dp_tag.id] = 1'b1;
    end
  end

  // A request meeting its own start merges, so pending is kept or cleared by
  // the start and set only from idle.
  // The retention bit follows the latest request that is not merged into a
  // starting chain.
  logic [N_CTX-1:0] ret_load;

  assign ret_load = req_vec & ~start_vec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r     <= '0;
      pending_ret_r <= '0;
      busy_r        <= '0;
    end else begin
      pending_r     <= (pending_r & ~start_vec) | (req_vec & ~pending_r);
      pending_ret_r <= (pending_ret_r & ~ret_load) | (ret_load & {N_CTX{i_req_ret}});
      busy_r        <= (busy_r | start_vec) & ~done_vec;
    end
  end

  // Bank of each chain, read only while the context is in flight
  always_ff @(posedge i_clk) begin
    ctx_bank_r <= (ctx_bank_r & ~start_vec) | (start_vec & {N_CTX{bank_r}});
  end

  // Cluster registers hold the sampled dirty count, then the flush-time term
  always_ff @(posedge i_clk) begin
    if (start_l2) begin
      hold_r[l2_pick] <= i_l2_dirty[l2_pick];
    end else if (chain_cont && (next_step == STEP_E)) begin
      hold_r[res_cluster] <= dp_res[DIRTY_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_rr_r   <= '0;
      l2_rr_r     <= '0;
      client_rr_r <= '0;
    end else begin
      if (start_core) begin
        core_rr_r <= core_pick + CORE_W'(1);
      end
      if (start_l2) begin
        l2_rr_r <= l2_pick + CLUSTER_W'(1);
      end
      if (client_go) begin
        client_rr_r <= client_next;
      end
    end
  end

  // Wait of each client, cycles with its request held and not granted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int k = 0; k < N_DP_CLIENT; k++) begin
        if (!i_dp_req[k] || o_dp_gnt[k]) begin
          wait_r[k] <= '0;
        end else if (wait_r[k] != WAIT_W'(CLIENT_WAIT)) begin
          wait_r[k] <= wait_r[k] + WAIT_W'(1);
        end
      end
    end
  end

  // T_x of a retention chain, held until its result
  always_ff @(posedge i_clk) begin
    if (chain_cont && (dp_tag.step == STEP_TX)) begin
      tx_r[res_cluster] <= res_sat;
    end
  end

  // Core set fields that a zero dirty count never reaches
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_core_coef;
  assign unused_core_coef = ^{i_be_shadow[BE_CORE].e_line, i_be_shadow[BE_CORE].c_line,
                              i_be_shadow[BE_CORE].k_tick, i_be_shadow[BE_CORE].x_line};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // Previous values for the next-cycle checks
  logic                    run_q;
  logic                    committed_q;
  logic       [ N_CTX-1:0] done_q;
  logic       [N_BANK-1:0] bank_busy;
  logic       [N_BANK-1:0] bank_busy_q;
  core_coef_t [N_BANK-1:0] core_bank_q;
  be_coef_t   [N_BANK-1:0] l2_bank_q;
  logic       [N_BANK-1:0] bank_stable;
  logic                    core_result;
  logic                    be_issue;
  logic                    results_one;
  logic                    res_ctx_ok;
  logic                    start_free;

  always_ff @(posedge i_clk) begin
    run_q       <= i_rst_n;
    committed_q <= o_be_committed;
    done_q      <= done_vec;
    bank_busy_q <= bank_busy;
    core_bank_q <= core_bank_r;
    l2_bank_q   <= l2_bank_r;
  end

  for (genvar b = 0; b < N_BANK; b++) begin : g_bank_sva
    assign bank_busy[b]   = (busy_r & ((b == 0) ? ~ctx_bank_r : ctx_bank_r)) != '0;
    assign bank_stable[b] = (core_bank_r[b] == core_bank_q[b]) && (l2_bank_r[b] == l2_bank_q[b]);

    a_bank_in_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !run_q || !bank_busy_q[b] || bank_stable[b])
    else $error("bank %0d loaded while a chain in flight ran on it", b);
  end

  assign start_free = (eligible == '0) || chain_cont || client_urgent || (start_vec != '0);
  assign core_result = chain_res && (dp_tag.id < CTX_W'(N_CORE));
  assign be_issue = chain_cont || (start_vec != '0);
  assign results_one = $onehot0({o_dp_res_valid, o_res_valid});
  assign res_ctx_ok = !o_res_valid || (o_res_ctx < CTX_W'(N_CTX));

  a_req_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_req || (i_req_ctx < CTX_W'(N_CTX)))
  else $error("break-even request for context %0d", i_req_ctx);

  a_start_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (start_vec & ~eligible) == '0)
  else $error("chain started for a context that is not pending or is in flight");

  a_start_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(start_vec))
  else $error("two chains started in one cycle");

  a_chain_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !chain_res || busy_r[dp_tag.id])
  else $error("pass result for context %0d that is not in flight", dp_tag.id);

  a_result_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !run_q || ((busy_r & done_q) == '0))
  else $error("context still in flight after its result");

  a_core_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !core_result ||
                   (dp_tag.step == STEP_T) || (dp_tag.step == STEP_FB))
  else $error("core chain ran a cluster pass");

  a_tx_ret :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !chain_res || (dp_tag.step != STEP_TX) || (dp_tag.ret && res_kind))
  else $error("TX pass of context %0d without retention", dp_tag.id);

  a_chain_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !chain_res || (dp_tag.bank == ctx_bank_r[dp_tag.id]))
  else $error("pass of context %0d on a bank other than its chain's", dp_tag.id);

  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_free)
  else $error("eligible context not started in a free slot");

  a_committed_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_be_committed || !committed_q)
  else $error("commit pulse longer than one cycle");

  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_dp_gnt))
  else $error("client grant to two clients");

  a_gnt_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_dp_gnt & ~i_dp_req) == '0)
  else $error("client grant without request");

  a_gnt_priority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_dp_gnt == '0) || !be_issue)
  else $error("client granted over a break-even pass");

  a_client_res :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) results_one)
  else $error("two results in one cycle");

  a_urgent_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !client_urgent || (start_vec == '0))
  else $error("chain started while a client had waited %0d cycles", CLIENT_WAIT);

  // Held requests are granted within the bound of the issue order
  localparam int CLIENT_BOUND = CLIENT_WAIT + 14;

  int held_q[N_DP_CLIENT];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < N_DP_CLIENT; k++) begin
      held_q[k] <= (!i_rst_n || !i_dp_req[k] || o_dp_gnt[k]) ? 0 : held_q[k] + 1;
    end
  end

  for (genvar k = 0; k < N_DP_CLIENT; k++) begin : g_client_sva
    a_client_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !i_dp_req[k] || o_dp_gnt[k] || (held_q[k] < CLIENT_BOUND))
    else $error("client %0d not granted %0d cycles after its request", k, CLIENT_BOUND);
  end

  a_res_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_ctx_ok)
  else $error("result for context %0d", o_res_ctx);
`endif
`endif

endmodule
