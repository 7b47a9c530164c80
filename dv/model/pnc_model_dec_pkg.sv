// =============================================================================
// pnc_model_dec_pkg.sv : reference model of the idle decision path
// =============================================================================

package pnc_model_dec_pkg;
  import pnc_pkg::*;

  localparam int SAT16 = 65535;
  localparam int TABLE_DEPTH = 512;
  localparam int RING_MAX = 32;
  localparam int DP_LATENCY = 5;
  localparam int CLIENT_WAIT = 8;
  localparam int N_BE_BANK = 2;

  // ===========================================================================
  // Break-even arithmetic
  // ===========================================================================
  function automatic logic [DUR_W-1:0] mdl_sat16(input longint unsigned value);
    return (value > 64'(SAT16)) ? DUR_W'(SAT16) : DUR_W'(value);
  endfunction

  // Shared datapath: min(((a * b) >> shift) + c, 2^32 - 1)
  function automatic logic [DP_R_W-1:0] mdl_dp(
      input logic [DP_A_W-1:0] a, input logic [DP_B_W-1:0] b, input logic [DP_SHIFT_W-1:0] shift,
      input logic [DP_C_W-1:0] c);
    longint unsigned sum;
    sum = ((longint'(a) * longint'(b)) >> shift) + longint'(c);
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  // Dirty count seen by a context: zero for a core, the live count for a cluster
  function automatic logic [DIRTY_W-1:0] mdl_ctx_dirty(
      input int ctx, input logic [N_CLUSTER-1:0][DIRTY_W-1:0] dirty);
    return (ctx >= N_CORE) ? dirty[ctx-N_CORE] : '0;
  endfunction

  function automatic int mdl_ctx_kind(input int ctx);
    return (ctx >= N_CORE) ? 1 : 0;
  endfunction

  function automatic longint unsigned mdl_be_energy_term(input be_coef_t coef,
                                                         input logic [DIRTY_W-1:0] dirty);
    longint unsigned e_ovh;
    e_ovh = longint'(coef.e_fixed) + ((longint'(dirty) * longint'(coef.e_line)) >> 8);
    return (e_ovh * longint'(coef.recip)) >> 16;
  endfunction

  function automatic longint unsigned mdl_be_flush_term(input be_coef_t coef,
                                                        input logic [DIRTY_W-1:0] dirty);
    return (longint'(dirty) * longint'(coef.c_line) * longint'(coef.k_tick)) >> 28;
  endfunction

  // Unsaturated break-even sum, for reports and corner selection
  function automatic longint unsigned mdl_be_raw(input be_coef_t coef,
                                                 input logic [DIRTY_W-1:0] dirty);
    return mdl_be_energy_term(coef, dirty) + mdl_be_flush_term(coef, dirty) +
        longint'(coef.t_restore);
  endfunction

  function automatic logic [DUR_W-1:0] mdl_be_tbe(input be_coef_t coef,
                                                  input logic [DIRTY_W-1:0] dirty);
    return mdl_sat16(mdl_be_raw(coef, dirty));
  endfunction

  function automatic logic [DUR_W-1:0] mdl_be_fallback(input logic [DUR_W-1:0] tbe,
                                                       input logic [FACTOR_W-1:0] factor);
    if (factor == '0) return WAIT_INF;
    return mdl_sat16((longint'(tbe) * longint'(factor)) >> 4);
  endfunction

  // T_x of a context: the core constant, or the L2's TX pass with a = d,
  // b = X_LINE, shift 16 and c = X_FIXED, saturated to 16 bits
  function automatic logic [DUR_W-1:0] mdl_tx(input be_coef_t coef, input int kind,
                                              input logic [DIRTY_W-1:0] dirty);
    if (kind == 0) return coef.x_fixed;
    return mdl_sat16(longint'(mdl_dp(DP_A_W'(dirty), DP_B_W'(coef.x_line), 5'd16,
                                     DP_C_W'(coef.x_fixed))));
  endfunction

  // ===========================================================================
  // Break-even unit, cycle by cycle
  // ===========================================================================
  // Passes of a chain, in issue order
  localparam int PASS_F = 0;
  localparam int PASS_G = 1;
  localparam int PASS_E = 2;
  localparam int PASS_T = 3;
  localparam int PASS_FB = 4;

  // Pipeline slot kinds
  localparam int SLOT_NONE = 0;
  localparam int SLOT_CHAIN = 1;
  localparam int SLOT_CLIENT = 2;

  // Unit state
  logic bs_pending[N_CTX];
  logic bs_inflight[N_CTX];
  logic [DIRTY_W-1:0] bs_dirty[N_CTX];
  logic [DP_R_W-1:0] bs_g[N_CTX];
  logic [DUR_W-1:0] bs_tbe[N_CTX];
  int bs_gen[N_CTX];
  int bs_chain_bank[N_CTX];
  be_coef_t bs_bank[N_BE_BANK][N_BE_KIND];
  int bs_current;
  int bs_rr_core;
  int bs_rr_cluster;
  int bs_rr_client;
  int bs_wait[N_DP_CLIENT];
  logic bs_committed;
  logic bs_first;
  int bs_commits;

  // Pipeline, index 0 issued this cycle, index DP_LATENCY-1 issued five ago
  int bs_slot_kind[DP_LATENCY];
  int bs_slot_ctx[DP_LATENCY];
  int bs_slot_pass[DP_LATENCY];
  logic [DP_R_W-1:0] bs_slot_res[DP_LATENCY];

  // Outputs of the last bs_step call
  logic bs_res_valid;
  int bs_res_ctx;
  logic [DUR_W-1:0] bs_res_tbe;
  logic [DUR_W-1:0] bs_res_fallback;
  logic [DUR_W-1:0] bs_res_tx;
  logic [DUR_W-1:0] bs_res_tbe_ret;
  int bs_res_gen;
  logic [N_DP_CLIENT-1:0] bs_dp_gnt;
  logic [N_DP_CLIENT-1:0] bs_dp_res_valid;
  logic [DP_R_W-1:0] bs_dp_res;
  logic bs_committed_out;

  function automatic void bs_reset();
    for (int x = 0; x < N_CTX; x++) begin
      bs_pending[x]  = 1'b0;
      bs_inflight[x] = 1'b0;
      bs_dirty[x]    = '0;
      bs_g[x]        = '0;
      bs_tbe[x]      = '0;
      bs_gen[x]      = 0;
      bs_chain_bank[x] = 0;
    end
    for (int b = 0; b < N_BE_BANK; b++) for (int k = 0; k < N_BE_KIND; k++) bs_bank[b][k] = '0;
    bs_current      = 0;
    for (int i = 0; i < DP_LATENCY; i++) begin
      bs_slot_kind[i] = SLOT_NONE;
      bs_slot_ctx[i]  = 0;
      bs_slot_pass[i] = 0;
      bs_slot_res[i]  = '0;
    end
    bs_rr_core      = 0;
    bs_rr_cluster   = N_CORE;
    bs_rr_client    = 0;
    for (int k = 0; k < N_DP_CLIENT; k++) bs_wait[k] = 0;
    bs_committed    = 1'b0;
    bs_first        = 1'b1;
    bs_commits      = 0;
    bs_res_valid    = 1'b0;
    bs_dp_gnt       = '0;
    bs_dp_res_valid = '0;
  endfunction

  function automatic logic bs_busy();
    for (int x = 0; x < N_CTX; x++) if (bs_inflight[x]) return 1'b1;
    return 1'b0;
  endfunction

  // A chain counts as in flight up to and including its result cycle
  function automatic logic bs_bank_busy(input int bank);
    for (int x = 0; x < N_CTX; x++) if (bs_inflight[x] && bs_chain_bank[x] == bank) return 1'b1;
    return 1'b0;
  endfunction

  // Set of the kind of a context in the bank its chain runs on
  function automatic be_coef_t bs_chain_set(input int ctx);
    return bs_bank[bs_chain_bank[ctx]][mdl_ctx_kind(ctx)];
  endfunction

  function automatic void bs_load(input int bank, input be_coef_t shadow_core,
                                  input be_coef_t shadow_l2);
    bs_bank[bank][0] = shadow_core;
    bs_bank[bank][1] = shadow_l2;
    bs_current       = bank;
  endfunction

  function automatic logic [DP_R_W-1:0] core_restore(input be_coef_t coef);
    return DP_R_W'(coef.t_restore);
  endfunction

  // Operands of the first pass of a chain: F for a cluster, T for a core
  function automatic logic [DP_R_W-1:0] bs_first_pass(input int ctx);
    be_coef_t coef;
    coef = bs_chain_set(ctx);
    if (ctx >= N_CORE) return mdl_dp(DP_A_W'(bs_dirty[ctx]), DP_B_W'(coef.c_line), 5'd0, '0);
    return mdl_dp(DP_A_W'(coef.e_fixed), coef.recip, 5'd16, DP_C_W'(coef.t_restore));
  endfunction

  function automatic logic [DP_R_W-1:0] bs_next_pass(
      input int ctx, input int pass, input logic [DP_R_W-1:0] prev,
      input logic [N_BE_KIND-1:0][FACTOR_W-1:0] factor);
    be_coef_t coef;
    logic [FACTOR_W-1:0] kind_factor;
    coef = bs_chain_set(ctx);
    kind_factor = factor[mdl_ctx_kind(ctx)];
    case (pass)
      PASS_G: return mdl_dp(DP_A_W'(prev), coef.k_tick, 5'd28, DP_C_W'(coef.t_restore));
      PASS_E: return mdl_dp(DP_A_W'(bs_dirty[ctx]), coef.e_line, 5'd8, DP_C_W'(coef.e_fixed));
      PASS_T: return mdl_dp(DP_A_W'(prev), coef.recip, 5'd16, bs_g[ctx]);
      // The FB slot carries the final fallback, so the factor-0 case rides with it
      default: begin
        if (kind_factor == '0) return DP_R_W'(WAIT_INF);
        return DP_R_W'(mdl_sat16(
            longint'(mdl_dp(DP_A_W'(bs_tbe[ctx]), DP_B_W'(kind_factor), 5'd4, '0))
        ));
      end
    endcase
  endfunction

  // One cycle of the unit. Inputs are the port values in the cycle; outputs
  // land in the bs_res_*, bs_dp_* and bs_committed_out variables.
  function automatic void bs_step(
      input logic req, input int req_ctx, input logic commit, input be_coef_t shadow_core,
      input be_coef_t shadow_l2, input logic [N_CLUSTER-1:0][DIRTY_W-1:0] dirty,
      input logic [N_BE_KIND-1:0][FACTOR_W-1:0] factor, input logic [N_DP_CLIENT-1:0] dp_req,
      input dp_op_t dp_op0, input dp_op_t dp_op1);
    int                  done_kind;
    int                  done_ctx;
    int                  done_pass;
    logic   [DP_R_W-1:0] done_res;
    be_coef_t            done_coef;
    int                  issue_kind;
    int                  issue_ctx;
    int                  issue_pass;
    logic   [DP_R_W-1:0] issue_res;
    logic                waiting;
    logic                load;
    logic                req_merges;
    logic                urgent;
    dp_op_t              op;

    // Outputs from the registered state of this cycle
    done_kind        = bs_slot_kind[DP_LATENCY-1];
    done_ctx         = bs_slot_ctx[DP_LATENCY-1];
    done_pass        = bs_slot_pass[DP_LATENCY-1];
    done_res         = bs_slot_res[DP_LATENCY-1];
    bs_committed_out = bs_committed;
    bs_res_valid     = 1'b0;
    bs_res_ctx       = 0;
    bs_res_tbe       = '0;
    bs_res_fallback  = '0;
    bs_res_tx        = '0;
    bs_res_tbe_ret   = '0;
    bs_res_gen       = 0;
    bs_dp_gnt        = '0;
    bs_dp_res_valid  = '0;
    bs_dp_res        = '0;
    if (done_kind == SLOT_CLIENT) begin
      bs_dp_res_valid[done_ctx] = 1'b1;
      bs_dp_res                 = done_res;
    end

    // A waiting commit loads the other bank once no chain in flight runs on it
    waiting = commit && !bs_committed;
    load = waiting && !bs_bank_busy(N_BE_BANK - 1 - bs_current);
    req_merges = req && bs_pending[req_ctx];

    // Issue, by priority
    issue_kind = SLOT_NONE;
    issue_ctx = 0;
    issue_pass = 0;
    issue_res = '0;
    if (done_kind == SLOT_CHAIN) begin
      if (done_pass == PASS_FB) begin
        bs_res_valid    = 1'b1;
        bs_res_ctx      = done_ctx;
        bs_res_tbe      = bs_tbe[done_ctx];
        bs_res_fallback = DUR_W'(done_res);
        done_coef       = bs_chain_set(done_ctx);
        bs_res_tx       = mdl_tx(done_coef, mdl_ctx_kind(done_ctx), bs_dirty[done_ctx]);
        bs_res_tbe_ret  = done_coef.t_be_ret;
        bs_res_gen      = bs_gen[done_ctx];
      end else begin
        issue_kind = SLOT_CHAIN;
        issue_ctx  = done_ctx;
        issue_pass = (done_ctx < N_CORE) ? PASS_FB : done_pass + 1;
        if (done_pass == PASS_G) bs_g[done_ctx] = done_res;
        if (done_pass == PASS_T) bs_tbe[done_ctx] = mdl_sat16(longint'(done_res));
      end
    end
    if (issue_kind == SLOT_CHAIN) issue_res = bs_next_pass(issue_ctx, issue_pass, done_res, factor);
    // A client that has waited CLIENT_WAIT cycles goes ahead of new chains
    urgent = 1'b0;
    for (int k = 0; k < N_DP_CLIENT; k++) if (dp_req[k] && bs_wait[k] >= CLIENT_WAIT) urgent = 1'b1;
    // A commit never holds off a start
    if (issue_kind == SLOT_NONE && !urgent) begin
      for (int i = 0; i < N_CLUSTER && issue_kind == SLOT_NONE; i++) begin
        int x;
        x = N_CORE + (bs_rr_cluster - N_CORE + i) % N_CLUSTER;
        if (bs_pending[x] && !bs_inflight[x]) begin
          issue_kind = SLOT_CHAIN;
          issue_ctx = x;
          bs_rr_cluster = N_CORE + (x - N_CORE + 1) % N_CLUSTER;
        end
      end
      for (int i = 0; i < N_CORE && issue_kind == SLOT_NONE; i++) begin
        int x;
        x = (bs_rr_core + i) % N_CORE;
        if (bs_pending[x] && !bs_inflight[x]) begin
          issue_kind = SLOT_CHAIN;
          issue_ctx  = x;
          bs_rr_core = (x + 1) % N_CORE;
        end
      end
      if (issue_kind == SLOT_CHAIN) begin
        bs_pending[issue_ctx]  = 1'b0;
        bs_inflight[issue_ctx] = 1'b1;
        bs_dirty[issue_ctx]    = mdl_ctx_dirty(issue_ctx, dirty);
        bs_gen[issue_ctx]      = bs_commits;
        bs_chain_bank[issue_ctx] = bs_current;
        issue_pass             = (issue_ctx >= N_CORE) ? PASS_F : PASS_T;
        issue_res              = bs_first_pass(issue_ctx);
        if (issue_ctx < N_CORE) bs_g[issue_ctx] = core_restore(bs_chain_set(issue_ctx));
      end
    end
    if (issue_kind == SLOT_NONE) begin
      for (int i = 0; i < N_DP_CLIENT && issue_kind == SLOT_NONE; i++) begin
        int k;
        k = (bs_rr_client + i) % N_DP_CLIENT;
        if (dp_req[k] && (!urgent || bs_wait[k] >= CLIENT_WAIT)) begin
          issue_kind = SLOT_CLIENT;
          issue_ctx = k;
          op = (k == 0) ? dp_op0 : dp_op1;
          issue_res = mdl_dp(op.a, op.b, op.shift, op.c);
          bs_dp_gnt[k] = 1'b1;
          bs_rr_client = (k + 1) % N_DP_CLIENT;
        end
      end
    end

    // A core chain's T pass result is its break-even time
    if (issue_kind == SLOT_CHAIN && issue_pass == PASS_T && issue_ctx < N_CORE)
      bs_tbe[issue_ctx] = mdl_sat16(longint'(issue_res));

    // State updates at the end of the cycle
    for (int k = 0; k < N_DP_CLIENT; k++) bs_wait[k] = (dp_req[k] && !bs_dp_gnt[k]) ? bs_wait[k] + 1 : 0;
    if (bs_res_valid) bs_inflight[bs_res_ctx] = 1'b0;
    if (req && !req_merges) bs_pending[req_ctx] = 1'b1;
    for (int i = DP_LATENCY - 1; i > 0; i--) begin
      bs_slot_kind[i] = bs_slot_kind[i-1];
      bs_slot_ctx[i]  = bs_slot_ctx[i-1];
      bs_slot_pass[i] = bs_slot_pass[i-1];
      bs_slot_res[i]  = bs_slot_res[i-1];
    end
    bs_slot_kind[0] = issue_kind;
    bs_slot_ctx[0]  = issue_ctx;
    bs_slot_pass[0] = issue_pass;
    bs_slot_res[0]  = issue_res;
    // The loaded bank is current from the next cycle. The first cycle after
    // reset loads the shadow sets without a pulse.
    bs_committed    = load;
    if (load || bs_first) bs_load(N_BE_BANK - 1 - bs_current, shadow_core, shadow_l2);
    if (load) bs_commits = bs_commits + 1;
    bs_first = 1'b0;
  endfunction

  // ===========================================================================
  // Idle monitor: bins, history, duration rings and storm counters
  // ===========================================================================
  logic [DUR_W-1:0] im_ring[N_CTX][RING_MAX];
  logic [20:0] im_sum[N_CTX];
  int im_ptr[N_CTX];
  logic im_full[N_CTX];
  logic [HIST_W-1:0] im_hist[N_CTX];
  logic [7:0] im_count[N_CTX];
  logic im_demoted[N_CTX];
  int im_len;
  int im_interval_ticks;

  function automatic int im_ring_len(input logic [1:0] ma_len);
    case (ma_len)
      2'd0: return 8;
      2'd1: return 16;
      default: return 32;
    endcase
  endfunction

  function automatic int im_log2(input int n);
    return (n == 8) ? 3 : (n == 16) ? 4 : 5;
  endfunction

  function automatic void im_restart();
    for (int x = 0; x < N_CTX; x++) begin
      im_sum[x]  = '0;
      im_ptr[x]  = 0;
      im_full[x] = 1'b0;
    end
  endfunction

  function automatic void im_reset(input logic [1:0] ma_len);
    im_restart();
    for (int x = 0; x < N_CTX; x++) begin
      im_hist[x]    = '0;
      im_count[x]   = '0;
      im_demoted[x] = 1'b0;
    end
    im_len = im_ring_len(ma_len);
    im_interval_ticks = 0;
  endfunction

  // A new N restarts every ring; a code that keeps N does not
  function automatic void im_set_len(input logic [1:0] ma_len);
    if (im_ring_len(ma_len) != im_len) begin
      im_len = im_ring_len(ma_len);
      im_restart();
    end
  endfunction

  function automatic logic [DUR_W-1:0] im_duration(input logic [TICK_W-1:0] t_entry,
                                                   input logic [TICK_W-1:0] t_exit);
    logic [TICK_W-1:0] diff;
    diff = t_exit - t_entry;
    return mdl_sat16(longint'(diff));
  endfunction

  function automatic logic [BIN_W-1:0] im_bin(input logic [DUR_W-1:0] dur,
                                              input logic [N_BIN-2:0][DUR_W-1:0] edges);
    for (int b = 0; b < N_BIN - 1; b++) if (dur < edges[b]) return BIN_W'(b);
    return BIN_W'(N_BIN - 1);
  endfunction

  // Exit with a kept duration: returns the bin and updates history and ring
  function automatic logic [BIN_W-1:0] im_exit(input int ctx, input logic [DUR_W-1:0] dur,
                                               input logic [N_BIN-2:0][DUR_W-1:0] edges);
    logic [BIN_W-1:0] bin;
    bin = im_bin(dur, edges);
    im_hist[ctx] = {im_hist[ctx][HIST_W-BIN_W-1:0], bin};
    if (im_full[ctx]) im_sum[ctx] = im_sum[ctx] - 21'(im_ring[ctx][im_ptr[ctx]]) + 21'(dur);
    else im_sum[ctx] = im_sum[ctx] + 21'(dur);
    im_ring[ctx][im_ptr[ctx]] = dur;
    im_ptr[ctx] = (im_ptr[ctx] + 1) % im_len;
    if (im_ptr[ctx] == 0) im_full[ctx] = 1'b1;
    return bin;
  endfunction

  function automatic logic [DUR_W-1:0] im_ma(input int ctx);
    return DUR_W'(im_sum[ctx] >> im_log2(im_len));
  endfunction

  // Entry: counts toward the storm interval
  function automatic void im_entry(input int ctx);
    if (im_count[ctx] != 8'hFF) im_count[ctx] = im_count[ctx] + 8'd1;
  endfunction

  function automatic void im_interval_end(input logic [7:0] thresh);
    for (int x = 0; x < N_CTX; x++) begin
      im_demoted[x] = (im_count[x] >= thresh);
      im_count[x]   = '0;
    end
  endfunction

  // Next idle flag of a core context from the inputs of the cycle
  function automatic logic im_core_flag(input logic flag, input logic idle, input logic awake,
                                        input logic wake);
    if (flag) return !(wake || (!idle && awake));
    return idle && awake && !wake;
  endfunction

  // A core is off for its cluster when it is down in this cycle and the one
  // before, with no wake
  function automatic logic im_core_off(input logic wake, input logic down, input logic down_q);
    return !wake && down && down_q;
  endfunction

  // Next cluster idle flags from the next core flags, the off levels, the
  // flags of this cycle and the wake and awake levels of each L2. With all
  // four cores off, only an awake L2 starts an event.
  function automatic logic [N_CLUSTER-1:0] im_cluster_idle(
      input logic [N_CORE-1:0] flag, input logic [N_CORE-1:0] off,
      input logic [N_CLUSTER-1:0] cluster_q, input logic [N_CLUSTER-1:0] l2_wake,
      input logic [N_CLUSTER-1:0] l2_awake);
    logic [N_CLUSTER-1:0] idle;
    logic                 not_off;
    for (int k = 0; k < N_CLUSTER; k++) begin
      idle[k] = !l2_wake[k];
      not_off = 1'b0;
      for (int c = CORES_PER_CLUSTER * k; c < CORES_PER_CLUSTER * (k + 1); c++) begin
        if (!flag[c] && !off[c]) idle[k] = 1'b0;
        if (!off[c]) not_off = 1'b1;
      end
      if (!(cluster_q[k] || not_off || l2_awake[k])) idle[k] = 1'b0;
    end
    return idle;
  endfunction

  // One tick of the storm interval counter; returns 1 when the interval ends
  function automatic logic im_tick(input logic [DUR_W-1:0] interval, input logic [7:0] thresh);
    im_interval_ticks = im_interval_ticks + 1;
    if (im_interval_ticks >= int'(interval)) begin
      im_interval_ticks = 0;
      im_interval_end(thresh);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Predictor: pattern table, prediction and decision
  // ===========================================================================
  localparam int ENTRY_W = BIN_W + CONF_W;

  logic [ENTRY_W-1:0] pt_table[N_CLUSTER][TABLE_DEPTH];

  function automatic int mdl_ctx_cluster(input int ctx);
    return (ctx >= N_CORE) ? ctx - N_CORE : ctx / CORES_PER_CLUSTER;
  endfunction

  function automatic void pt_clear();
    for (int k = 0; k < N_CLUSTER; k++) for (int h = 0; h < TABLE_DEPTH; h++) pt_table[k][h] = '0;
  endfunction

  function automatic logic [ENTRY_W-1:0] pt_read(input int ctx, input logic [HIST_W-1:0] hist);
    return pt_table[mdl_ctx_cluster(ctx)][hist];
  endfunction

  // New entry from the record read at entry and the actual bin
  function automatic logic [ENTRY_W-1:0] pt_trained(input logic [ENTRY_W-1:0] record,
                                                    input logic [BIN_W-1:0] actual);
    logic [ BIN_W-1:0] pb;
    logic [CONF_W-1:0] pc;
    pb = record[ENTRY_W-1:CONF_W];
    pc = record[CONF_W-1:0];
    if (actual == pb) return {pb, (pc == 2'd3) ? 2'd3 : pc + 2'd1};
    if (pc != 2'd0) return {pb, pc - 2'd1};
    return {actual, 2'd0};
  endfunction

  function automatic void pt_train(input int ctx, input logic [HIST_W-1:0] hist,
                                   input logic [ENTRY_W-1:0] record,
                                   input logic [BIN_W-1:0] actual);
    pt_table[mdl_ctx_cluster(ctx)][hist] = pt_trained(record, actual);
  endfunction

  function automatic logic mdl_uses_be(input logic [MODE_W-1:0] mode);
    return mode == MODE_MAVG || mode == MODE_TABLE;
  endfunction

  // Wait of the modes that decide without break-even
  function automatic logic [DUR_W-1:0] mdl_mode_wait(
      input logic [MODE_W-1:0] mode, input logic [DUR_W-1:0] fixed_delay, input logic demoted);
    case (mode)
      MODE_ALWAYS: return '0;
      MODE_FIXED: return fixed_delay;
      MODE_STORM: return demoted ? WAIT_INF : '0;
      default: return WAIT_INF;
    endcase
  endfunction

  // Remaining time of a timer, signed 32-bit, clamped to 0 and 65535
  function automatic logic [DUR_W-1:0] mdl_remaining(input logic [TICK_W-1:0] deadline,
                                                     input logic [TICK_W-1:0] now);
    logic signed [TICK_W-1:0] diff;
    diff = $signed(deadline - now);
    if (diff <= 0) return '0;
    if (diff > SAT16) return WAIT_INF;
    return DUR_W'(diff);
  endfunction

  // Prediction of an entry in modes 4 and 5: bit 16 is presence, [15:0] the value
  function automatic logic [DUR_W:0] mdl_predict(
      input logic [MODE_W-1:0] mode, input int ctx, input logic [DUR_W-1:0] ma,
      input logic ma_valid, input logic [ENTRY_W-1:0] record, input logic [CONF_W-1:0] conf_thresh,
      input logic [N_BIN-2:0][DUR_W-1:0] edges, input logic [N_CORE-1:0] arm,
      input logic [N_CORE-1:0][TICK_W-1:0] deadline, input logic [TICK_W-1:0] now);
    logic             present;
    logic [DUR_W-1:0] value;
    logic [BIN_W-1:0] pb;
    int               armed;
    int               first;
    logic [DUR_W-1:0] least;

    // Base prediction
    present = ma_valid;
    value   = ma;
    pb      = record[ENTRY_W-1:CONF_W];
    if (mode == MODE_TABLE && record[CONF_W-1:0] >= conf_thresh) begin
      present = 1'b1;
      value   = (pb == '0) ? '0 : edges[pb-1];
    end
    if (!present) value = '0;

    // Timer override
    if (ctx < N_CORE) begin
      if (arm[ctx]) return {1'b1, mdl_remaining(deadline[ctx], now)};
      return {present, value};
    end
    first = (ctx - N_CORE) * CORES_PER_CLUSTER;
    armed = 0;
    least = WAIT_INF;
    for (int i = first; i < first + CORES_PER_CLUSTER; i++) begin
      if (arm[i]) begin
        armed = armed + 1;
        if (mdl_remaining(deadline[i], now) < least) least = mdl_remaining(deadline[i], now);
      end
    end
    if (armed == CORES_PER_CLUSTER) return {1'b1, least};
    if (armed == 0 || !present) return {present, value};
    return {1'b1, (least < value) ? least : value};
  endfunction

  // An event is live while its context is idle and still carries the event's tag
  function automatic logic mdl_live(input logic ctx_idle, input evt_tag_t ctx_tag,
                                    input evt_tag_t event_tag);
    return ctx_idle && (ctx_tag == event_tag);
  endfunction

  function automatic logic [DUR_W-1:0] mdl_decide(input logic [DUR_W:0] prediction,
                                                  input logic [DUR_W-1:0] tbe,
                                                  input logic [DUR_W-1:0] fallback);
    if (prediction[DUR_W] && prediction[DUR_W-1:0] >= tbe) return '0;
    return fallback;
  endfunction

  // ===========================================================================
  // Table-mode decision and chooser
  // ===========================================================================
  localparam int SCORE_W = 12;
  localparam int SCORE_MIN = -2048;
  localparam int SCORE_MAX = 2047;
  localparam int SCORE_TRUST = 1;

  typedef logic signed [SCORE_W-1:0] score_t;

  // Decision cases of a table-mode entry
  typedef int table_case_e;
  localparam table_case_e CASE_A = 0;
  localparam table_case_e CASE_B = 1;
  localparam table_case_e CASE_C = 2;
  localparam table_case_e CASE_D = 3;
  localparam table_case_e CASE_E = 4;

  // Break-even status of the current event
  typedef logic [1:0] be_status_e;
  localparam be_status_e BE_NONE = 2'd0;
  localparam be_status_e BE_AWAITED = 2'd1;
  localparam be_status_e BE_HELD = 2'd2;

  // Wait source of a table-mode register
  typedef int wait_src_e;
  localparam wait_src_e SRC_ZERO = 0;
  localparam wait_src_e SRC_FIXED = 1;
  localparam wait_src_e SRC_INF = 2;

  typedef struct packed {
    score_t     s;
    logic       h;
    logic [1:0] b;
    logic       g;
  } chooser_t;

  function automatic chooser_t mdl_chooser_reset();
    chooser_t c;
    c.s = '0;
    c.h = 1'b0;
    c.b = BE_NONE;
    c.g = 1'b0;
    return c;
  endfunction

  function automatic logic mdl_trusted(input score_t s, input logic h);
    return int'(s) >= SCORE_TRUST && !h;
  endfunction

  function automatic logic mdl_table_gate(input logic [DUR_W:0] prediction,
                                          input logic [DUR_W-1:0] tbe);
    return prediction[DUR_W] && prediction[DUR_W-1:0] >= tbe;
  endfunction

  // Case of a table-mode entry from P, the exact bit and the trust in e + 2
  function automatic table_case_e mdl_case_of(input logic [DUR_W:0] prediction, input logic exact,
                                              input logic trusted);
    logic positive;
    positive = prediction[DUR_W] && prediction[DUR_W-1:0] != '0;
    if (exact) return positive ? CASE_A : CASE_E;
    if (!positive) return CASE_B;
    return trusted ? CASE_C : CASE_D;
  endfunction

  function automatic table_case_e mdl_chooser_case(input logic [DUR_W:0] prediction,
                                                   input logic exact, input chooser_t c);
    return mdl_case_of(prediction, exact, mdl_trusted(c.s, c.h));
  endfunction

  function automatic logic mdl_case_requests(input table_case_e c);
    return c == CASE_A || c == CASE_C || c == CASE_D;
  endfunction

  // Cases A and C wait for the result; B, D and E are ready at once
  function automatic logic mdl_case_waits(input table_case_e c);
    return c == CASE_A || c == CASE_C;
  endfunction

  // Wait source once T_be is known (cases A and C) or at once (B, D and E)
  function automatic wait_src_e mdl_table_src(
      input table_case_e c, input logic [DUR_W:0] prediction, input logic [DUR_W-1:0] tbe);
    case (c)
      CASE_A: return mdl_table_gate(prediction, tbe) ? SRC_ZERO : SRC_INF;
      CASE_C: return mdl_table_gate(prediction, tbe) ? SRC_ZERO : SRC_FIXED;
      CASE_E: return SRC_INF;
      default: return SRC_FIXED;
    endcase
  endfunction

  function automatic logic [DUR_W-1:0] mdl_src_wait(input wait_src_e src,
                                                    input logic [DUR_W-1:0] fixed_delay);
    case (src)
      SRC_ZERO: return '0;
      SRC_INF: return WAIT_INF;
      default: return fixed_delay;
    endcase
  endfunction

  // Live entry written in e + 2, any mode
  function automatic chooser_t mdl_chooser_entry(input chooser_t c, input logic table_mode,
                                                 input table_case_e tcase);
    c.b = (table_mode && tcase == CASE_D) ? BE_AWAITED : BE_NONE;
    c.g = 1'b0;
    return c;
  endfunction

  // Result taken by a waiting table-mode register or by an awaited status;
  // the caller keeps T_be in the value field
  function automatic chooser_t mdl_chooser_result(
      input chooser_t c, input logic [DUR_W:0] prediction, input logic [DUR_W-1:0] tbe);
    c.g = mdl_table_gate(prediction, tbe);
    c.b = BE_HELD;
    return c;
  endfunction

  // Saving of gating at once over the fixed delay, section Score, with the
  // short bit before the exit
  function automatic int mdl_saving(input logic [DUR_W-1:0] dur, input logic [DUR_W-1:0] tbe,
                                    input logic [DUR_W-1:0] fixed_delay, input logic h);
    int d;
    d = (dur > fixed_delay) ? int'(fixed_delay) : int'(dur) - int'(tbe);
    if (h && d > 0) d = 0;
    return d;
  endfunction

  function automatic score_t mdl_score_add(input score_t s, input int d);
    int sum;
    sum = int'(s) + d;
    if (sum > SCORE_MAX) sum = SCORE_MAX;
    if (sum < SCORE_MIN) sum = SCORE_MIN;
    return score_t'(sum);
  endfunction

  // Whether the exit of the event scores it
  function automatic logic mdl_chooser_scored(input chooser_t c, input logic exact);
    return c.b == BE_HELD && c.g && !exact;
  endfunction

  // Exit of the context: tbe is the value field, exact the register's bit
  function automatic chooser_t mdl_chooser_exit(input chooser_t c, input logic [DUR_W-1:0] tbe,
                                                input logic exact, input logic [DUR_W-1:0] dur,
                                                input logic [DUR_W-1:0] fixed_delay);
    if (mdl_chooser_scored(c, exact)) c.s = mdl_score_add(c.s, mdl_saving(dur, tbe, fixed_delay, c.h));
    if (c.b == BE_HELD) c.h = dur < tbe;
    c.b = BE_NONE;
    c.g = 1'b0;
    return c;
  endfunction

  // ===========================================================================
  // Chooser known as a set
  // ===========================================================================
  // Where the model cannot tell which of several outcomes took place, it
  // keeps, for each value of h, the interval of scores that may hold. An
  // interval can only grow, so the set contains every reachable state.
  typedef struct packed {
    logic   ok0;
    score_t lo0;
    score_t hi0;
    logic   ok1;
    score_t lo1;
    score_t hi1;
  } chooser_set_t;

  function automatic chooser_set_t mdl_set_none();
    chooser_set_t c;
    c = '0;
    return c;
  endfunction

  function automatic chooser_set_t mdl_set_one(input score_t s, input logic h);
    chooser_set_t c;
    c = '0;
    if (h) begin
      c.ok1 = 1'b1;
      c.lo1 = s;
      c.hi1 = s;
    end else begin
      c.ok0 = 1'b1;
      c.lo0 = s;
      c.hi0 = s;
    end
    return c;
  endfunction

  function automatic chooser_set_t mdl_set_init();
    return mdl_set_one('0, 1'b0);
  endfunction

  function automatic logic mdl_set_empty(input chooser_set_t c);
    return !c.ok0 && !c.ok1;
  endfunction

  // Interval lo to hi added to the slot of h
  function automatic chooser_set_t mdl_set_add(input chooser_set_t c, input logic h,
                                               input score_t lo, input score_t hi);
    if (h) begin
      if (!c.ok1) begin
        c.lo1 = lo;
        c.hi1 = hi;
      end else begin
        if (lo < c.lo1) c.lo1 = lo;
        if (hi > c.hi1) c.hi1 = hi;
      end
      c.ok1 = 1'b1;
    end else begin
      if (!c.ok0) begin
        c.lo0 = lo;
        c.hi0 = hi;
      end else begin
        if (lo < c.lo0) c.lo0 = lo;
        if (hi > c.hi0) c.hi0 = hi;
      end
      c.ok0 = 1'b1;
    end
    return c;
  endfunction

  function automatic chooser_set_t mdl_set_union(input chooser_set_t a, input chooser_set_t b);
    if (b.ok0) a = mdl_set_add(a, 1'b0, b.lo0, b.hi0);
    if (b.ok1) a = mdl_set_add(a, 1'b1, b.lo1, b.hi1);
    return a;
  endfunction

  function automatic logic mdl_set_has_init(input chooser_set_t c);
    return c.ok0 && c.lo0 <= 0 && c.hi0 >= 0;
  endfunction

  function automatic logic mdl_set_may_trust(input chooser_set_t c);
    return c.ok0 && int'(c.hi0) >= SCORE_TRUST;
  endfunction

  function automatic logic mdl_set_may_untrust(input chooser_set_t c);
    return c.ok1 || (c.ok0 && int'(c.lo0) < SCORE_TRUST);
  endfunction

  // The trusted part (1) or the untrusted part (0) of a set
  function automatic chooser_set_t mdl_set_part(input chooser_set_t c, input logic trusted);
    chooser_set_t p;
    p = mdl_set_none();
    if (trusted) begin
      if (mdl_set_may_trust(c))
        p = mdl_set_add(p, 1'b0, (int'(c.lo0) < SCORE_TRUST) ? score_t'(SCORE_TRUST) : c.lo0,
                        c.hi0);
    end else begin
      if (c.ok1) p = mdl_set_add(p, 1'b1, c.lo1, c.hi1);
      if (c.ok0 && int'(c.lo0) < SCORE_TRUST)
        p = mdl_set_add(p, 1'b0, c.lo0,
                        (int'(c.hi0) >= SCORE_TRUST) ? score_t'(SCORE_TRUST - 1) : c.hi0);
    end
    return p;
  endfunction

  // States that the exit with a held T_be leads to from every state of a set
  function automatic chooser_set_t mdl_set_exit(
      input chooser_set_t c, input logic scored, input logic [DUR_W-1:0] dur,
      input logic [DUR_W-1:0] tbe, input logic [DUR_W-1:0] fixed_delay);
    chooser_set_t n;
    logic         h_new;
    int           d;
    n     = mdl_set_none();
    h_new = dur < tbe;
    if (c.ok0) begin
      d = scored ? mdl_saving(dur, tbe, fixed_delay, 1'b0) : 0;
      n = mdl_set_add(n, h_new, mdl_score_add(c.lo0, d), mdl_score_add(c.hi0, d));
    end
    if (c.ok1) begin
      d = scored ? mdl_saving(dur, tbe, fixed_delay, 1'b1) : 0;
      n = mdl_set_add(n, h_new, mdl_score_add(c.lo1, d), mdl_score_add(c.hi1, d));
    end
    return n;
  endfunction

  function automatic string mdl_set_text(input chooser_set_t c);
    string t;
    t = "";
    if (c.ok0) t = {t, $sformatf(" h0 s %0d..%0d", c.lo0, c.hi0)};
    if (c.ok1) t = {t, $sformatf(" h1 s %0d..%0d", c.lo1, c.hi1)};
    return t;
  endfunction

  // ===========================================================================
  // Retention decision
  // ===========================================================================
  // Firmware fields of RET_CTRL, per kind (0 core, 1 L2)
  typedef struct packed {
    logic [N_BE_KIND-1:0]            en;
    logic [N_BE_KIND-1:0]            deep;
    logic [N_BE_KIND-1:0][3:0]       promo_shift;
    logic [N_BE_KIND-1:0]            promo_dis;
    logic [N_BE_KIND-1:0][DUR_W-1:0] promo;
  } ret_cfg_t;

  // Outcome of one decision: pre-flush wait, depth (1 = OFF) and promotion wait
  typedef struct packed {
    logic [DUR_W-1:0] wait_ticks;
    logic             deep;
    logic [DUR_W-1:0] promo;
  } ret_dec_t;

  localparam logic [31:0] RET_CTRL_RESET = 32'h0000_2230;
  localparam logic [31:0] RET_PROMO_RESET = 32'h0400_0200;

  function automatic ret_cfg_t mdl_ret_cfg(input logic [31:0] ret_ctrl,
                                           input logic [31:0] ret_promo);
    ret_cfg_t c;
    c.en[0]          = ret_ctrl[0];
    c.en[1]          = ret_ctrl[1];
    c.deep[0]        = ret_ctrl[4];
    c.deep[1]        = ret_ctrl[5];
    c.promo_shift[0] = ret_ctrl[11:8];
    c.promo_shift[1] = ret_ctrl[15:12];
    c.promo_dis[0]   = ret_ctrl[16];
    c.promo_dis[1]   = ret_ctrl[17];
    c.promo[0]       = ret_promo[15:0];
    c.promo[1]       = ret_promo[31:16];
    return c;
  endfunction

  function automatic logic [31:0] mdl_ret_ctrl_word(input ret_cfg_t c);
    return {14'h0, c.promo_dis[1], c.promo_dis[0], c.promo_shift[1], c.promo_shift[0], 2'b00,
            c.deep[1], c.deep[0], 2'b00, c.en[1], c.en[0]};
  endfunction

  // Fallback wait before R: the fallback pass with T_be_ret as operand a
  function automatic logic [DUR_W-1:0] mdl_fr(input logic [DUR_W-1:0] tbe_ret,
                                              input logic [FACTOR_W-1:0] factor);
    return mdl_be_fallback(tbe_ret, factor);
  endfunction

  // Promotion wait from T_x, or never with the disable bit
  function automatic logic [DUR_W-1:0] mdl_pw(input logic [DUR_W-1:0] tx, input logic [3:0] shift,
                                              input logic dis);
    if (dis) return WAIT_INF;
    return mdl_sat16(longint'(tx) << shift);
  endfunction

  // Fields of one kind, selected with constant indices for Icarus
  function automatic logic mdl_ret_en(input ret_cfg_t c, input int kind);
    return (kind == 0) ? c.en[0] : c.en[1];
  endfunction

  function automatic logic mdl_ret_deep(input ret_cfg_t c, input int kind);
    return (kind == 0) ? c.deep[0] : c.deep[1];
  endfunction

  function automatic logic [3:0] mdl_ret_shift(input ret_cfg_t c, input int kind);
    return (kind == 0) ? c.promo_shift[0] : c.promo_shift[1];
  endfunction

  function automatic logic mdl_ret_dis(input ret_cfg_t c, input int kind);
    return (kind == 0) ? c.promo_dis[0] : c.promo_dis[1];
  endfunction

  function automatic logic [DUR_W-1:0] mdl_pc(input ret_cfg_t c, input int kind);
    if (mdl_ret_dis(c, kind)) return WAIT_INF;
    return (kind == 0) ? c.promo[0] : c.promo[1];
  endfunction

  // Decision of one entry. prediction is {present, P} after the timer
  // override, tcase the table case (mode 5), wait10 the wait of release 1.0
  // for the mode (modes 0 to 3 and reserved codes). tbe, tx, tbe_ret and fr
  // come from the context's result, or are unused where the mode does not
  // wait for it.
  function automatic ret_dec_t mdl_ret_decide(
      input logic [MODE_W-1:0] mode, input int kind, input ret_cfg_t c, input logic en,
      input logic [DUR_W:0] prediction, input table_case_e tcase, input logic [DUR_W-1:0] tbe,
      input logic [DUR_W-1:0] tx, input logic [DUR_W-1:0] tbe_ret, input logic [DUR_W-1:0] fr,
      input logic [DUR_W-1:0] fallback, input logic [DUR_W-1:0] fixed_delay,
      input logic [DUR_W-1:0] wait10);
    ret_dec_t         r;
    logic             present;
    logic [DUR_W-1:0] p;
    logic [DUR_W-1:0] pw;
    logic [DUR_W-1:0] pc;
    present = prediction[DUR_W];
    p       = prediction[DUR_W-1:0];
    pw      = mdl_pw(tx, mdl_ret_shift(c, kind), mdl_ret_dis(c, kind));
    pc      = mdl_pc(c, kind);
    r.promo = WAIT_INF;
    r.deep  = 1'b1;

    // R disabled: release 1.0
    if (!en) begin
      case (mode)
        MODE_MAVG:  r.wait_ticks = mdl_decide(prediction, tbe, fallback);
        MODE_TABLE: r.wait_ticks = mdl_src_wait(mdl_table_src(tcase, prediction, tbe), fixed_delay);
        default:    r.wait_ticks = wait10;
      endcase
      return r;
    end

    case (mode)
      MODE_MAVG: begin
        if (present && p >= tbe && p >= tx) begin
          r.wait_ticks = '0;
          r.deep       = 1'b1;
        end else if (present && p >= tbe_ret) begin
          r.wait_ticks = '0;
          r.deep       = 1'b0;
          r.promo      = pw;
        end else begin
          r.wait_ticks = fr;
          r.deep       = 1'b0;
          r.promo      = pw;
        end
      end
      MODE_TABLE: begin
        r.deep = 1'b0;
        case (tcase)
          CASE_A, CASE_C: begin
            r.promo = pw;
            if (present && p >= tbe && p >= tx) begin
              r.wait_ticks = '0;
              r.deep       = 1'b1;
            end else if (present && p >= tbe_ret) begin
              r.wait_ticks = '0;
            end else begin
              r.wait_ticks = (tcase == CASE_A) ? WAIT_INF : fixed_delay;
            end
          end
          CASE_E: begin
            r.wait_ticks = WAIT_INF;
            r.promo      = (kind == 0) ? pw : pc;
          end
          default: begin
            r.wait_ticks = fixed_delay;
            r.promo      = (kind == 0) ? pw : pc;
          end
        endcase
      end
      default: begin
        r.wait_ticks = wait10;
        r.deep       = mdl_ret_deep(c, kind);
        r.promo      = pc;
      end
    endcase
    return r;
  endfunction

  // Cluster promotion raises a core's depth to at least its L2's
  function automatic logic mdl_promote_deep(input logic core_deep, input logic l2_deep);
    return core_deep | l2_deep;
  endfunction

  // Example coefficient sets shared by the unit testbenches
  function automatic be_coef_t mdl_example_core_set();
    be_coef_t c;
    c.e_fixed   = 24'h000800;
    c.e_line    = 16'h0100;
    c.recip     = 16'h0200;
    c.c_line    = 8'h10;
    c.k_tick    = 16'h8889;
    c.t_restore = 16'h0004;
    c.t_be_ret  = 16'h0004;
    c.x_fixed   = 16'h0040;
    c.x_line    = 16'h0000;
    return c;
  endfunction

  function automatic be_coef_t mdl_example_l2_set();
    be_coef_t c;
    c.e_fixed   = 24'h004000;
    c.e_line    = 16'h0180;
    c.recip     = 16'h0100;
    c.c_line    = 8'h40;
    c.k_tick    = 16'h8889;
    c.t_restore = 16'h0010;
    c.t_be_ret  = 16'h0010;
    c.x_fixed   = 16'h0100;
    c.x_line    = 16'h0100;
    return c;
  endfunction

endpackage
