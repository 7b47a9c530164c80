// =============================================================================
// tb_domain_seq.sv : sequencer chain testbench with domain models
// =============================================================================

module tb_domain_seq;
  import pnc_pkg::*;

  // ===========================================================================
  // Chain under test
  // ===========================================================================
  // Fabric, LLC, cluster 0 L2 and core 0 form the four-level chain of the
  // boot mask. The NPU hangs off the fabric as a device.
  localparam int NI = 5;
  localparam int FAB = 0;
  localparam int LLC = 1;
  localparam int L2 = 2;
  localparam int CORE = 3;
  localparam int NPU = 4;
  localparam int TICK_PERIOD = 20;
  localparam int WATCHDOG = 200000;

  function automatic int segs_of(input int i);
    return (i == CORE) ? 2 : 4;
  endfunction

  function automatic int parent_of(input int i);
    case (i)
      LLC:     return FAB;
      L2:      return LLC;
      CORE:    return L2;
      NPU:     return FAB;
      default: return -1;
    endcase
  endfunction

  // ===========================================================================
  // Clock, reset, time base
  // ===========================================================================
  logic clk;
  logic rst_n;
  logic rst_sw_n;
  logic [1:0] rst_sw_delay;
  int cyc;
  logic tick;
  logic tick_en;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  // Switch-enable reset asserts two cycles after the control reset
  always @(posedge clk) rst_sw_delay <= {rst_sw_delay[0], rst_n};
  assign rst_sw_n = rst_n | rst_sw_delay[1];

  always @(posedge clk) tick <= tick_en && ((cyc % TICK_PERIOD) == TICK_PERIOD - 1);

  // ===========================================================================
  // Stimulus knobs
  // ===========================================================================
  logic [NI-1:0] own_wake;
  logic [NI-1:0] sw_on;
  logic [NI-1:0] retry;
  logic [NI-1:0] ready;
  logic [NI-1:0] dec_valid;
  logic [DUR_W-1:0] dec_wait[NI];
  logic core_idle;
  logic arb_hold;
  logic [TIMEOUT_W-1:0] to_quiesce;
  logic [TIMEOUT_W-1:0] to_save;
  logic [TIMEOUT_W-1:0] to_restore;
  logic [TIMEOUT_W-1:0] to_switch;
  logic [TIMEOUT_W-1:0] to_ready;
  logic [TIMEOUT_W-1:0] to_retain;
  logic [TIMEOUT_W-1:0] to_rrestore;
  logic [DUR_W-1:0] uncore_delay;

  // Retention decision and domain model: ret_delay cycles from the request
  // to the acknowledge at the pin, ret_mode as the other handshakes, and
  // ret_lose forcing the acknowledge low
  logic [NI-1:0] dec_deep;
  logic [DUR_W-1:0] dec_promo[NI];
  int ret_mode[NI];
  int ret_delay[NI];
  logic [NI-1:0] ret_lose;
  logic [NI-1:0] ret_vid_ok;

  // Domain model faults: 0 answers, 1 never raises, 2 stuck high
  int save_mode[NI];
  int restore_mode[NI];
  int quiesce_mode;
  logic [N_SEG-1:0] seg_stuck_low[NI];
  logic [N_SEG-1:0] seg_stuck_high[NI];
  logic [NI-1:0] evt_auto_ack;

  // L2 flush model
  logic flush_fail;
  logic [DIRTY_W-1:0] flush_residual;
  int flush_len;

  // L2 flush through pnc_flush_if instead of the model
  logic flush_real;
  logic [TIMEOUT_W-1:0] to_flush;
  logic l2_done_stick;
  logic l2_done_force;

  // ===========================================================================
  // Sequencer outputs
  // ===========================================================================
  wire [NI-1:0] seg_req;
  logic [NI-1:0] seg_grant;
  wire [N_SEG-1:0] seg_en[NI];
  wire [NI-1:0] iso;
  wire [NI-1:0] quiesce_req;
  wire [NI-1:0] save_req;
  wire [NI-1:0] restore_req;
  wire [NI-1:0] flush_go;
  wire [NI-1:0] clk_en_nxt;
  wire [NI-1:0] rst_n_nxt;
  wire [4:0] state[NI];
  wire [NI-1:0] off;
  wire [NI-1:0] gated;
  wire [NI-1:0] pwr_good;
  wire [NI-1:0] clk_on;
  wire [NI-1:0] awake;
  wire [NI-1:0] faulted;
  wire [NI-1:0] promote;
  wire [NI-1:0] ret_req;
  wire [NI-1:0] down;
  wire [NI-1:0] retained;
  wire [NI-1:0] ret_busy;
  wire [NI-1:0] committed;
  wire [NI-1:0] ret_fail;
  wire [NI-1:0] deep_hold;
  wire [NI-1:0] flush_hold;
  wire [NI-1:0] run;
  wire [NI-1:0] lost;
  wire [NI-1:0] ret_entry;
  wire [NI-1:0] promo_start;
  wire [NI-1:0] evt_valid;
  wire [EVT_CODE_W-1:0] evt_code[NI];
  logic [NI-1:0] evt_ack;

  // ===========================================================================
  // Domain tree glue, as specified for pnc_dep
  // ===========================================================================
  logic [NI-1:0] wake;
  logic [NI-1:0] entry_ok;
  logic [NI-1:0] iso_ok;
  logic [NI-1:0] parent_pg;
  logic [NI-1:0] parent_clk;
  logic [NI-1:0] parent_iso_off;
  logic [NI-1:0] parent_run;
  logic core_switch_off;
  logic l2_switch_off;

  // A core whose L2 lost its retained state gets no wake
  always @* begin
    wake[CORE]    = (own_wake[CORE] | sw_on[CORE] | (!core_idle & awake[CORE])) & !lost[L2];
    wake[L2]      = own_wake[L2] | sw_on[L2] | wake[CORE];
    wake[LLC]     = own_wake[LLC] | sw_on[LLC] | wake[L2];
    wake[NPU]     = own_wake[NPU] | sw_on[NPU];
    wake[FAB]     = own_wake[FAB] | sw_on[FAB] | wake[LLC] | wake[NPU];

    entry_ok      = '1;
    entry_ok[L2]  = gated[CORE];
    entry_ok[LLC] = off[L2] & l2_switch_off;
    entry_ok[FAB] = off[LLC] & off[NPU];
    iso_ok        = '1;
    iso_ok[L2]    = down[CORE] & core_switch_off;
    iso_ok[LLC]   = off[L2] & l2_switch_off;
    iso_ok[FAB]   = off[LLC] & off[NPU];

    for (int i = 0; i < NI; i++) begin
      if (parent_of(i) < 0) begin
        parent_pg[i]      = 1'b1;
        parent_clk[i]     = 1'b1;
        parent_iso_off[i] = 1'b1;
        parent_run[i]     = 1'b1;
      end else begin
        parent_pg[i]      = pwr_good[parent_of(i)];
        parent_clk[i]     = clk_on[parent_of(i)];
        parent_iso_off[i] = !iso[parent_of(i)];
        parent_run[i]     = state[parent_of(i)] == SEQ_RUN;
      end
    end
  end

  // One grant per cycle, round robin, unlimited budget
  int arb_last;

  int k;

  always @* begin
    seg_grant = '0;
    if (!arb_hold) begin
      for (int n = 1; n <= NI; n++) begin
        k = (arb_last + n) % NI;
        if (seg_req[k] && seg_grant == '0) seg_grant[k] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (int i = 0; i < NI; i++) if (seg_grant[i]) arb_last <= i;
  end

  assign evt_ack = evt_valid & evt_auto_ack;

  // ===========================================================================
  // Domain models and sequencers
  // ===========================================================================
  logic [NI-1:0] clk_pin;
  logic [NI-1:0] rst_n_pin;
  logic [N_SEG-1:0] seg_ack_pin[NI];
  logic [N_SEG-1:0] seg_ack_s[NI];
  logic [NI-1:0] save_ack_s;
  logic [NI-1:0] restore_ack_s;
  logic [NI-1:0] ret_ack_s;
  logic [NI-1:0] ret_ack_pin;

  // A child is dark once its used enables and acknowledges all read low
  assign core_switch_off = ((seg_ack_s[CORE] | seg_en[CORE]) & 4'b0011) == '0;
  assign l2_switch_off   = (seg_ack_s[L2] | seg_en[L2]) == '0;
  logic core_quiesce_ack_s;
  logic [NI-1:0] save_ack_pin;
  logic [NI-1:0] restore_ack_pin;
  logic core_quiesce_ack_pin;

  // Flush model state
  logic fl_busy;
  logic fl_done;
  logic fl_error;
  int fl_state;
  int fl_count;
  logic [DIRTY_W-1:0] dirty;
  wire model_go = flush_go[L2] && !flush_real;

  // Flush interface outputs
  wire fi_busy;
  wire fi_done;
  wire fi_error;
  wire fi_req;
  wire fi_abort;
  wire [DIRTY_W-1:0] fi_dirty;

  function automatic logic answer(input int mode, input logic req);
    if (mode == 1) return 1'b0;
    if (mode == 2) return 1'b1;
    return req;
  endfunction

  for (genvar g = 0; g < NI; g++) begin : g_dom
    localparam int D = (g == FAB) ? DOM_FABRIC : (g == LLC) ? DOM_LLC :
                       (g == L2) ? DOM_L2_0 : (g == CORE) ? DOM_CORE0 : DOM_NPU;

    logic [N_SEG-1:0] ack_meta;
    logic [1:0] hs_meta;
    logic [1:0] hs_sync;
    logic [15:0] ret_hist;
    logic ret_meta;
    wire ret_late = (ret_delay[g] == 0) ? ret_req[g] : ret_hist[ret_delay[g]-1];
    wire ret_ok_in = (D == DOM_L2_0) ? committed[CORE] : 1'b0;
    wire depth_off_in = (D == DOM_CORE0) ? deep_hold[L2] : 1'b0;
    wire promote_now_in = (D == DOM_CORE0) ? flush_hold[L2] : 1'b0;
    wire child_fail_in = (D == DOM_L2_0) ? ret_fail[CORE] : 1'b0;
    wire child_busy_in = (D == DOM_L2_0) ? ret_busy[CORE] : 1'b0;
    wire parent_lost_in = (D == DOM_CORE0) ? lost[L2] : 1'b0;
    wire promote_in = (D == DOM_CORE0) ? promote[L2] : 1'b0;
    wire idle_in = (D == DOM_CORE0) ? core_idle : 1'b1;
    wire quiesce_ack_in = (D == DOM_CORE0) ? core_quiesce_ack_s : 1'b0;
    wire flush_busy_in = (D == DOM_L2_0) ? (flush_real ? fi_busy : fl_busy) : 1'b0;
    wire flush_done_in = (D == DOM_L2_0) ? (flush_real ? fi_done : fl_done) : 1'b0;
    wire flush_error_in = (D == DOM_L2_0) ? (flush_real ? fi_error : fl_error) : 1'b0;
    wire dirty_zero_in = (D == DOM_L2_0) ? (flush_real ? (fi_dirty == '0) : (dirty == '0)) : 1'b1;

    // Clock enable and reset flops as in pnc_rst_clk
    always @(posedge clk) begin
      if (!rst_n) begin
        clk_pin[g]   <= 1'b0;
        rst_n_pin[g] <= 1'b0;
      end else begin
        clk_pin[g]   <= clk_en_nxt[g];
        rst_n_pin[g] <= rst_n_nxt[g];
      end
    end

    // Acknowledges answer the pins in the same cycle, then cross two flops
    assign seg_ack_pin[g] = seg_stuck_high[g] | (seg_en[g] & ~seg_stuck_low[g]);
    assign save_ack_pin[g] = answer(save_mode[g], save_req[g]);
    assign restore_ack_pin[g] = answer(restore_mode[g], restore_req[g]);

    assign ret_ack_pin[g] = answer(ret_mode[g], ret_late) & !ret_lose[g];

    always @(posedge clk) begin
      ack_meta     <= seg_ack_pin[g];
      seg_ack_s[g] <= ack_meta;
      hs_meta      <= {save_ack_pin[g], restore_ack_pin[g]};
      hs_sync      <= hs_meta;
      ret_hist     <= {ret_hist[14:0], ret_req[g]};
      ret_meta     <= ret_ack_pin[g];
      ret_ack_s[g] <= ret_meta;
    end

    assign save_ack_s[g]    = hs_sync[1];
    assign restore_ack_s[g] = hs_sync[0];

    pnc_domain_seq #(
        .DOM(D)
    ) u_seq (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_rst_sw_n      (rst_sw_n),
        .i_tick          (tick),
        .i_sw_on         (sw_on[g]),
        .i_retry         (retry[g]),
        .i_to_quiesce    (to_quiesce),
        .i_to_save       (to_save),
        .i_to_restore    (to_restore),
        .i_to_switch     (to_switch),
        .i_to_ready      (to_ready),
        .i_to_retain     (to_retain),
        .i_to_rrestore   (to_rrestore),
        .i_uncore_delay  (uncore_delay),
        .i_dec_valid     (dec_valid[g]),
        .i_dec_wait      (dec_wait[g]),
        .i_dec_deep      (dec_deep[g]),
        .i_dec_promo     (dec_promo[g]),
        .i_promote       (promote_in),
        .i_wake          (wake[g]),
        .i_entry_ok      (entry_ok[g]),
        .i_iso_ok        (iso_ok[g]),
        .i_parent_pg     (parent_pg[g]),
        .i_parent_clk    (parent_clk[g]),
        .i_parent_iso_off(parent_iso_off[g]),
        .o_seg_req       (seg_req[g]),
        .i_seg_grant     (seg_grant[g]),
        .i_ready         (ready[g]),
        .i_ret_ok        (ret_ok_in),
        .i_depth_off     (depth_off_in),
        .i_promote_deep  (depth_off_in),
        .i_promote_now   (promote_now_in),
        .i_parent_run    (parent_run[g]),
        .i_parent_lost   (parent_lost_in),
        .i_child_ret_fail(child_fail_in),
        .i_child_ret_busy(child_busy_in),
        .i_ret_vid_ok    (ret_vid_ok[g]),
        .i_idle          (idle_in),
        .i_quiesce_ack   (quiesce_ack_in),
        .i_save_ack      (save_ack_s[g]),
        .i_restore_ack   (restore_ack_s[g]),
        .i_seg_ack       (seg_ack_s[g]),
        .i_ret_ack       (ret_ack_s[g]),
        .o_flush_go      (flush_go[g]),
        .i_flush_busy    (flush_busy_in),
        .i_flush_done    (flush_done_in),
        .i_flush_error   (flush_error_in),
        .i_dirty_zero    (dirty_zero_in),
        .o_quiesce_req   (quiesce_req[g]),
        .o_iso           (iso[g]),
        .o_save_req      (save_req[g]),
        .o_restore_req   (restore_req[g]),
        .o_seg_en        (seg_en[g]),
        .o_ret_req       (ret_req[g]),
        .o_clk_en_nxt    (clk_en_nxt[g]),
        .o_rst_n_nxt     (rst_n_nxt[g]),
        .o_state         (state[g]),
        .o_off           (off[g]),
        .o_gated         (gated[g]),
        .o_pwr_good      (pwr_good[g]),
        .o_clk_on        (clk_on[g]),
        .o_awake         (awake[g]),
        .o_faulted       (faulted[g]),
        .o_promote       (promote[g]),
        .o_down          (down[g]),
        .o_ret           (retained[g]),
        .o_ret_busy      (ret_busy[g]),
        .o_committed     (committed[g]),
        .o_ret_fail      (ret_fail[g]),
        .o_deep_hold     (deep_hold[g]),
        .o_flush_hold    (flush_hold[g]),
        .o_run           (run[g]),
        .o_lost          (lost[g]),
        .o_ret_entry     (ret_entry[g]),
        .o_promo_start   (promo_start[g]),
        .o_evt_valid     (evt_valid[g]),
        .o_evt_code      (evt_code[g]),
        .i_evt_ack       (evt_ack[g])
    );
  end

  logic quiesce_meta;

  assign core_quiesce_ack_pin = answer(quiesce_mode, quiesce_req[CORE]);

  always @(posedge clk) begin
    quiesce_meta       <= core_quiesce_ack_pin;
    core_quiesce_ack_s <= quiesce_meta;
  end

  // L2 flush: busy from the cycle after go, done after flush_len cycles,
  // at rest two cycles after go falls
  always @(posedge clk) begin
    fl_done  <= 1'b0;
    fl_error <= 1'b0;
    if (!rst_n) begin
      fl_state <= 0;
      fl_busy  <= 1'b0;
    end else begin
      case (fl_state)
        0:
        if (model_go) begin
          fl_state <= 1;
          fl_busy  <= 1'b1;
          fl_count <= flush_len;
        end
        1:
        if (!model_go) begin
          fl_state <= 2;
          fl_count <= 2;
        end else if (fl_count == 0) begin
          if (flush_fail) begin
            fl_error <= 1'b1;
          end else begin
            fl_done        <= 1'b1;
            dirty          <= flush_residual;
            flush_residual <= '0;
          end
          fl_state <= 2;
          fl_count <= 2;
        end else begin
          fl_count <= fl_count - 1;
        end
        default:
        if (!model_go) begin
          if (fl_count == 0) begin
            fl_state <= 0;
            fl_busy  <= 1'b0;
          end else begin
            fl_count <= fl_count - 1;
          end
        end
      endcase
    end
  end

  // L2 behind a real flush interface. Its count is dirty, which it never
  // lowers. With l2_done_stick it raises done four cycles after the request
  // rises and holds it until the knob drops.
  logic l2_done_pin;
  int l2_req_cycles;
  logic [1:0] l2_done_sync;
  logic [DIRTY_W-1:0] dirty_gray_meta;
  logic [DIRTY_W-1:0] dirty_gray_s;

  always @(posedge clk) begin
    if (!rst_n) begin
      l2_req_cycles <= 0;
      l2_done_pin   <= 1'b0;
    end else begin
      l2_req_cycles <= fi_req ? l2_req_cycles + 1 : 0;
      if (l2_done_stick && fi_req && l2_req_cycles == 3) l2_done_pin <= 1'b1;
      else if (!l2_done_stick) l2_done_pin <= 1'b0;
    end
  end

  always @(posedge clk) begin
    l2_done_sync    <= {l2_done_sync[0], l2_done_pin | l2_done_force};
    dirty_gray_meta <= dirty ^ (dirty >> 1);
    dirty_gray_s    <= dirty_gray_meta;
  end

  pnc_flush_if u_flush (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_to_flush       (to_flush),
      .i_dirty_gray_s   (dirty_gray_s),
      .o_dirty          (fi_dirty),
      .i_go             (flush_real && flush_go[L2]),
      .i_pause          (1'b0),
      .o_busy           (fi_busy),
      .o_done           (fi_done),
      .o_error          (fi_error),
      .o_l2_flush_req   (fi_req),
      .o_l2_flush_abort (fi_abort),
      .i_l2_flush_done_s(l2_done_sync[1])
  );

  // ===========================================================================
  // Energy residency of the L2, as the decision-quality energy model counts it
  // ===========================================================================
  localparam int N_METER = DOM_L2_0 + 1;
  logic                            meter_en;
  logic [N_METER-1:0][N_SEG-1:0] meter_seg_en;
  logic [N_METER-1:0]              meter_clk_en;

  assign meter_seg_en = {seg_en[L2], {(DOM_L2_0 * N_SEG) {1'b0}}};
  assign meter_clk_en = {clk_pin[L2], {DOM_L2_0{1'b0}}};

  pnc_qual_meter #(
      .N_METER(N_METER)
  ) u_meter (
      .i_clk         (clk),
      .i_en          (meter_en),
      .i_seg_en      (meter_seg_en),
      .i_clk_en      (meter_clk_en),
      .i_line_flushed('0)
  );

  // ===========================================================================
  // Result bookkeeping
  // ===========================================================================
  int passed;
  int failed;

  task automatic check(input string name, input longint expected, input longint seen);
    if (expected == seen) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: expected %0d, seen %0d (cycle %0d)", name, expected, seen, cyc);
    end
  endtask

  task automatic check_true(input string name, input logic cond);
    check(name, 1, cond ? 1 : 0);
  endtask

  // Event log per domain, filled when the auto acknowledge takes an event
  localparam int LOG_DEPTH = 256;
  logic [EVT_CODE_W-1:0] evt_log[NI][LOG_DEPTH];
  int evt_count[NI];

  always @(posedge clk) begin
    for (int i = 0; i < NI; i++) begin
      if (rst_n && evt_valid[i] && evt_ack[i]) begin
        if (evt_count[i] < LOG_DEPTH) evt_log[i][evt_count[i]] <= evt_code[i];
        evt_count[i] <= evt_count[i] + 1;
      end
    end
  end

  // ===========================================================================
  // Invariant checkers, from the domain's point of view
  // ===========================================================================
  // state_live: the domain has run since it was powered and holds state.
  // saved_ok:   a save completed since it last ran.
  // need_rest:  its state was lost after a save and must be restored before
  //             isolation is released.
  logic [NI-1:0] state_live;
  logic [NI-1:0] saved_ok;
  logic [NI-1:0] need_rest;
  logic [NI-1:0] need_rrest;
  logic [NI-1:0] ret_req_q;
  logic [NI-1:0] ret_ack_pin_q;
  logic [N_SEG-1:0] seg_en_q[NI];
  logic [NI-1:0] iso_q;
  logic [NI-1:0] rst_n_pin_q;
  int inv_fail;

  // need_rrest: the state is held in retention and must be put back by the
  // retention handshake before reset release and isolation release
  function automatic logic ret_held(input int i);
    return ret_req[i] && ret_ack_pin[i];
  endfunction

  function automatic logic powered(input int i);
    logic [N_SEG-1:0] used;
    used = N_SEG'((1 << segs_of(i)) - 1);
    return (seg_en[i] & seg_ack_pin[i] & used) == used;
  endfunction

  task automatic inv_error(input string what, input int i);
    inv_fail++;
    failed++;
    $display("FAIL invariant %s: domain %0d state %0d (cycle %0d)", what, i, state[i], cyc);
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      state_live = '0;
      saved_ok   = '0;
      need_rest  = '0;
      need_rrest = '0;
    end else begin
      for (int i = 0; i < NI; i++) begin
        // Isolation holds whenever any segment is not powered
        if (!powered(i) && !iso[i]) inv_error("isolation off while unpowered", i);

        // Clock only on a powered domain
        if (clk_pin[i] && !powered(i)) inv_error("clock on while unpowered", i);

        // Handshakes only with the clock running and reset released
        if ((save_req[i] || restore_req[i]) && !(clk_pin[i] && rst_n_pin[i]))
          inv_error("save or restore without clock or out of reset", i);
        if (save_req[i] && iso[i]) inv_error("save while isolated", i);
        if (save_req[i] && i == L2 && dirty != '0) inv_error("save with dirty lines", i);

        // A segment falls only with isolation on and the state saved
        if ((seg_en_q[i] & ~seg_en[i]) != '0) begin
          if (!iso_q[i]) inv_error("segment off without isolation", i);
          if (state_live[i] && !saved_ok[i] && !ret_held(i) && !ret_lose[i])
            inv_error("segment off with unsaved state", i);
          if (i == L2 && dirty != '0 && !ret_held(i) && !ret_lose[i])
            inv_error("segment off with dirty lines", i);
          // A forced loss discards the state, which then needs no restore
          if (state_live[i] && ret_held(i)) need_rrest[i] = 1'b1;
          else if (state_live[i] && !ret_lose[i]) need_rest[i] = 1'b1;
          state_live[i] = 1'b0;
        end

        // Reset asserted on a live, saved domain also loses its state
        if (rst_n_pin_q[i] && !rst_n_pin[i] && state_live[i]) begin
          if (!saved_ok[i] && !ret_held(i) && !ret_lose[i])
            inv_error("domain reset with unsaved state", i);
          if (ret_held(i)) need_rrest[i] = 1'b1;
          else if (!ret_lose[i]) need_rest[i] = 1'b1;
          state_live[i] = 1'b0;
        end

        // Retention: the clock is stopped when the request rises, the
        // restore is asked with the clock on and the reset held, and the
        // reset is released only once the acknowledge has fallen
        if (ret_req[i] && !ret_req_q[i] && clk_pin[i]) inv_error("retention request with clock", i);
        if (!ret_req[i] && ret_req_q[i] && need_rrest[i] && !ret_lose[i]
            && (!clk_pin[i] || rst_n_pin[i] || !powered(i)))
          inv_error("retention restore without clock or out of reset", i);
        if (!ret_ack_pin[i] && ret_ack_pin_q[i] && !ret_req[i] && clk_pin[i] && !rst_n_pin[i])
          need_rrest[i] = 1'b0;
        if (ret_lose[i]) need_rrest[i] = 1'b0;
        if (!rst_n_pin_q[i] && rst_n_pin[i] && need_rrest[i])
          inv_error("reset released before retention restore", i);

        // A segment rises only under a powered parent
        if ((seg_en[i] & ~seg_en_q[i]) != '0 && parent_of(i) >= 0)
          if (!powered(parent_of(i))) inv_error("segment on under unpowered parent", i);

        if (save_req[i] && save_ack_pin[i] && save_mode[i] == 0) saved_ok[i] = 1'b1;
        if (restore_req[i] && restore_ack_pin[i] && restore_mode[i] == 0) need_rest[i] = 1'b0;

        // Isolation release: restored, out of reset, clocked, parent first
        if (iso_q[i] && !iso[i]) begin
          if (need_rest[i]) inv_error("isolation released before restore", i);
          if (need_rrest[i]) inv_error("isolation released before retention restore", i);
          if (!rst_n_pin[i] || !clk_pin[i])
            inv_error("isolation released in reset or without clock", i);
          if (parent_of(i) >= 0 && iso[parent_of(i)])
            inv_error("isolation released before parent", i);
          state_live[i] = 1'b1;
          saved_ok[i]   = 1'b0;
        end
        if (!iso[i] && rst_n_pin[i]) state_live[i] = 1'b1;
      end
    end
    for (int i = 0; i < NI; i++) begin
      seg_en_q[i]    = seg_en[i];
      iso_q[i]       = iso[i];
      rst_n_pin_q[i] = rst_n_pin[i];
      ret_req_q[i] = ret_req[i];
      ret_ack_pin_q[i] = ret_ack_pin[i];
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Wait at negedges until domain i shows state st; returns the cycle or -1
  task automatic wait_state(input int i, input logic [4:0] st, input int limit, output int at);
    int n;
    n  = 0;
    at = -1;
    while (n < limit) begin
      @(negedge clk);
      if (state[i] == st) begin
        at = cyc;
        n  = limit;
      end
      n++;
    end
  endtask

  task automatic expect_state(input string name, input int i, input logic [4:0] st, input int limit,
                              output int at);
    wait_state(i, st, limit, at);
    if (at < 0) begin
      failed++;
      $display("FAIL %s: domain %0d never reached state %0d, stuck in %0d (cycle %0d)", name, i,
               st, state[i], cyc);
    end else begin
      passed++;
    end
  endtask

  task automatic decide(input int i, input logic [DUR_W-1:0] w, output int at);
    @(negedge clk);
    dec_valid[i] = 1'b1;
    dec_wait[i]  = w;
    at           = cyc;
    @(negedge clk);
    dec_valid[i] = 1'b0;
  endtask

  task automatic pulse_retry(input int i);
    @(negedge clk);
    retry[i] = 1'b1;
    @(negedge clk);
    retry[i] = 1'b0;
  endtask

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Wake pulse: own wake of domain i raised now, dropped at the first later
  // negedge at which the domain shows state last, or at the next negedge
  // for WAKE_ONE_CYCLE. Like an interrupt, the wake stays high until it is
  // served, and the caller observes the exit meanwhile. w is the raise cycle.
  localparam logic [4:0] WAKE_ONE_CYCLE = 5'h1F;
  logic [4:0] wake_last[NI];
  int wake_from[NI];

  task automatic wake_pulse(input int i, input logic [4:0] last, output int w);
    wake_last[i] = last;
    wake_from[i] = cyc;
    own_wake[i]  = 1'b1;
    w            = cyc;
  endtask

  always @(negedge clk) begin
    for (int i = 0; i < NI; i++) begin
      if (own_wake[i] && cyc > wake_from[i] &&
          (wake_last[i] == WAKE_ONE_CYCLE || state[i] == wake_last[i]))
        own_wake[i] = 1'b0;
    end
  end

  // Bring the chain to fabric, LLC, L2 and core running, NPU off
  task automatic go_home();
    int at;
    wake_pulse(CORE, SEQ_RUN, at);
    expect_state("home core", CORE, SEQ_RUN, 5000, at);
    cycles(8);
  endtask

  // Power the core off with a decision of wait 0
  task automatic core_off();
    int at;
    decide(CORE, '0, at);
    expect_state("core off", CORE, SEQ_OFF, 3000, at);
  endtask

  // Power L2 off once the core is off
  task automatic l2_off();
    int at;
    decide(L2, '0, at);
    expect_state("L2 off", L2, SEQ_OFF, 3000, at);
  endtask

  // The log takes an event one cycle after it is registered
  task automatic check_event(input string name, input int i, input int code);
    cycles(2);
    check(name, code, log_last(i));
  endtask

  function automatic int log_last(input int i);
    if (evt_count[i] == 0) return -1;
    return int'(evt_log[i][evt_count[i]-1]);
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Boot: every boot-mask domain comes up from the fabric down, with no
  // restore because nothing was saved since reset.
  task automatic test_boot();
    int at[NI];
    int restores;
    restores = 0;
    for (int i = 0; i < 4; i++) at[i] = -1;
    for (int n = 0; n < 400; n++) begin
      @(negedge clk);
      for (int i = 0; i < NI; i++) begin
        if (restore_req[i]) restores++;
        if (i < 4 && at[i] < 0 && state[i] == SEQ_RUN) at[i] = cyc;
      end
    end
    check_true("boot fabric runs", at[FAB] > 0);
    check_true("boot LLC after fabric", at[LLC] > at[FAB]);
    check_true("boot L2 after LLC", at[L2] > at[LLC]);
    check_true("boot core after L2", at[CORE] > at[L2]);
    check("boot restores", 0, restores);
    check("boot NPU stays off", SEQ_OFF, state[NPU]);
    check_event("boot core event", CORE, EVT_RUNNING);
    check_event("boot fabric event", FAB, EVT_RUNNING);
  endtask

  // Exit latency, every acknowledge prompt: power good, clock, quiesce
  // release and RUN against the latency tables.
  task automatic measure_exit(input string name, input int pg_exp, input int run_exp);
    int w;
    int t_pg;
    int t_clk;
    int t_qrel;
    int t_run;
    int n;
    t_pg   = -1;
    t_clk  = -1;
    t_qrel = -1;
    t_run  = -1;
    @(negedge clk);
    wake_pulse(CORE, SEQ_RUN, w);
    n = 0;
    while (t_run < 0 && n < 400) begin
      @(negedge clk);
      if (t_pg < 0 && pwr_good[CORE]) t_pg = cyc - w;
      if (t_clk < 0 && clk_pin[CORE]) t_clk = cyc - w;
      if (t_qrel < 0 && !quiesce_req[CORE]) t_qrel = cyc - w;
      if (t_run < 0 && state[CORE] == SEQ_RUN) t_run = cyc - w;
      n++;
    end
    check({name, " power good"}, pg_exp, t_pg);
    check({name, " clock at pin"}, pg_exp + 1, t_clk);
    check({name, " quiesce release at pin"}, run_exp - 3, t_qrel);
    check({name, " RUN"}, run_exp, t_run);
    $display("INFO %s: power good w+%0d, clock w+%0d, quiesce release w+%0d, RUN w+%0d", name,
             t_pg, t_clk, t_qrel, t_run);
  endtask

  task automatic test_exit_latency();
    int at;

    // Core alone
    sw_on[L2] = 1'b1;
    core_off();
    cycles(5);
    measure_exit("exit core", 5, 15);
    check_event("exit core event", CORE, EVT_RUNNING);
    sw_on[L2] = 1'b0;
    cycles(5);

    // Core and L2
    sw_on[LLC] = 1'b1;
    core_off();
    l2_off();
    cycles(5);
    measure_exit("exit core+L2", 11, 21);
    sw_on[LLC] = 1'b0;
    cycles(5);

    // Core, L2 and LLC
    sw_on[FAB] = 1'b1;
    core_off();
    l2_off();
    expect_state("LLC off", LLC, SEQ_OFF, 3000, at);
    cycles(5);
    measure_exit("exit core+L2+LLC", 17, 27);
    sw_on[FAB] = 1'b0;
    cycles(5);

    // Full chain
    core_off();
    l2_off();
    expect_state("LLC off", LLC, SEQ_OFF, 3000, at);
    expect_state("fabric off", FAB, SEQ_OFF, 3000, at);
    cycles(5);
    measure_exit("exit four levels", 23, 33);
    check_event("exit four levels fabric event", FAB, EVT_RUNNING);
    cycles(10);
  endtask

  // Entry latency of a core with wait 0, every acknowledge prompt
  task automatic test_entry_latency();
    int d;
    int t_clk_off;
    int t_save;
    int t_iso;
    int t_rst;
    int t_seg;
    int t_off;
    int n;
    t_clk_off = -1;
    t_save    = -1;
    t_iso     = -1;
    t_rst     = -1;
    t_seg     = -1;
    t_off     = -1;
    decide(CORE, '0, d);
    n = 0;
    while (t_off < 0 && n < 200) begin
      if (t_clk_off < 0 && !clk_pin[CORE]) t_clk_off = cyc - d;
      if (t_save < 0 && state[CORE] == SEQ_N_SAVE) t_save = cyc - d;
      if (t_iso < 0 && iso[CORE]) t_iso = cyc - d;
      if (t_rst < 0 && !rst_n_pin[CORE]) t_rst = cyc - d;
      if (t_seg < 0 && seg_en[CORE][1:0] == 2'b00) t_seg = cyc - d;
      if (t_off < 0 && state[CORE] == SEQ_OFF) t_off = cyc - d;
      @(negedge clk);
      n++;
    end
    check("entry clock stopped d+5", 5, t_clk_off);
    check("entry save d+6", 6, t_save);
    check("entry isolation d+11", 11, t_iso);
    check("entry reset d+12", 12, t_rst);
    check("entry switch-off d+13", 13, t_seg);
    check("entry off d+16", 16, t_off);
    check_event("entry gated event", CORE, EVT_GATED);
    go_home();
  endtask

  // The L2 holds its entry until its core is gated, and flushes only then
  task automatic test_l2_hold();
    int   at;
    int   n;
    int   early_go;
    logic go_q;
    sw_on[LLC] = 1'b1;
    decide(L2, '0, at);
    expect_state("hold L2 holds", L2, SEQ_N_HOLD, 10, at);
    cycles(50);
    check("hold L2 still holding", SEQ_N_HOLD, state[L2]);
    check("hold no flush", 0, flush_go[L2]);
    check("hold L2 clock runs", 1, clk_pin[L2]);
    decide(CORE, 16'd2, at);
    early_go = 0;
    go_q     = 1'b0;
    n        = 0;
    while (state[L2] != SEQ_OFF && n < 2000) begin
      @(negedge clk);
      if (flush_go[L2] && !go_q && !gated[CORE]) early_go++;
      if (state[L2] == SEQ_N_CLKGATE && !gated[CORE]) early_go++;
      go_q = flush_go[L2];
      n++;
    end
    check("hold L2 off", SEQ_OFF, state[L2]);
    check("hold no step before the core is gated", 0, early_go);
    check("hold core off first", SEQ_OFF, state[CORE]);
    go_home();
    sw_on[LLC] = 1'b0;
  endtask

  // Wake from clock gate with the L2 clock gated as well
  task automatic test_clock_gate_wake();
    int at;
    int w;
    decide(CORE, WAIT_INF, at);
    expect_state("cg core in wait", CORE, SEQ_N_WAIT, 200, at);
    decide(L2, WAIT_INF, at);
    expect_state("cg L2 in wait", L2, SEQ_N_WAIT, 200, at);
    check("cg core in N_WAIT", SEQ_N_WAIT, state[CORE]);
    check("cg core clock off", 0, clk_pin[CORE]);
    check("cg L2 clock off", 0, clk_pin[L2]);
    cycles(30);
    check("cg infinite wait holds", SEQ_N_WAIT, state[CORE]);
    @(negedge clk);
    wake_pulse(CORE, SEQ_RUN, w);
    #1;
    check("cg clock next comb", 1, clk_en_nxt[CORE]);
    @(negedge clk);
    check("cg core clock at w+1", 1, clk_pin[CORE]);
    check("cg L2 clock at w+1", 1, clk_pin[L2]);
    check("cg unwind state", SEQ_A_UNWIND, state[CORE]);
    expect_state("cg core back", CORE, SEQ_RUN, 50, at);
    check("cg core RUN at w+5", 5, at - w);
    cycles(3);
    check("cg L2 back", SEQ_RUN, state[L2]);
    check_event("cg core event", CORE, EVT_ABORT);
    check_event("cg L2 event", L2, EVT_ABORT);
    check("cg no restore", 0, restore_req[CORE]);
  endtask

  // Pre-flush wait counts ticks in N_WAIT only
  task automatic test_wait_count();
    int at;
    int ticks;
    int last_tick;
    int t_save;
    decide(CORE, 16'd3, at);
    expect_state("wait enters", CORE, SEQ_N_WAIT, 200, at);
    ticks     = 0;
    last_tick = -1;
    t_save    = -1;
    while (t_save < 0) begin
      if (tick && state[CORE] == SEQ_N_WAIT) begin
        ticks++;
        last_tick = cyc;
      end
      @(negedge clk);
      if (state[CORE] == SEQ_N_SAVE) t_save = cyc;
    end
    check("wait ticks counted", 3, ticks);
    check("wait ends two cycles after last tick", 2, t_save - last_tick);
    expect_state("wait off", CORE, SEQ_OFF, 200, at);
    go_home();
  endtask

  // Promotion: the L2 with wait 0 cuts its core's long wait
  task automatic test_promotion();
    int at;
    int p;
    int promotes;
    decide(CORE, 16'd1000, at);
    expect_state("promote core waits", CORE, SEQ_N_WAIT, 200, at);
    decide(L2, '0, at);
    p        = -1;
    promotes = 0;
    for (int n = 0; n < 40 && p < 0; n++) begin
      @(negedge clk);
      if (promote[L2]) begin
        p = cyc;
        promotes++;
      end
    end
    check_true("promote pulse seen", p > 0);
    @(negedge clk);
    if (promote[L2]) promotes++;
    check("promote one cycle", 1, promotes);
    check("promote core wait cut", SEQ_N_WAIT, state[CORE]);
    @(negedge clk);
    check("promote core saves at p+2", SEQ_N_SAVE, state[CORE]);
    expect_state("promote core off", CORE, SEQ_OFF, 200, at);
    expect_state("promote L2 off", L2, SEQ_OFF, 2000, at);
    sw_on[LLC] = 1'b1;
    go_home();
    sw_on[LLC] = 1'b0;
  endtask

  // A wake in each entry step of the core, the commit cycle included
  task automatic wake_in_step(input string name, input logic [4:0] st, input logic iso_phase,
                              input logic expect_restore, input logic expect_gated);
    int at;
    int w;
    int n;
    int restores;
    int falls;
    int first;
    int ok_order;
    logic [N_SEG-1:0] en_prev;
    first = evt_count[CORE];
    decide(CORE, '0, at);
    // Find the step at a negedge and raise the wake in that cycle
    n = 0;
    while (!(state[CORE] == st && (!iso_phase || iso[CORE])) && n < 400) begin
      @(negedge clk);
      n++;
    end
    wake_pulse(CORE, SEQ_RUN, w);
    restores = 0;
    falls    = 0;
    ok_order = 1;
    en_prev  = seg_en[CORE];
    if (en_prev[1:0] != 2'b11) falls++;
    n = 0;
    while (state[CORE] != SEQ_RUN && n < 400) begin
      @(negedge clk);
      if ((en_prev & ~seg_en[CORE]) != '0) falls++;
      en_prev = seg_en[CORE];
      if (restore_req[CORE]) begin
        restores++;
        if (!iso[CORE] || !rst_n_pin[CORE]) ok_order = 0;
      end
      n++;
    end
    check({name, " reaches RUN"}, SEQ_RUN, state[CORE]);
    check({name, " restore ran"}, expect_restore, restores > 0);
    check({name, " switched off"}, expect_gated, falls > 0);
    check({name, " restore isolated and out of reset"}, 1, ok_order);
    cycles(6);
    if (expect_gated) begin
      check({name, " events"}, 2, evt_count[CORE] - first);
      check({name, " first event"}, EVT_GATED, evt_log[CORE][first]);
      check({name, " last event"}, EVT_RUNNING, log_last(CORE));
    end else if (expect_restore) begin
      check({name, " events"}, 2, evt_count[CORE] - first);
      check({name, " first event"}, EVT_ABORT, evt_log[CORE][first]);
      check({name, " last event"}, EVT_RUNNING, log_last(CORE));
    end else begin
      check({name, " events"}, 1, evt_count[CORE] - first);
      check({name, " event"}, EVT_ABORT, log_last(CORE));
    end
  endtask

  task automatic test_wake_every_step();
    int at;
    // Slow quiesce acknowledge so that N_QUIESCE lasts long enough
    wake_in_step("abort N_QUIESCE", SEQ_N_QUIESCE, 1'b0, 1'b0, 1'b0);
    wake_in_step("abort N_CLKGATE", SEQ_N_CLKGATE, 1'b0, 1'b0, 1'b0);
    wake_in_step("abort N_SAVE", SEQ_N_SAVE, 1'b0, 1'b0, 1'b0);
    wake_in_step("abort N_ISO", SEQ_N_ISO, 1'b0, 1'b0, 1'b0);
    wake_in_step("abort N_ISO isolated", SEQ_N_ISO, 1'b1, 1'b0, 1'b0);
    wake_in_step("abort commit cycle", SEQ_N_RST, 1'b0, 1'b1, 1'b0);
    wake_in_step("wake after commit", SEQ_N_SWOFF, 1'b0, 1'b1, 1'b1);

    // The after-commit wake goes straight from N_SWOFF to X_SEG
    decide(CORE, '0, at);
    expect_state("after commit reaches N_SWOFF", CORE, SEQ_N_SWOFF, 200, at);
    wake_pulse(CORE, WAKE_ONE_CYCLE, at);
    @(negedge clk);
    n_swoff_direct();
    expect_state("after commit pulse wake runs", CORE, SEQ_RUN, 200, at);
    cycles(4);
  endtask

  task automatic n_swoff_direct();
    int n;
    int seen_off;
    seen_off = 0;
    n        = 0;
    while (state[CORE] != SEQ_X_SEG && n < 100) begin
      @(negedge clk);
      if (state[CORE] == SEQ_OFF) seen_off = 1;
      n++;
    end
    check("wake pulse kept after commit", SEQ_X_SEG, state[CORE]);
    check("no OFF cycle before exit", 0, seen_off);
  endtask

  // Abort in the commit cycle: the exit tail at the pins, step by step
  task automatic test_commit_abort_order();
    int at;
    int a;
    decide(CORE, '0, at);
    expect_state("commit order reaches N_RST", CORE, SEQ_N_RST, 200, at);
    wake_pulse(CORE, SEQ_RUN, a);
    check("commit reset asserted at pin", 0, rst_n_pin[CORE]);
    @(negedge clk);
    check("commit X_RST", SEQ_X_RST, state[CORE]);
    check("commit enables held", 2'b11, seg_en[CORE][1:0]);
    check("commit clock runs", 1, clk_pin[CORE]);
    check("commit reset held", 0, rst_n_pin[CORE]);
    @(negedge clk);
    check("commit X_RESTORE", SEQ_X_RESTORE, state[CORE]);
    check("commit reset released", 1, rst_n_pin[CORE]);
    check("commit restore not yet", 0, restore_req[CORE]);
    @(negedge clk);
    check("commit restore raised a+3", 1, restore_req[CORE]);
    check("commit still isolated", 1, iso[CORE]);
    expect_state("commit restore done", CORE, SEQ_X_QUIESCE, 50, at);
    check("commit iso released a+6", 6, at - a);
    check("commit iso off", 0, iso[CORE]);
    expect_state("commit runs", CORE, SEQ_RUN, 50, at);
    cycles(4);
  endtask

  // Quiesce timeout: core left running, clock never stopped
  task automatic test_quiesce_timeout();
    int at;
    int d;
    to_quiesce   = 16'd1;
    quiesce_mode = 1;
    decide(CORE, '0, d);
    expect_state("quiesce timeout unwinds", CORE, SEQ_A_UNWIND, 100, at);
    check("quiesce timeout cycle d+18", 18, at - d);
    expect_state("quiesce timeout runs", CORE, SEQ_RUN, 20, at);
    check("quiesce timeout RUN at d+20", 20, at - d);
    check_event("quiesce timeout event", CORE, EVT_TO_QUIESCE);
    check("quiesce timeout clock", 1, clk_pin[CORE]);
    quiesce_mode = 0;
    cycles(4);
  endtask

  // Save timeout: left clock gated, a wake restarts the clock at once
  task automatic test_save_timeout();
    int at;
    int s;
    int w;
    to_save         = 16'd2;
    save_mode[CORE] = 1;
    decide(CORE, '0, at);
    expect_state("save timeout in save", CORE, SEQ_N_SAVE, 100, s);
    expect_state("save timeout gated", CORE, SEQ_N_WAIT, 100, at);
    check("save timeout cycle s+33", 33, at - s);
    check_event("save timeout event", CORE, EVT_TO_SAVE);
    check("save timeout clock off", 0, clk_pin[CORE]);
    check("save timeout in N_WAIT", SEQ_N_WAIT, state[CORE]);
    check("save timeout gated", 1, gated[CORE]);
    check("save timeout not isolated", 0, iso[CORE]);
    check("save timeout request dropped", 0, save_req[CORE]);
    check("save timeout powered", 1, pwr_good[CORE]);
    save_mode[CORE] = 0;
    cycles(100);
    check("save timeout stays gated", SEQ_N_WAIT, state[CORE]);
    @(negedge clk);
    wake_pulse(CORE, SEQ_RUN, w);
    @(negedge clk);
    check("save timeout wake clock w+1", 1, clk_pin[CORE]);
    expect_state("save timeout wakes", CORE, SEQ_RUN, 50, at);
    check_event("save timeout wake event", CORE, EVT_ABORT);
    cycles(4);
  endtask

  // Switch-off timeout after commit: FAULT, then a full exit with restore
  task automatic test_switch_off_timeout();
    int at;
    int c;
    int restores;
    to_switch = 16'd1;
    seg_stuck_high[CORE] = 4'b0010;
    decide(CORE, '0, at);
    expect_state("swoff timeout commit", CORE, SEQ_N_RST, 100, c);
    expect_state("swoff timeout fault", CORE, SEQ_FAULT, 100, at);
    check("swoff timeout cycle c+18", 18, at - c);
    check_event("swoff timeout event", CORE, EVT_TO_SWITCH);
    check("swoff timeout off", 1, off[CORE]);
    check("swoff timeout faulted", 1, faulted[CORE]);
    check("swoff timeout isolated", 1, iso[CORE]);
    check("swoff timeout in reset", 0, rst_n_pin[CORE]);
    check("swoff timeout enables low", 0, seg_en[CORE]);
    cycles(20);
    check("swoff fault holds", SEQ_FAULT, state[CORE]);
    seg_stuck_high[CORE] = '0;
    wake_pulse(CORE, SEQ_RUN, at);
    restores = 0;
    at       = 0;
    while (state[CORE] != SEQ_RUN && at < 200) begin
      @(negedge clk);
      if (restore_req[CORE]) restores++;
      at++;
    end
    check("swoff fault exit runs", SEQ_RUN, state[CORE]);
    check_true("swoff fault exit restores", restores > 0);
    check("swoff fault cleared", 0, faulted[CORE]);
    cycles(4);
  endtask

  // Segment-on timeout: enable dropped, held, retried
  task automatic test_switch_on_timeout();
    int at;
    int w;
    to_switch = 16'd1;
    sw_on[L2] = 1'b1;
    core_off();
    seg_stuck_low[CORE] = 4'b0010;
    @(negedge clk);
    wake_pulse(CORE, SEQ_RUN, w);
    expect_state("swon timeout holds", CORE, SEQ_X_HOLD, 100, at);
    check("swon timeout cycle w+20", 20, at - w);
    check("swon timeout drops segment 1", 2'b01, seg_en[CORE][1:0]);
    check_event("swon timeout event", CORE, EVT_TO_SWITCH);
    check("swon timeout isolated", 1, iso[CORE]);
    check("swon timeout faulted", 1, faulted[CORE]);
    cycles(40);
    check("swon hold waits for retry", SEQ_X_HOLD, state[CORE]);
    seg_stuck_low[CORE] = '0;
    pulse_retry(CORE);
    expect_state("swon retry runs", CORE, SEQ_RUN, 100, at);
    check("swon retry enables", 2'b11, seg_en[CORE][1:0]);
    sw_on[L2] = 1'b0;
    cycles(4);
  endtask

  // Restore and readiness timeouts hold in X_HOLD and retry from X_CLK
  task automatic test_exit_timeouts();
    int at;
    to_restore = 16'd1;
    to_ready   = 16'd1;
    sw_on[L2]  = 1'b1;
    core_off();
    restore_mode[CORE] = 1;
    wake_pulse(CORE, SEQ_RUN, at);
    expect_state("restore timeout holds", CORE, SEQ_X_HOLD, 200, at);
    check_event("restore timeout event", CORE, EVT_TO_RESTORE);
    check("restore timeout clock stopped", 0, clk_pin[CORE]);
    check("restore timeout reset", 0, rst_n_pin[CORE]);
    check("restore timeout isolated", 1, iso[CORE]);
    check("restore timeout request dropped", 0, restore_req[CORE]);
    restore_mode[CORE] = 0;
    ready[CORE]        = 1'b0;
    pulse_retry(CORE);
    expect_state("retry waits for ready", CORE, SEQ_X_CLK, 10, at);
    expect_state("ready timeout holds", CORE, SEQ_X_HOLD, 100, at);
    check_event("ready timeout event", CORE, EVT_TO_READY);
    ready[CORE] = 1'b1;
    pulse_retry(CORE);
    expect_state("exit retried runs", CORE, SEQ_RUN, 100, at);
    sw_on[L2] = 1'b0;
    cycles(4);
  endtask

  // L2 flush: a count still nonzero at done flushes again, an error leaves
  // the L2 clock gated
  task automatic test_flush();
    int   at;
    int   n;
    int   gos;
    logic go_q;
    sw_on[LLC] = 1'b1;
    core_off();
    dirty          = 17'd500;
    flush_residual = 17'd3;
    decide(L2, '0, at);
    gos  = 0;
    go_q = 1'b0;
    n    = 0;
    while (state[L2] != SEQ_OFF && n < 1000) begin
      @(negedge clk);
      if (flush_go[L2] && !go_q) gos++;
      go_q = flush_go[L2];
      n++;
    end
    check("flush twice for residual", 2, gos);
    check("flush L2 off", SEQ_OFF, state[L2]);
    check_event("flush L2 event", L2, EVT_GATED);
    go_home();

    core_off();
    dirty      = 17'd20;
    flush_fail = 1'b1;
    decide(L2, '0, at);
    expect_state("flush error gated", L2, SEQ_N_WAIT, 500, at);
    check_event("flush error event", L2, EVT_TO_FLUSH);
    check("flush error go dropped", 0, flush_go[L2]);
    check("flush error clock off", 0, clk_pin[L2]);
    flush_fail = 1'b0;
    cycles(50);
    check("flush error stays gated", SEQ_N_WAIT, state[L2]);
    go_home();
    check("flush error L2 back", SEQ_RUN, state[L2]);
    dirty      = '0;
    sw_on[LLC] = 1'b0;
  endtask

  // L2 whose flush done never falls, behind a real flush interface. The
  // watchdog must end N_FLUSH as TO_FLUSH both when done sticks after the
  // first flush and when it is already high before the first go.
  task automatic test_flush_done_stuck();
    localparam int TO = 2;
    localparam int PERIOD = 16 * TO;
    int at;
    int g;
    int p;
    int t;
    int f;
    int e;
    int n;
    int w;
    int first;
    int gos;
    int reqs;
    int aborts;
    int done_at;
    int go_fall;
    int errors;
    int expected_errors;
    logic go_q;
    logic req_q;
    sw_on[LLC] = 1'b1;
    core_off();
    flush_real    = 1'b1;
    to_flush      = TO;
    dirty         = 17'd5;
    l2_done_stick = 1'b1;
    first         = evt_count[L2];

    // Stuck after the first flush: done with 5 lines left, flush again waits
    decide(L2, '0, at);
    g       = -1;
    p       = -1;
    done_at = -1;
    go_fall = -1;
    e       = -1;
    gos     = 0;
    reqs    = 0;
    aborts  = 0;
    go_q    = 1'b0;
    req_q   = 1'b0;
    n       = 0;
    while (e < 0 && n < 2000) begin
      @(negedge clk);
      if (flush_go[L2] && !go_q) begin
        gos++;
        if (g < 0) g = cyc;
      end
      if (!flush_go[L2] && go_q && go_fall < 0) go_fall = cyc;
      if (fi_req && !req_q) reqs++;
      if (fi_abort) aborts++;
      if (l2_done_pin && p < 0) p = cyc;
      if (fi_done && done_at < 0) done_at = cyc;
      if (state[L2] == SEQ_N_WAIT) e = cyc;
      go_q  = flush_go[L2];
      req_q = fi_req;
      n++;
    end
    t = p + 2;
    check("stuck done rises 4 cycles after the request", g + 5, p);
    check("stuck done flush done pulse at t+2", t + 2, done_at);
    check("stuck done go drops after done", t + 3, go_fall);
    check("stuck done N_WAIT after the first error", t + PERIOD + 2, e);
    check("stuck done one go", 1, gos);
    check("stuck done one request", 1, reqs);
    check("stuck done no abort", 0, aborts);
    check_event("stuck done event", L2, EVT_TO_FLUSH);
    check("stuck done one event", 1, evt_count[L2] - first);
    check("stuck done go low", 0, flush_go[L2]);
    check("stuck done in N_WAIT", SEQ_N_WAIT, state[L2]);
    check("stuck done gated", 1, gated[L2]);
    check("stuck done clock off", 0, clk_pin[L2]);
    check("stuck done not isolated", 0, iso[L2]);
    check("stuck done powered", 1, pwr_good[L2]);

    // The watchdog keeps firing, and the clock-gated L2 ignores it
    errors = 0;
    expected_errors = 0;
    for (int c = 0; c < 200; c++) begin
      @(negedge clk);
      if (fi_error) errors++;
      if ((cyc - t - 1) % PERIOD == 0) expected_errors++;
    end
    check("stuck done errors every 16 x limit", expected_errors, errors);
    check("stuck done stays clock gated", SEQ_N_WAIT, state[L2]);
    check("stuck done no further event", 1, evt_count[L2] - first);

    @(negedge clk);
    wake_pulse(L2, SEQ_RUN, w);
    @(negedge clk);
    check("stuck done wake clock w+1", 1, clk_pin[L2]);
    expect_state("stuck done wake runs", L2, SEQ_RUN, 20, at);
    check_event("stuck done wake event", L2, EVT_ABORT);

    // Stuck before the first go: busy from the start, no request ever
    first = evt_count[L2];
    decide(L2, '0, at);
    expect_state("stale done reaches N_FLUSH", L2, SEQ_N_FLUSH, 20, f);
    e    = -1;
    gos  = flush_go[L2];
    reqs = fi_req;
    n    = 0;
    while (e < 0 && n < 2 * PERIOD) begin
      @(negedge clk);
      if (flush_go[L2]) gos++;
      if (fi_req) reqs++;
      if (state[L2] == SEQ_N_WAIT) e = cyc;
      n++;
    end
    // Expiries continue on the period of the first stuck case
    at = t + 1 + PERIOD * ((f - t - 1 + PERIOD - 1) / PERIOD);
    check("stale done N_WAIT after the first error in N_FLUSH", at + 1, e);
    check("stale done no go", 0, gos);
    check("stale done no request", 0, reqs);
    check_event("stale done event", L2, EVT_TO_FLUSH);
    check("stale done one event", 1, evt_count[L2] - first);
    check("stale done clock off", 0, clk_pin[L2]);
    check("stale done in N_WAIT", SEQ_N_WAIT, state[L2]);

    // Done falls, and the chain goes back to the flush model
    l2_done_stick = 1'b0;
    wake_pulse(L2, SEQ_RUN, w);
    expect_state("stale done wake runs", L2, SEQ_RUN, 20, at);
    cycles(8);
    check("stale done interface at rest", 0, fi_busy);
    flush_real = 1'b0;
    to_flush   = '0;
    dirty      = '0;
    go_home();
    check("stuck done L2 back", SEQ_RUN, state[L2]);
    sw_on[LLC] = 1'b0;
  endtask

  // ===========================================================================
  // L2 waiting in N_ISO for its core
  // ===========================================================================
  // Residency counts of the L2 in the energy model since the last snapshot
  longint meter_run0;
  longint meter_cg0;
  longint meter_off0;

  task automatic meter_start();
    meter_run0 = u_meter.cyc_run[DOM_L2_0];
    meter_cg0  = u_meter.cyc_cg[DOM_L2_0];
    meter_off0 = u_meter.cyc_off[DOM_L2_0];
    meter_en   = 1'b1;
  endtask

  task automatic meter_check(input string name, input int run_exp, input int cg_exp);
    longint run;
    longint cg;
    meter_en = 1'b0;
    run      = u_meter.cyc_run[DOM_L2_0] - meter_run0;
    cg       = u_meter.cyc_cg[DOM_L2_0] - meter_cg0;
    check({name, " cycles charged running"}, run_exp, run);
    check({name, " cycles charged clock gated"}, cg_exp, cg);
    check({name, " cycles charged off"}, 0, u_meter.cyc_off[DOM_L2_0] - meter_off0);
    $display("INFO %s: %0d cycles at %0d eu/tick and %0d at %0d eu/tick, %0d eu x 1/%0d", name,
             cg, pnc_qual_energy_pkg::L2_P_CG, run, pnc_qual_energy_pkg::L2_P_RUN,
             cg * pnc_qual_energy_pkg::L2_P_CG + run * pnc_qual_energy_pkg::L2_P_RUN,
             pnc_qual_energy_pkg::CLK_PER_TICK);
  endtask

  task automatic test_l2_park();
    int at;
    int n0;
    int k;
    int a;
    int w;
    int n;
    int bad;
    int iso_cycles;
    int stopped;
    sw_on[LLC] = 1'b1;

    // Core off after the L2 save: the L2 parks, then runs the tail
    decide(CORE, 16'd20, at);
    expect_state("park core waits", CORE, SEQ_N_WAIT, 200, at);
    decide(L2, 16'd1, at);
    expect_state("park L2 saved", L2, SEQ_N_ISO, 400, n0);
    check("park clock on in the first N_ISO cycle", 1, clk_pin[L2]);
    meter_start();
    bad = 0;
    k   = -1;
    n   = 0;
    while (k < 0 && n < 1000) begin
      @(negedge clk);
      if (state[L2] != SEQ_N_ISO || iso[L2] || clk_pin[L2] || !pwr_good[L2] || !rst_n_pin[L2])
        bad++;
      if (off[CORE]) k = cyc;
      n++;
    end
    check_true("park core goes off", k > n0 + 1);
    check("park L2 in N_ISO, clock stopped, not isolated from n+1 to k", 0, bad);
    @(negedge clk);
    check("park k+1 isolation raised", 1, iso[L2]);
    check("park k+1 clock still stopped", 0, clk_pin[L2]);
    check("park k+1 still N_ISO", SEQ_N_ISO, state[L2]);
    @(negedge clk);
    check("park k+2 N_RST", SEQ_N_RST, state[L2]);
    check("park k+2 clock on", 1, clk_pin[L2]);
    check("park k+2 reset asserted", 0, rst_n_pin[L2]);
    @(negedge clk);
    meter_check("park wait to off", 2, k - n0 + 1);
    check("park k+3 N_SWOFF", SEQ_N_SWOFF, state[L2]);
    check("park k+3 clock off", 0, clk_pin[L2]);
    check("park k+3 enables off", 0, seg_en[L2]);
    expect_state("park L2 off", L2, SEQ_OFF, 100, at);
    check_event("park L2 event", L2, EVT_GATED);
    go_home();

    // Core already off: no park, N_ISO two cycles with the clock on
    core_off();
    decide(L2, '0, at);
    iso_cycles = 0;
    stopped    = 0;
    n          = 0;
    while (state[L2] != SEQ_OFF && n < 400) begin
      @(negedge clk);
      if (state[L2] == SEQ_N_ISO) begin
        iso_cycles++;
        if (!clk_pin[L2]) stopped++;
      end
      n++;
    end
    check("no park N_ISO cycles", 2, iso_cycles);
    check("no park clock stopped in N_ISO", 0, stopped);
    go_home();

    // Core clock gated for good: a wake restarts both clocks at w + 1
    decide(CORE, WAIT_INF, at);
    expect_state("park inf core waits", CORE, SEQ_N_WAIT, 200, at);
    decide(L2, 16'd1, at);
    expect_state("park inf L2 saved", L2, SEQ_N_ISO, 400, n0);
    @(negedge clk);
    meter_start();
    cycles(30);
    meter_check("park inf 30 cycles", 0, 30);
    check("park inf L2 still N_ISO", SEQ_N_ISO, state[L2]);
    check("park inf L2 not isolated", 0, iso[L2]);
    check("park inf L2 clock off", 0, clk_pin[L2]);
    check("park inf core clock off", 0, clk_pin[CORE]);
    wake_pulse(CORE, SEQ_RUN, w);
    #1;
    check("park inf core clock next", 1, clk_en_nxt[CORE]);
    check("park inf L2 clock next", 1, clk_en_nxt[L2]);
    @(negedge clk);
    check("park inf core clock at w+1", 1, clk_pin[CORE]);
    check("park inf L2 clock at w+1", 1, clk_pin[L2]);
    check("park inf L2 unwinds", SEQ_A_UNWIND, state[L2]);
    check("park inf L2 isolation low", 0, iso[L2]);
    @(negedge clk);
    check("park inf L2 RUN at w+2", SEQ_RUN, state[L2]);
    expect_state("park inf core back", CORE, SEQ_RUN, 50, at);
    check("park inf core RUN at w+5", 5, at - w);
    check_event("park inf L2 event", L2, EVT_ABORT);
    check_event("park inf core event", CORE, EVT_ABORT);
    cycles(4);

    // Wake in k+1, parked with isolation already high: clock first, then
    // isolation, RUN in a+3
    decide(CORE, 16'd20, at);
    expect_state("park late core waits", CORE, SEQ_N_WAIT, 200, at);
    decide(L2, 16'd1, at);
    n = 0;
    while (!(state[L2] == SEQ_N_ISO && iso[L2]) && n < 2000) begin
      @(negedge clk);
      n++;
    end
    check("park late L2 isolated in N_ISO", 1, iso[L2]);
    check("park late clock stopped", 0, clk_pin[L2]);
    check("park late core off", 1, off[CORE]);
    wake_pulse(L2, SEQ_RUN, a);
    #1;
    check("park late clock next", 1, clk_en_nxt[L2]);
    @(negedge clk);
    check("park late a+1 A_UNWIND", SEQ_A_UNWIND, state[L2]);
    check("park late a+1 clock on", 1, clk_pin[L2]);
    check("park late a+1 isolation held", 1, iso[L2]);
    @(negedge clk);
    check("park late a+2 A_UNWIND", SEQ_A_UNWIND, state[L2]);
    check("park late a+2 isolation low", 0, iso[L2]);
    @(negedge clk);
    check("park late a+3 RUN", SEQ_RUN, state[L2]);
    check("park late reset never asserted", 1, rst_n_pin[L2]);
    check("park late core stays off", SEQ_OFF, state[CORE]);
    check_event("park late L2 event", L2, EVT_ABORT);
    go_home();
    sw_on[LLC] = 1'b0;
  endtask

  // ===========================================================================
  // Flush done high at the request
  // ===========================================================================
  // Done already high at the first go of the flush step is FLUSH_ERR at
  // once, with the TO_FLUSH outcome. Done that rises with go is the same
  // error, and done a cycle later completes the flush.
  task automatic test_flush_done_at_go();
    localparam int TO = 2;
    localparam int PERIOD = 16 * TO;
    int at;
    int f;
    int first;
    int errors;
    int reqs;
    int w;
    sw_on[LLC] = 1'b1;
    core_off();
    flush_real = 1'b1;
    to_flush   = TO;
    dirty      = 17'd5;

    // Done high before the entry
    first         = evt_count[L2];
    l2_done_force = 1'b1;
    cycles(4);
    decide(L2, '0, at);
    expect_state("early done reaches N_FLUSH", L2, SEQ_N_FLUSH, 20, f);
    check("early done f: go low", 0, flush_go[L2]);
    check("early done f: interface not busy", 0, fi_busy);
    @(negedge clk);
    check("early done f+1: go high", 1, flush_go[L2]);
    check("early done f+1: N_FLUSH", SEQ_N_FLUSH, state[L2]);
    @(negedge clk);
    check("early done f+2: error", 1, fi_error);
    check("early done f+2: not busy", 0, fi_busy);
    check("early done f+2: clock on", 1, clk_pin[L2]);
    @(negedge clk);
    check("early done f+3: N_WAIT", SEQ_N_WAIT, state[L2]);
    check("early done f+3: go low", 0, flush_go[L2]);
    check("early done f+3: clock off", 0, clk_pin[L2]);
    check("early done f+3: wait infinite", WAIT_INF, g_dom[L2].u_seq.wait_r);
    check_event("early done event", L2, EVT_FLUSH_ERR);
    errors = 0;
    reqs   = 0;
    for (int c = 0; c < 3 * PERIOD; c++) begin
      @(negedge clk);
      if (fi_error) errors++;
      if (fi_req) reqs++;
    end
    check("early done no watchdog error after", 0, errors);
    check("early done no request", 0, reqs);
    check("early done stays clock gated", SEQ_N_WAIT, state[L2]);
    check("early done one event", 1, evt_count[L2] - first);
    check("early done not isolated", 0, iso[L2]);
    check("early done powered", 1, pwr_good[L2]);
    l2_done_force = 1'b0;
    wake_pulse(L2, SEQ_RUN, w);
    expect_state("early done wake runs", L2, SEQ_RUN, 20, at);
    check_event("early done wake event", L2, EVT_ABORT);
    cycles(4);

    // Done rising with go: the pin rises in the N_CLKGATE cycle f - 1, so
    // the synchronized done is first high in f + 1
    first = evt_count[L2];
    decide(L2, '0, at);
    expect_state("same cycle N_CLKGATE", L2, SEQ_N_CLKGATE, 20, at);
    l2_done_force = 1'b1;
    @(negedge clk);
    check("same cycle N_FLUSH", SEQ_N_FLUSH, state[L2]);
    cycles(2);
    check("same cycle error at f+2", 1, fi_error);
    @(negedge clk);
    check("same cycle N_WAIT at f+3", SEQ_N_WAIT, state[L2]);
    check_event("same cycle event", L2, EVT_FLUSH_ERR);
    check("same cycle one event", 1, evt_count[L2] - first);
    check("same cycle no request", 0, fi_req);
    l2_done_force = 1'b0;
    wake_pulse(L2, SEQ_RUN, w);
    expect_state("same cycle wake runs", L2, SEQ_RUN, 20, at);
    cycles(4);

    // Done one cycle later: the request rises, the flush completes and the
    // clean L2 powers off
    first = evt_count[L2];
    dirty = '0;
    decide(L2, '0, at);
    expect_state("late done N_FLUSH", L2, SEQ_N_FLUSH, 20, f);
    l2_done_force = 1'b1;
    reqs = 0;
    errors = 0;
    while (state[L2] != SEQ_OFF && reqs < 400) begin
      @(negedge clk);
      if (fi_error) errors++;
      if (!fi_req && cyc > f + 2) l2_done_force = 1'b0;
      reqs++;
    end
    check("late done L2 off", SEQ_OFF, state[L2]);
    check("late done no error", 0, errors);
    check_event("late done event", L2, EVT_GATED);
    check("late done one event", 1, evt_count[L2] - first);

    flush_real = 1'b0;
    to_flush   = '0;
    dirty      = '0;
    go_home();
    sw_on[LLC] = 1'b0;
  endtask

  // Event ranking while the log does not acknowledge
  task automatic test_event_rank();
    int at;
    int first;
    first              = evt_count[CORE];
    evt_auto_ack[CORE] = 1'b0;
    decide(CORE, '0, at);
    expect_state("rank commit", CORE, SEQ_N_RST, 200, at);
    wake_pulse(CORE, SEQ_RUN, at);
    expect_state("rank runs", CORE, SEQ_RUN, 200, at);
    check("rank ABORT kept over RUNNING", EVT_ABORT, evt_code[CORE]);

    // A timeout replaces a pending abort
    to_quiesce   = 16'd1;
    quiesce_mode = 1;
    decide(CORE, '0, at);
    expect_state("rank quiesce timeout", CORE, SEQ_RUN, 200, at);
    check("rank timeout replaces abort", EVT_TO_QUIESCE, evt_code[CORE]);
    quiesce_mode = 0;

    // A pending timeout survives an abort
    decide(CORE, '0, at);
    expect_state("rank save", CORE, SEQ_N_SAVE, 200, at);
    wake_pulse(CORE, SEQ_RUN, at);
    expect_state("rank abort runs", CORE, SEQ_RUN, 200, at);
    check("rank timeout kept over abort", EVT_TO_QUIESCE, evt_code[CORE]);
    check("rank still pending", 1, evt_valid[CORE]);
    evt_auto_ack[CORE] = 1'b1;
    cycles(2);
    check("rank one event logged", 1, evt_count[CORE] - first);
    check("rank acknowledged", 0, evt_valid[CORE]);
  endtask

  // Device entry on DOM_ON low and exit on DOM_ON high
  task automatic test_device();
    int at;
    sw_on[NPU] = 1'b1;
    expect_state("npu up", NPU, SEQ_RUN, 200, at);
    check("npu no restore first time", 0, restore_req[NPU]);
    sw_on[NPU] = 1'b0;
    expect_state("npu off", NPU, SEQ_OFF, 200, at);
    check_event("npu gated event", NPU, EVT_GATED);
    wake_pulse(NPU, SEQ_X_RESTORE, at);
    expect_state("npu wake", NPU, SEQ_X_RESTORE, 200, at);
    expect_state("npu wake runs", NPU, SEQ_RUN, 200, at);
    expect_state("npu off again", NPU, SEQ_OFF, 200, at);
  endtask

  // Wake of an L2 in its hold and in its flush
  task automatic test_l2_wake_steps();
    int at;
    int n;
    int first;
    sw_on[LLC] = 1'b1;

    // Hold: straight back to RUN, nothing to undo
    first = evt_count[L2];
    decide(L2, '0, at);
    expect_state("L2 wake in hold reaches N_HOLD", L2, SEQ_N_HOLD, 10, at);
    cycles(3);
    wake_pulse(L2, WAKE_ONE_CYCLE, at);
    @(negedge clk);
    check("L2 wake in hold back in RUN", SEQ_RUN, state[L2]);
    check("L2 wake in hold clock runs", 1, clk_pin[L2]);
    check("L2 wake in hold no flush", 0, flush_go[L2]);
    check_event("L2 wake in hold event", L2, EVT_ABORT);
    check("L2 wake in hold one event", 1, evt_count[L2] - first);

    // Flush: go dropped, unwind with the clock on, back to RUN
    core_off();
    dirty     = 17'd200;
    flush_len = 40;
    first     = evt_count[L2];
    decide(L2, '0, at);
    n = 0;
    while (!(state[L2] == SEQ_N_FLUSH && flush_go[L2]) && n < 500) begin
      @(negedge clk);
      n++;
    end
    check("L2 wake in flush reaches N_FLUSH", SEQ_N_FLUSH, state[L2]);
    cycles(5);
    wake_pulse(L2, WAKE_ONE_CYCLE, at);
    @(negedge clk);
    check("L2 wake in flush unwinds", SEQ_A_UNWIND, state[L2]);
    check("L2 wake in flush go dropped", 0, flush_go[L2]);
    check("L2 wake in flush clock on", 1, clk_pin[L2]);
    expect_state("L2 wake in flush back in RUN", L2, SEQ_RUN, 10, at);
    check("L2 wake in flush not isolated", 0, iso[L2]);
    check_event("L2 wake in flush event", L2, EVT_ABORT);
    check("L2 wake in flush one event", 1, evt_count[L2] - first);
    flush_len = 6;
    dirty     = '0;
    go_home();
    sw_on[LLC] = 1'b0;
  endtask

  // A core restored before its L2 waits in X_ISO for the L2's isolation
  task automatic test_parent_iso_late();
    int at;
    int n;
    int early;
    logic [TIMEOUT_W-1:0] to_restore_q;
    sw_on[LLC] = 1'b1;
    core_off();
    l2_off();
    to_restore_q = to_restore;
    to_restore = '0;
    restore_mode[L2] = 1;
    wake_pulse(CORE, SEQ_RUN, at);
    expect_state("late parent core waits in X_ISO", CORE, SEQ_X_ISO, 500, at);
    cycles(20);
    check("late parent core still in X_ISO", SEQ_X_ISO, state[CORE]);
    check("late parent core isolated", 1, iso[CORE]);
    check("late parent L2 in X_RESTORE", SEQ_X_RESTORE, state[L2]);
    check("late parent core restore dropped", 0, restore_req[CORE]);
    restore_mode[L2] = 0;
    early = 0;
    n = 0;
    while (state[CORE] != SEQ_RUN && n < 200) begin
      @(negedge clk);
      if (!iso[CORE] && iso[L2]) early++;
      n++;
    end
    check("late parent core reaches RUN", SEQ_RUN, state[CORE]);
    check("late parent L2 running", SEQ_RUN, state[L2]);
    check("late parent core isolation not released before the L2's", 0, early);
    to_restore = to_restore_q;
    cycles(8);
    sw_on[LLC] = 1'b0;
  endtask

  // Quiesce acknowledge stuck high through an unwind: timeout, then RUN
  task automatic test_unwind_timeout();
    int at;
    int unwind;
    int first;
    logic [TIMEOUT_W-1:0] to_quiesce_q;
    to_quiesce_q = to_quiesce;
    to_quiesce = 16'd1;
    decide(CORE, WAIT_INF, at);
    expect_state("unwind timeout core clock gated", CORE, SEQ_N_WAIT, 100, at);
    cycles(4);
    quiesce_mode = 2;
    first = evt_count[CORE];
    wake_pulse(CORE, SEQ_A_UNWIND, at);
    expect_state("unwind timeout unwinds", CORE, SEQ_A_UNWIND, 4, unwind);
    expect_state("unwind timeout runs", CORE, SEQ_RUN, 40, at);
    check("unwind timeout RUN 17 cycles after A_UNWIND", 17, at - unwind);
    check("unwind timeout quiesce released", 0, quiesce_req[CORE]);
    check("unwind timeout clock", 1, clk_pin[CORE]);
    check_event("unwind timeout event", CORE, EVT_TO_QUIESCE);
    check("unwind timeout events", 2, evt_count[CORE] - first);
    quiesce_mode = 0;
    to_quiesce = to_quiesce_q;
    cycles(4);
  endtask

  // Control reset in mid-entry: isolation leads switch-off by two cycles
  task automatic test_reset_mid_entry();
    int at;
    int r;
    decide(CORE, '0, at);
    expect_state("reset in save", CORE, SEQ_N_SAVE, 100, at);
    @(negedge clk);
    rst_n = 1'b0;
    r     = cyc;
    @(negedge clk);
    check("reset iso at r+1", 1, iso[CORE]);
    check("reset enables held at r+1", 2'b11, seg_en[CORE][1:0]);
    @(negedge clk);
    check("reset enables held at r+2", 2'b11, seg_en[CORE][1:0]);
    @(negedge clk);
    check("reset enables low at r+3", 2'b00, seg_en[CORE][1:0]);
    check("reset state off", SEQ_OFF, state[CORE]);
    check("reset quiesce high", 1, quiesce_req[CORE]);
    cycles(3);
    rst_n = 1'b1;
    test_boot();
  endtask

  // ===========================================================================
  // Retention tests
  // ===========================================================================
  // Expected cycles below come from the sequencer chapter's R entry and exit
  // tables: every domain model answers in its cycle and each acknowledge
  // crosses two synchronizer flops.
  localparam int SYNC = 2;

  // Lost L2 released and retried back to OFF
  task automatic l2_lost_retry(input string name);
    int at;
    ret_lose[L2] = 1'b0;
    cycles(SYNC + 2);
    pulse_retry(L2);
    expect_state({name, " retry OFF"}, L2, SEQ_OFF, 10, at);
  endtask

  task automatic ret_decide(input int i, input logic [DUR_W-1:0] w, input logic [DUR_W-1:0] promo,
                            output int at);
    dec_deep[i]  = 1'b0;
    dec_promo[i] = promo;
    decide(i, w, at);
    dec_deep[i]  = 1'b1;
    dec_promo[i] = WAIT_INF;
  endtask

  // Core into RET with its L2 held running
  task automatic core_ret(input logic [DUR_W-1:0] promo);
    int at;
    ret_decide(CORE, '0, promo, at);
    expect_state("core reaches RET", CORE, SEQ_RET, 400, at);
  endtask

  // R exit of the core from the wake at w: power good, clock, request fall,
  // reset release, isolation release and RUN, as offsets from w
  task automatic measure_rexit(input string name, input int s, input logic is_core);
    int w;
    int t_pg;
    int t_clk;
    int t_req;
    int t_rst;
    int t_iso;
    int t_run;
    int offs;
    int n;
    t_pg  = -1;
    t_clk = -1;
    t_req = -1;
    t_rst = -1;
    t_iso = -1;
    t_run = -1;
    offs  = 0;
    @(negedge clk);
    wake_pulse(CORE, SEQ_RUN, w);
    n = 0;
    while (t_run < 0 && n < 400) begin
      @(negedge clk);
      if (t_pg < 0 && pwr_good[CORE]) t_pg = cyc - w;
      if (t_clk < 0 && clk_pin[CORE]) t_clk = cyc - w;
      if (t_req < 0 && !ret_req[CORE]) t_req = cyc - w;
      if (t_rst < 0 && rst_n_pin[CORE]) t_rst = cyc - w;
      if (t_iso < 0 && !iso[CORE]) t_iso = cyc - w;
      if (t_run < 0 && state[CORE] == SEQ_RUN) t_run = cyc - w;
      if (state[CORE] == SEQ_X_RST || state[CORE] == SEQ_X_RESTORE || restore_req[CORE]) offs++;
      n++;
    end
    // Power good at w + S + 3, clock one cycle later with the reset held,
    // request fall the cycle after, its acknowledge seen low SYNC cycles
    // after that, then X_ISO and the isolation release
    check({name, " power good"}, s + 3, t_pg);
    check({name, " clock at pin"}, s + 4, t_clk);
    check({name, " request fall at pin"}, s + 5, t_req);
    check({name, " reset release at pin"}, s + 6 + SYNC, t_rst);
    check({name, " isolation release at pin"}, s + 7 + SYNC, t_iso);
    check({name, " RUN"}, is_core ? s + 11 + SYNC : s + 7 + SYNC, t_run);
    check({name, " no full restore"}, 0, offs);
    $display("INFO %s: pg w+%0d clock w+%0d request w+%0d reset w+%0d iso w+%0d RUN w+%0d", name,
             t_pg, t_clk, t_req, t_rst, t_iso, t_run);
  endtask

  // R entry of a core with wait 0, and its R exit
  task automatic test_ret_entry_exit();
    int d;
    int t_clk_off;
    int t_retain;
    int t_req;
    int t_ack;
    int t_held;
    int t_iso;
    int t_rst;
    int t_seg;
    int t_ret;
    int clock_runs;
    int entries;
    int first;
    int n;
    sw_on[L2] = 1'b1;
    first     = evt_count[CORE];
    t_clk_off = -1;
    t_retain  = -1;
    t_req     = -1;
    t_ack     = -1;
    t_held    = -1;
    t_iso     = -1;
    t_rst     = -1;
    t_seg     = -1;
    t_ret     = -1;
    clock_runs = 0;
    entries   = 0;
    ret_decide(CORE, '0, WAIT_INF, d);
    n = 0;
    while (t_ret < 0 && n < 200) begin
      if (t_clk_off < 0 && !clk_pin[CORE]) t_clk_off = cyc - d;
      if (t_clk_off >= 0 && clk_pin[CORE]) clock_runs++;
      if (t_retain < 0 && state[CORE] == SEQ_N_RETAIN) t_retain = cyc - d;
      if (t_req < 0 && ret_req[CORE]) t_req = cyc - d;
      if (t_ack < 0 && ret_ack_s[CORE]) t_ack = cyc - d;
      if (t_held < 0 && retained[CORE]) t_held = cyc - d;
      if (t_iso < 0 && iso[CORE]) t_iso = cyc - d;
      if (t_rst < 0 && !rst_n_pin[CORE]) t_rst = cyc - d;
      if (t_seg < 0 && seg_en[CORE][1:0] == 2'b00) t_seg = cyc - d;
      if (t_ret < 0 && state[CORE] == SEQ_RET) t_ret = cyc - d;
      @(negedge clk);
      if (ret_entry[CORE]) entries++;
      n++;
    end
    check("R entry clock stopped d+5", 5, t_clk_off);
    check("R entry N_RETAIN d+6", 6, t_retain);
    check("R entry request d+7", 7, t_req);
    check("R entry acknowledge seen d+9", 7 + SYNC, t_ack);
    check("R entry retained d+10", 8 + SYNC, t_held);
    check("R entry isolation d+11", 9 + SYNC, t_iso);
    check("R entry reset d+12", 10 + SYNC, t_rst);
    check("R entry switch-off d+13", 11 + SYNC, t_seg);
    check("R entry RET d+16", 12 + 2 * SYNC, t_ret);
    check("R entry clock stays off", 0, clock_runs);
    cycles(3);
    check("R entry count pulse", 1, entries);
    check("R entry one event", 1, evt_count[CORE] - first);
    check("R entry GATED", EVT_GATED, log_last(CORE));
    check("R in RET clock off", 0, clk_pin[CORE]);
    check("R in RET request high", 1, ret_req[CORE]);
    check("R in RET quiesce high", 1, quiesce_req[CORE]);
    check("R in RET isolated", 1, iso[CORE]);
    check("R in RET reset", 0, rst_n_pin[CORE]);
    check("R in RET down", 1, down[CORE]);
    check("R in RET not off", 0, off[CORE]);
    check("R in RET committed", 1, committed[CORE]);
    check("R in RET gated", 1, gated[CORE]);
    check("R in RET busy", 1, ret_busy[CORE]);
    check("R in RET no fail", 0, ret_fail[CORE]);
    cycles(40);
    check("R in RET holds", SEQ_RET, state[CORE]);

    first = evt_count[CORE];
    measure_rexit("R exit core", 2, 1'b1);
    cycles(3);
    check("R exit one event", 1, evt_count[CORE] - first);
    check("R exit RUNNING", EVT_RUNNING, log_last(CORE));
    check("R exit not retained", 0, retained[CORE]);
    check("R exit busy cleared", 0, ret_busy[CORE]);
    sw_on[L2] = 1'b0;
    cycles(5);
  endtask

  // A wake in each step of the R path. Step st is found at a negedge, with
  // iso_phase asking for isolation high and ack_phase for the acknowledge
  // seen high (N_RETAIN). The expected path is the abort table of the
  // retention chapter. A withdrawal logs ABORT only, and never isolates or
  // resets the domain.
  task automatic ret_wake_in_step(input string name, input logic [4:0] st, input logic iso_phase,
                                  input logic ack_phase, input logic [4:0] next_exp,
                                  input logic expect_gated, input int run_exp);
    int at;
    int w;
    int n;
    int falls;
    int restores;
    int first;
    int iso_fell_early;
    int iso_rose;
    int resets;
    logic withdraw;
    logic [N_SEG-1:0] en_prev;
    logic req_prev;
    logic iso_prev;
    first = evt_count[CORE];
    ret_decide(CORE, '0, WAIT_INF, at);
    n = 0;
    while (!(state[CORE] == st && (!iso_phase || iso[CORE]) && (!ack_phase || ret_ack_s[CORE]))
           && n < 400) begin
      @(negedge clk);
      n++;
    end
    withdraw = next_exp == SEQ_N_RETAIN;
    wake_pulse(CORE, SEQ_RUN, w);
    @(negedge clk);
    check({name, " next state"}, next_exp, state[CORE]);
    falls          = 0;
    restores       = 0;
    iso_fell_early = 0;
    iso_rose       = 0;
    resets         = 0;
    req_prev       = ret_req[CORE];
    iso_prev       = iso[CORE];
    en_prev        = seg_en[CORE];
    if (en_prev[1:0] != 2'b11) falls++;
    if (!rst_n_pin[CORE]) resets++;
    n = 0;
    while (state[CORE] != SEQ_RUN && n < 400) begin
      if (state[CORE] == SEQ_X_RRESTORE && !iso[CORE]) iso_fell_early++;
      req_prev = ret_req[CORE];
      if (restore_req[CORE]) restores++;
      @(negedge clk);
      if ((en_prev & ~seg_en[CORE]) != '0) falls++;
      if (iso[CORE] && !iso_prev) iso_rose++;
      if (!rst_n_pin[CORE]) resets++;
      en_prev = seg_en[CORE];
      iso_prev = iso[CORE];
      n++;
    end
    check({name, " reaches RUN"}, SEQ_RUN, state[CORE]);
    if (run_exp > 0) check({name, " RUN cycle"}, run_exp, cyc - w);
    check({name, " switched off"}, expect_gated, falls > 0);
    check({name, " isolation through the restore"}, 0, iso_fell_early);
    check({name, " isolation kept"}, 0, iso_rose);
    check({name, " no full restore"}, 0, restores);
    check({name, " request low"}, 0, ret_req[CORE]);
    if (withdraw) check({name, " never reset"}, 0, resets);
    cycles(6);
    check({name, " events"}, withdraw ? 1 : 2, evt_count[CORE] - first);
    check({name, " first event"}, expect_gated ? EVT_GATED : EVT_ABORT, evt_log[CORE][first]);
    check({name, " last event"}, withdraw ? EVT_ABORT : EVT_RUNNING, log_last(CORE));
  endtask

  // Withdrawal: a wake before the acknowledge drops the request, and the
  // clock runs again only after three consecutive low acknowledge cycles.
  // The model answers late, so its acknowledge comes after the withdrawal.
  task automatic test_ret_withdraw(input int delay);
    int at;
    int w;
    int n;
    int last_high;
    int t_unwind;
    int clock_early;
    int rerise;
    int first;
    sw_on[L2]        = 1'b1;
    ret_delay[CORE]  = delay;
    first            = evt_count[CORE];
    ret_decide(CORE, '0, WAIT_INF, at);
    n = 0;
    while (!(state[CORE] == SEQ_N_RETAIN && ret_req[CORE]) && n < 400) begin
      @(negedge clk);
      n++;
    end
    wake_pulse(CORE, SEQ_RUN, w);
    last_high   = w;
    t_unwind    = -1;
    clock_early = 0;
    rerise      = 0;
    n           = 0;
    while (t_unwind < 0 && n < 200) begin
      @(negedge clk);
      if (ret_ack_s[CORE]) last_high = cyc;
      if (ret_req[CORE]) rerise++;
      if (state[CORE] == SEQ_A_UNWIND) t_unwind = cyc;
      else if (clk_pin[CORE]) clock_early++;
      n++;
    end
    check($sformatf("withdraw %0d reaches A_UNWIND", delay), 1, t_unwind > 0);
    check($sformatf("withdraw %0d unwind after three low cycles", delay), last_high + 4, t_unwind);
    check($sformatf("withdraw %0d clock off until unwind", delay), 0, clock_early);
    check($sformatf("withdraw %0d request stays low", delay), 0, rerise);
    expect_state("withdraw runs", CORE, SEQ_RUN, 50, at);
    check($sformatf("withdraw %0d RUN four cycles after the unwind", delay), t_unwind + 4, at);
    cycles(4);
    check($sformatf("withdraw %0d one event", delay), 1, evt_count[CORE] - first);
    check($sformatf("withdraw %0d ABORT", delay), EVT_ABORT, log_last(CORE));
    check($sformatf("withdraw %0d never isolated", delay), 0, iso[CORE]);
    ret_delay[CORE] = 0;
    sw_on[L2]       = 1'b0;
    cycles(4);
  endtask

  task automatic test_ret_aborts();
    sw_on[L2] = 1'b1;
    // RUN of a core from the abort table of the chapter: a withdrawal before
    // isolation, with the acknowledge last seen high two cycles after the
    // wake, or a restore that starts isolated
    ret_wake_in_step("R abort N_RETAIN acknowledged", SEQ_N_RETAIN, 1'b0, 1'b1, SEQ_N_RETAIN, 1'b0,
                     8 + SYNC);
    ret_wake_in_step("R abort N_ISO", SEQ_N_ISO, 1'b0, 1'b0, SEQ_N_RETAIN, 1'b0, 8 + SYNC);
    ret_wake_in_step("R abort N_ISO isolated", SEQ_N_ISO, 1'b1, 1'b0, SEQ_X_RRESTORE, 1'b0,
                     8 + SYNC);
    ret_wake_in_step("R abort commit cycle", SEQ_N_RST, 1'b0, 1'b0, SEQ_X_RRESTORE, 1'b0, 8 + SYNC);
    ret_wake_in_step("R wake after commit", SEQ_N_SWOFF, 1'b0, 1'b0, SEQ_N_SWOFF, 1'b1, -1);
    sw_on[L2] = 1'b0;
    cycles(4);
    test_ret_withdraw(0);
    test_ret_withdraw(1);
    test_ret_withdraw(3);
  endtask

  // Promotion of a core under a running L2: P ticks counted in RET, the
  // power-up of an R exit with quiesce held, then the OFF entry from N_SAVE
  task automatic test_ret_promote_core();
    int at;
    int ticks;
    int last_tick;
    int t_seg;
    int starts;
    int qdrops;
    int seen_xq;
    int restores;
    int first;
    int t_save;
    sw_on[L2] = 1'b1;
    first     = evt_count[CORE];
    core_ret(16'd3);
    ticks     = 0;
    last_tick = -1;
    t_seg     = -1;
    while (t_seg < 0) begin
      if (tick && state[CORE] == SEQ_RET) begin
        ticks++;
        last_tick = cyc;
      end
      @(negedge clk);
      if (state[CORE] == SEQ_X_SEG) t_seg = cyc;
    end
    check("promote core ticks counted", 3, ticks);
    check("promote core starts two cycles after the last tick", 2, t_seg - last_tick);
    check("promote core start pulse", 1, promo_start[CORE]);
    check("promote core busy", 1, ret_busy[CORE]);
    starts  = 0;
    qdrops  = 0;
    seen_xq = 0;
    t_save  = -1;
    while (state[CORE] != SEQ_OFF) begin
      @(negedge clk);
      if (t_save < 0 && state[CORE] == SEQ_N_SAVE) t_save = cyc;
      if (promo_start[CORE]) starts++;
      if (!quiesce_req[CORE]) qdrops++;
      if (state[CORE] == SEQ_X_QUIESCE || state[CORE] == SEQ_RUN) seen_xq++;
    end
    check("promote core one start pulse", 0, starts);
    check("promote core N_SAVE at w + S + 9", 2 + 8, t_save - t_seg);
    check("promote core quiesce held", 0, qdrops);
    check("promote core skips the quiesce release", 0, seen_xq);
    check("promote core busy cleared at OFF", 0, ret_busy[CORE]);
    check("promote core off", 1, off[CORE]);
    cycles(3);
    check("promote core events", 2, evt_count[CORE] - first);
    check("promote core R event", EVT_GATED, evt_log[CORE][first]);
    check("promote core OFF event", EVT_GATED, log_last(CORE));

    // The next exit restores the save of the promotion
    restores = 0;
    wake_pulse(CORE, SEQ_RUN, at);
    while (state[CORE] != SEQ_RUN) begin
      @(negedge clk);
      if (restore_req[CORE]) restores++;
    end
    check_true("promote core exit restores", restores > 0);
    sw_on[L2] = 1'b0;
    cycles(4);
  endtask

  // A core whose promotion wait ends while its L2 is clock gated is only
  // marked, and promotes in the first cycle its L2 is in RUN
  task automatic test_ret_promote_marked();
    int at;
    int t_run;
    int t_seg;
    int n;
    core_ret(16'd2);
    decide(L2, WAIT_INF, at);
    expect_state("marked L2 in wait", L2, SEQ_N_WAIT, 200, at);
    cycles(TICK_PERIOD * 6);
    check("marked core stays in RET", SEQ_RET, state[CORE]);
    check("marked L2 stays clock gated", SEQ_N_WAIT, state[L2]);
    check("marked no promotion", 0, promo_start[CORE]);
    wake_pulse(L2, SEQ_RUN, at);
    t_run = -1;
    t_seg = -1;
    n     = 0;
    while (t_seg < 0 && n < 200) begin
      @(negedge clk);
      if (t_run < 0 && state[L2] == SEQ_RUN) t_run = cyc;
      if (state[CORE] == SEQ_X_SEG) t_seg = cyc;
      n++;
    end
    check("marked core promotes the cycle after its L2 runs", t_run + 1, t_seg);
    expect_state("marked core reaches OFF", CORE, SEQ_OFF, 400, at);
    cycles(4);
    check("marked L2 still running", SEQ_RUN, state[L2]);
    go_home();
  endtask

  // An L2 leaving its wait with depth OFF holds its flush while its core is
  // in R, promotes the core, and flushes once the core is OFF
  task automatic test_ret_l2_deep();
    int at;
    int early;
    int core_up_unclocked;
    int t_core_off;
    int t_go;
    sw_on[LLC] = 1'b1;
    core_ret(WAIT_INF);
    decide(L2, '0, at);
    early             = 0;
    core_up_unclocked = 0;
    t_core_off        = -1;
    t_go              = -1;
    while (state[L2] != SEQ_OFF && early < 1000000) begin
      @(negedge clk);
      if (flush_go[L2] && t_go < 0) t_go = cyc;
      if (state[CORE] == SEQ_OFF && t_core_off < 0) t_core_off = cyc;
      if ((seg_en[CORE] & ~seg_en_q[CORE]) != '0 && !clk_pin[L2]) core_up_unclocked++;
      if (flush_go[L2] && ret_busy[CORE]) early++;
    end
    check("L2 deep reaches OFF", SEQ_OFF, state[L2]);
    check("L2 deep no flush while the core is busy", 0, early);
    check_true("L2 deep core OFF before the flush", t_core_off > 0 && t_core_off < t_go);
    check("L2 deep core powered only under a clocked L2", 0, core_up_unclocked);
    check("L2 deep core off", SEQ_OFF, state[CORE]);
    go_home();
    sw_on[LLC] = 1'b0;
  endtask

  // Depth raised to OFF for a core still in its wait when the L2 promotes
  task automatic test_ret_depth_raise();
    int at;
    int retains;
    ret_decide(CORE, 16'd1000, WAIT_INF, at);
    expect_state("depth core waits", CORE, SEQ_N_WAIT, 200, at);
    sw_on[LLC] = 1'b1;
    decide(L2, '0, at);
    retains = 0;
    while (state[CORE] != SEQ_OFF) begin
      @(negedge clk);
      if (state[CORE] == SEQ_N_RETAIN || ret_req[CORE]) retains++;
    end
    check("depth core takes the OFF path", 0, retains);
    expect_state("depth L2 off", L2, SEQ_OFF, 2000, at);
    go_home();
    sw_on[LLC] = 1'b0;
  endtask

  // The L2 waits in N_WAIT for its core to commit, the core's clock-gate
  // wake keeps its latency, and both then enter and leave R
  task automatic test_ret_l2_retain();
    int at;
    int w;
    int t_swoff;
    int t_retain;
    int early;
    int n;
    sw_on[LLC] = 1'b1;
    ret_decide(CORE, WAIT_INF, WAIT_INF, at);
    expect_state("L2 R core waits", CORE, SEQ_N_WAIT, 200, at);
    // A nonzero wait, so that no cluster promotion cuts the core's wait
    ret_decide(L2, 16'd1, WAIT_INF, at);
    expect_state("L2 R waits gated", L2, SEQ_N_WAIT, 200, at);
    cycles(TICK_PERIOD * 4);
    check("L2 R still waits", SEQ_N_WAIT, state[L2]);
    check("L2 R no request", 0, ret_req[L2]);
    check("L2 R clock off", 0, clk_pin[L2]);
    @(negedge clk);
    wake_pulse(CORE, SEQ_RUN, w);
    @(negedge clk);
    check("L2 R core clock w+1", 1, clk_pin[CORE]);
    check("L2 R L2 clock w+1", 1, clk_pin[L2]);
    expect_state("L2 R core back", CORE, SEQ_RUN, 50, at);
    expect_state("L2 R L2 back", L2, SEQ_RUN, 50, at);
    cycles(4);

    // Both in R: the L2 retains the cycle after the core commits
    ret_decide(L2, '0, WAIT_INF, at);
    ret_decide(CORE, '0, WAIT_INF, at);
    dirty    = 17'd100;
    t_swoff  = -1;
    t_retain = -1;
    early    = 0;
    n        = 0;
    while (state[L2] != SEQ_RET && n < 1000) begin
      @(negedge clk);
      if (t_swoff < 0 && state[CORE] == SEQ_N_SWOFF) t_swoff = cyc;
      if (t_retain < 0 && state[L2] == SEQ_N_RETAIN) t_retain = cyc;
      if (iso[L2] && !down[CORE]) early++;
      n++;
    end
    check("L2 R reaches RET", SEQ_RET, state[L2]);
    check("L2 R retains the cycle after the core commits", t_swoff + 1, t_retain);
    check("L2 R isolation only over a core down", 0, early);
    check("L2 R core in RET", SEQ_RET, state[CORE]);
    check("L2 R counts as on for the LLC", 0, off[L2]);
    cycles(20);

    // A core wake brings the L2 up first
    early = 0;
    wake_pulse(CORE, SEQ_RUN, w);
    while (state[CORE] != SEQ_RUN) begin
      @(negedge clk);
      if ((seg_en[CORE] & ~seg_en_q[CORE]) != '0 && !pwr_good[L2]) early++;
    end
    check("L2 R wake core under a powered L2", 0, early);
    check("L2 R wake L2 runs", SEQ_RUN, state[L2]);
    dirty = '0;
    sw_on[LLC] = 1'b0;
    cycles(4);
  endtask

  // Cluster sequence: L2 and core in R, the L2's promotion wait ends, the L2
  // powers up and holds at its flush, the core is promoted beneath it, then
  // the L2 flushes and reaches OFF
  task automatic test_ret_cluster();
    int at;
    int core_up_early;
    int early_go;
    int l2_starts;
    int core_starts;
    sw_on[LLC] = 1'b1;
    core_ret(WAIT_INF);
    ret_decide(L2, '0, 16'd3, at);
    expect_state("cluster L2 in RET", L2, SEQ_RET, 400, at);
    dirty         = 17'd50;
    core_up_early = 0;
    early_go      = 0;
    l2_starts     = 0;
    core_starts   = 0;
    while (state[L2] != SEQ_OFF) begin
      @(negedge clk);
      if (promo_start[L2]) l2_starts++;
      if (promo_start[CORE]) core_starts++;
      if ((seg_en[CORE] & ~seg_en_q[CORE]) != '0 && (!clk_pin[L2] || iso[L2])) core_up_early++;
      if (flush_go[L2] && state[CORE] != SEQ_OFF) early_go++;
    end
    check("cluster L2 promoted once", 1, l2_starts);
    check("cluster core promoted once", 1, core_starts);
    check("cluster core powered after its L2 runs", 0, core_up_early);
    check("cluster flush only once the core is OFF", 0, early_go);
    check("cluster core OFF", SEQ_OFF, state[CORE]);
    check("cluster L2 OFF", 1, off[L2]);
    go_home();
    sw_on[LLC] = 1'b0;
  endtask

  // A promoted core that times out in its save stops the flush hold: the L2
  // is left clock gated with an infinite wait and never flushes
  task automatic test_ret_cluster_fail();
    int at;
    int gos;
    sw_on[LLC]      = 1'b1;
    core_ret(WAIT_INF);
    to_save         = 16'd1;
    save_mode[CORE] = 1;
    decide(L2, '0, at);
    gos = 0;
    at  = 0;
    while (!(state[L2] == SEQ_N_WAIT && state[CORE] == SEQ_N_WAIT) && at < 1000) begin
      @(negedge clk);
      if (flush_go[L2]) gos++;
      at++;
    end
    check("fail core gated", SEQ_N_WAIT, state[CORE]);
    check("fail core marked", 1, ret_fail[CORE]);
    check_event("fail core event", CORE, EVT_TO_SAVE);
    check("fail L2 gated", SEQ_N_WAIT, state[L2]);
    check("fail L2 never flushed", 0, gos);
    cycles(40);
    check("fail L2 stays gated", SEQ_N_WAIT, state[L2]);
    check("fail L2 clock off", 0, clk_pin[L2]);
    check("fail core quiesced", 1, quiesce_req[CORE]);
    save_mode[CORE] = 0;
    to_save         = '0;
    wake_pulse(CORE, SEQ_RUN, at);
    expect_state("fail core wakes", CORE, SEQ_RUN, 100, at);
    check("fail L2 wakes", SEQ_RUN, state[L2]);
    check("fail cleared", 0, ret_fail[CORE]);
    sw_on[LLC] = 1'b0;
    cycles(4);
  endtask

  // Retain timeout: R_FAULT with the request held, a wake kept until a full
  // rise and fall of a late acknowledge; then a retry without a wake
  task automatic test_ret_retain_timeout();
    int at;
    int t_retain;
    int last_high;
    int t_unwind;
    int clock_on;
    sw_on[L2]       = 1'b1;
    to_retain       = 16'd1;
    ret_mode[CORE]  = 1;
    ret_decide(CORE, '0, WAIT_INF, at);
    expect_state("retain timeout in N_RETAIN", CORE, SEQ_N_RETAIN, 100, t_retain);
    expect_state("retain timeout faults", CORE, SEQ_R_FAULT, 100, at);
    check("retain timeout cycle", 17, at - t_retain);
    check_event("retain timeout event", CORE, EVT_TO_RETAIN);
    check("R_FAULT clock off", 0, clk_pin[CORE]);
    check("R_FAULT request held", 1, ret_req[CORE]);
    check("R_FAULT quiesce held", 1, quiesce_req[CORE]);
    check("R_FAULT faulted", 1, faulted[CORE]);
    check("R_FAULT gated", 1, gated[CORE]);
    check("R_FAULT fail", 1, ret_fail[CORE]);
    check("R_FAULT not isolated", 0, iso[CORE]);
    wake_pulse(CORE, SEQ_RUN, at);
    clock_on = 0;
    repeat (30) begin
      @(negedge clk);
      if (clk_pin[CORE]) clock_on++;
    end
    check("R_FAULT wake kept", SEQ_R_FAULT, state[CORE]);
    check("R_FAULT wake no clock", 0, clock_on);

    // The late acknowledge rises and falls, then the wake is served
    ret_mode[CORE] = 0;
    last_high      = cyc;
    t_unwind       = -1;
    at             = 0;
    while (t_unwind < 0 && at < 200) begin
      @(negedge clk);
      if (ret_ack_s[CORE]) last_high = cyc;
      if (state[CORE] == SEQ_A_UNWIND) t_unwind = cyc;
      else if (clk_pin[CORE]) clock_on++;
      at++;
    end
    check("R_FAULT late acknowledge unwinds after three low cycles", last_high + 4, t_unwind);
    check("R_FAULT late acknowledge no clock before", 0, clock_on);
    expect_state("R_FAULT wake runs", CORE, SEQ_RUN, 50, at);
    check("R_FAULT fail cleared", 0, ret_fail[CORE]);
    cycles(4);

    // Retry without a wake: clock gated with an infinite wait
    ret_mode[CORE] = 1;
    ret_decide(CORE, '0, WAIT_INF, at);
    expect_state("retain timeout again", CORE, SEQ_R_FAULT, 200, at);
    cycles(10);
    pulse_retry(CORE);
    @(negedge clk);
    check("R_FAULT retry drops the request", 0, ret_req[CORE]);
    expect_state("R_FAULT retry gated", CORE, SEQ_N_WAIT, 20, at);
    check("R_FAULT retry clock off", 0, clk_pin[CORE]);
    cycles(20);
    check("R_FAULT retry stays gated", SEQ_N_WAIT, state[CORE]);
    ret_mode[CORE] = 0;
    wake_pulse(CORE, SEQ_RUN, at);
    expect_state("R_FAULT retry wakes", CORE, SEQ_RUN, 50, at);
    to_retain = '0;
    sw_on[L2] = 1'b0;
    cycles(4);
  endtask

  // Restore timeout: the acknowledge stays high, X_HOLD, retry from X_CLK
  task automatic test_ret_restore_timeout();
    int at;
    int x;
    int offs;
    sw_on[L2]      = 1'b1;
    to_rrestore    = 16'd1;
    core_ret(WAIT_INF);
    ret_mode[CORE] = 2;
    wake_pulse(CORE, SEQ_RUN, at);
    expect_state("rrestore timeout restores", CORE, SEQ_X_RRESTORE, 100, x);
    expect_state("rrestore timeout holds", CORE, SEQ_X_HOLD, 100, at);
    check("rrestore timeout cycle", 17, at - x);
    check_event("rrestore timeout event", CORE, EVT_TO_RRESTORE);
    check("rrestore hold clock off", 0, clk_pin[CORE]);
    check("rrestore hold reset", 0, rst_n_pin[CORE]);
    check("rrestore hold isolated", 1, iso[CORE]);
    check("rrestore hold faulted", 1, faulted[CORE]);
    check("rrestore hold retained", 1, retained[CORE]);
    cycles(20);
    check("rrestore hold waits", SEQ_X_HOLD, state[CORE]);

    // The domain puts its state back once its clock runs again
    pulse_retry(CORE);
    expect_state("rrestore retry restores", CORE, SEQ_X_RRESTORE, 50, at);
    ret_mode[CORE] = 0;
    offs = 0;
    while (state[CORE] != SEQ_RUN && offs < 1000) begin
      @(negedge clk);
      if (state[CORE] == SEQ_X_RESTORE || state[CORE] == SEQ_X_RST) offs = 1000;
      offs++;
    end
    check("rrestore retry runs", SEQ_RUN, state[CORE]);
    check_true("rrestore retry no full restore", offs < 1000);
    to_rrestore = '0;
    sw_on[L2]   = 1'b0;
    cycles(4);
  endtask

  // Lost retention in RET: R_LOST, isolation then segments dropped, wakes
  // ignored, a retry to OFF and a cold exit with no restore
  task automatic test_ret_lost();
    int t;
    int at;
    int restores;
    sw_on[L2] = 1'b1;
    core_ret(WAIT_INF);
    cycles(10);
    @(negedge clk);
    ret_lose[CORE] = 1'b1;
    t              = cyc;
    expect_state("lost R_LOST", CORE, SEQ_R_LOST, 20, at);
    check("lost three cycles after the pin", 3, at - t);
    check_event("lost event", CORE, EVT_RET_LOST);
    check("lost request low", 0, ret_req[CORE]);
    check("lost isolated", 1, iso[CORE]);
    check("lost reset", 0, rst_n_pin[CORE]);
    check("lost clock off", 0, clk_pin[CORE]);
    check("lost enables low", 0, seg_en[CORE]);
    check("lost off", 1, off[CORE]);
    check("lost down", 1, down[CORE]);
    check("lost faulted", 1, faulted[CORE]);
    check("lost status", 1, lost[CORE]);
    check("lost not retained", 0, retained[CORE]);
    check("lost fail", 1, ret_fail[CORE]);
    wake_pulse(CORE, WAKE_ONE_CYCLE, at);
    own_wake[CORE] = 1'b1;
    cycles(30);
    check("lost wake ignored", SEQ_R_LOST, state[CORE]);
    own_wake[CORE] = 1'b0;
    ret_lose[CORE] = 1'b0;
    pulse_retry(CORE);
    expect_state("lost retry OFF", CORE, SEQ_OFF, 10, at);
    check("lost retry fail cleared", 0, ret_fail[CORE]);
    restores = 0;
    wake_pulse(CORE, SEQ_RUN, at);
    while (state[CORE] != SEQ_RUN) begin
      @(negedge clk);
      if (restore_req[CORE] || state[CORE] == SEQ_X_RRESTORE) restores++;
    end
    check("lost cold exit without restore", 0, restores);
    sw_on[L2] = 1'b0;
    cycles(4);
  endtask

  // Switch-off timeout after an R commit: FAULT keeps the depth, the next
  // exit runs the retention restore; a loss in FAULT ranks above the timeout
  task automatic test_ret_fault();
    int at;
    int offs;
    sw_on[L2]            = 1'b1;
    to_switch            = 16'd1;
    seg_stuck_high[CORE] = 4'b0010;
    ret_decide(CORE, '0, WAIT_INF, at);
    expect_state("R fault", CORE, SEQ_FAULT, 200, at);
    check_event("R fault event", CORE, EVT_TO_SWITCH);
    check("R fault retained", 1, retained[CORE]);
    check("R fault request held", 1, ret_req[CORE]);
    check("R fault not off", 0, off[CORE]);
    check("R fault down", 1, down[CORE]);
    check("R fault committed", 1, committed[CORE]);
    check("R fault fail", 1, ret_fail[CORE]);
    seg_stuck_high[CORE] = '0;
    wake_pulse(CORE, SEQ_RUN, at);
    offs = 0;
    while (state[CORE] != SEQ_RUN && offs < 1000) begin
      @(negedge clk);
      if (state[CORE] == SEQ_X_RESTORE || state[CORE] == SEQ_X_RST) offs = 1000;
      offs++;
    end
    check("R fault exit runs", SEQ_RUN, state[CORE]);
    check_true("R fault exit uses the retention restore", offs < 1000);
    cycles(4);

    // RET_LOST replaces a pending timeout
    evt_auto_ack[CORE]   = 1'b0;
    seg_stuck_high[CORE] = 4'b0010;
    ret_decide(CORE, '0, WAIT_INF, at);
    expect_state("R fault again", CORE, SEQ_FAULT, 200, at);
    check("R fault timeout pending", EVT_TO_SWITCH, evt_code[CORE]);
    ret_lose[CORE] = 1'b1;
    expect_state("R fault lost", CORE, SEQ_R_LOST, 20, at);
    @(negedge clk);
    check("R fault RET_LOST replaces the timeout", EVT_RET_LOST, evt_code[CORE]);
    evt_auto_ack[CORE]   = 1'b1;
    seg_stuck_high[CORE] = '0;
    ret_lose[CORE]       = 1'b0;
    // A retry counts once the stuck acknowledge has been seen low
    cycles(SYNC + 1);
    pulse_retry(CORE);
    expect_state("R fault lost retry", CORE, SEQ_OFF, 10, at);
    to_switch = '0;
    wake_pulse(CORE, SEQ_RUN, at);
    expect_state("R fault lost wakes", CORE, SEQ_RUN, 200, at);
    sw_on[L2] = 1'b0;
    cycles(4);
  endtask

  // Retain step on a rail below its retention VID: the acknowledge is held
  // with the clock off and nothing isolated, the retain timeout stands
  // still, and the commit follows the rail. A wake in the hold withdraws
  // the request, and a loss in it isolates before the reset.
  task automatic test_ret_vid_hold();
    int at;
    int v;
    int w;
    int t;
    int n;
    int bad;
    int first;
    int last_high;
    int t_iso;
    int t_rst;
    int t_seg;
    int t_ret;
    int t_unwind;
    int isos;
    int resets;
    int clock_on;
    sw_on[L2]        = 1'b1;
    to_retain        = 16'd1;
    ret_vid_ok[CORE] = 1'b0;
    first            = evt_count[CORE];
    ret_decide(CORE, '0, WAIT_INF, at);
    n = 0;
    while (!(state[CORE] == SEQ_N_RETAIN && retained[CORE]) && n < 400) begin
      @(negedge clk);
      n++;
    end
    check("vid hold retained in N_RETAIN", 1, retained[CORE]);
    // Well past the 16-cycle retain timeout
    bad = 0;
    repeat (100) begin
      @(negedge clk);
      if (state[CORE] != SEQ_N_RETAIN || iso[CORE] || clk_pin[CORE] || !rst_n_pin[CORE]
          || seg_en[CORE][1:0] != 2'b11 || !ret_req[CORE] || !retained[CORE])
        bad++;
    end
    check("vid hold held clock off, unisolated and powered", 0, bad);
    check("vid hold no timeout event", 0, evt_count[CORE] - first);

    // Rail ready in cycle v: N_ISO in v + 1, then the entry table
    ret_vid_ok[CORE] = 1'b1;
    v                = cyc;
    t_iso            = -1;
    t_rst            = -1;
    t_seg            = -1;
    t_ret            = -1;
    n                = 0;
    @(negedge clk);
    check("vid hold N_ISO the cycle after the rail", SEQ_N_ISO, state[CORE]);
    while (t_ret < 0 && n < 100) begin
      @(negedge clk);
      if (t_iso < 0 && iso[CORE]) t_iso = cyc - v;
      if (t_rst < 0 && !rst_n_pin[CORE]) t_rst = cyc - v;
      if (t_seg < 0 && seg_en[CORE][1:0] == 2'b00) t_seg = cyc - v;
      if (t_ret < 0 && state[CORE] == SEQ_RET) t_ret = cyc - v;
      n++;
    end
    check("vid hold isolation v+2", 2, t_iso);
    check("vid hold reset v+3", 3, t_rst);
    check("vid hold switch-off v+4", 4, t_seg);
    check("vid hold RET v+7", 5 + SYNC, t_ret);
    cycles(3);
    check("vid hold GATED only", 1, evt_count[CORE] - first);
    check("vid hold GATED", EVT_GATED, log_last(CORE));
    measure_rexit("vid hold R exit", 2, 1'b1);
    cycles(4);

    // A wake in the hold withdraws: no isolation, no reset, no timeout
    ret_vid_ok[CORE] = 1'b0;
    first            = evt_count[CORE];
    ret_decide(CORE, '0, WAIT_INF, at);
    n = 0;
    while (!(state[CORE] == SEQ_N_RETAIN && retained[CORE]) && n < 400) begin
      @(negedge clk);
      n++;
    end
    cycles(60);
    wake_pulse(CORE, SEQ_RUN, w);
    last_high = w;
    t_unwind  = -1;
    isos      = 0;
    resets    = 0;
    clock_on  = 0;
    n         = 0;
    while (state[CORE] != SEQ_RUN && n < 200) begin
      if (ret_ack_s[CORE]) last_high = cyc;
      if (t_unwind < 0 && state[CORE] == SEQ_A_UNWIND) t_unwind = cyc;
      if (t_unwind < 0 && clk_pin[CORE]) clock_on++;
      if (iso[CORE]) isos++;
      if (!rst_n_pin[CORE]) resets++;
      @(negedge clk);
      n++;
    end
    check("vid hold wake unwinds after three low cycles", last_high + 4, t_unwind);
    check("vid hold wake RUN four cycles later", t_unwind + 4, cyc);
    check("vid hold wake clock off until the unwind", 0, clock_on);
    check("vid hold wake never isolated", 0, isos);
    check("vid hold wake never reset", 0, resets);
    check("vid hold wake not retained", 0, retained[CORE]);
    cycles(4);
    check("vid hold wake ABORT only", 1, evt_count[CORE] - first);
    check("vid hold wake ABORT", EVT_ABORT, log_last(CORE));

    // A loss in the hold: R_LOST three cycles after the pin, isolation one
    // cycle later, then the reset and the switch-off together
    ret_decide(CORE, '0, WAIT_INF, at);
    n = 0;
    while (!(state[CORE] == SEQ_N_RETAIN && retained[CORE]) && n < 400) begin
      @(negedge clk);
      n++;
    end
    cycles(5);
    ret_lose[CORE] = 1'b1;
    t              = cyc;
    t_iso          = -1;
    t_rst          = -1;
    t_seg          = -1;
    clock_on       = 0;
    expect_state("vid hold loss R_LOST", CORE, SEQ_R_LOST, 20, at);
    check("vid hold loss three cycles after the pin", 3, at - t);
    check("vid hold loss unisolated on entry", 0, iso[CORE]);
    check("vid hold loss reset not yet asserted", 1, rst_n_pin[CORE]);
    repeat (6) begin
      @(negedge clk);
      if (t_iso < 0 && iso[CORE]) t_iso = cyc - t;
      if (t_rst < 0 && !rst_n_pin[CORE]) t_rst = cyc - t;
      if (t_seg < 0 && seg_en[CORE][1:0] == 2'b00) t_seg = cyc - t;
      if (clk_pin[CORE]) clock_on++;
    end
    check("vid hold loss isolation t+4", 4, t_iso);
    check("vid hold loss reset t+5", 5, t_rst);
    check("vid hold loss switch-off t+5", 5, t_seg);
    check("vid hold loss clock off", 0, clock_on);
    check("vid hold loss RET_LOST", EVT_RET_LOST, log_last(CORE));
    ret_lose[CORE]   = 1'b0;
    ret_vid_ok[CORE] = 1'b1;
    to_retain        = '0;
    pulse_retry(CORE);
    expect_state("vid hold loss retry OFF", CORE, SEQ_OFF, 10, at);
    go_home();
    sw_on[L2] = 1'b0;
    cycles(4);
  endtask

  // The L2 in the R path of its entry waits unisolated in N_ISO while the
  // core's switch still reads on. A wake there withdraws without
  // isolation; a loss there waits for the core to be dark before it
  // isolates, resets and switches off, and drops a wake the core kept.
  task automatic l2_wait_in_iso();
    int at;
    to_switch            = '0;
    seg_stuck_high[CORE] = 4'b0010;
    decide(CORE, '0, at);
    expect_state("L2 iso wait core switching off", CORE, SEQ_N_SWOFF, 400, at);
    ret_decide(L2, '0, WAIT_INF, at);
    expect_state("L2 iso wait L2 in N_ISO", L2, SEQ_N_ISO, 400, at);
    cycles(10);
    check("L2 iso wait still in N_ISO", SEQ_N_ISO, state[L2]);
    check("L2 iso wait unisolated", 0, iso[L2]);
    check("L2 iso wait clock off", 0, clk_pin[L2]);
    check("L2 iso wait retained", 1, retained[L2]);
  endtask

  task automatic test_ret_l2_iso_wait();
    int at;
    int w;
    int t;
    int r;
    int n;
    int first;
    int isos;
    int resets;
    int early;
    int t_iso;
    int t_rst;
    int t_seg;
    int t_core_off;
    sw_on[LLC] = 1'b1;

    // Wake: withdrawal through N_RETAIN, isolation never raised
    l2_wait_in_iso();
    first = evt_count[L2];
    wake_pulse(L2, SEQ_RUN, w);
    @(negedge clk);
    check("L2 iso wake withdraws", SEQ_N_RETAIN, state[L2]);
    isos   = 0;
    resets = 0;
    n      = 0;
    while (state[L2] != SEQ_RUN && n < 200) begin
      if (iso[L2]) isos++;
      if (!rst_n_pin[L2]) resets++;
      @(negedge clk);
      n++;
    end
    check("L2 iso wake runs", SEQ_RUN, state[L2]);
    check("L2 iso wake never isolated", 0, isos);
    check("L2 iso wake never reset", 0, resets);
    cycles(4);
    check("L2 iso wake ABORT only", 1, evt_count[L2] - first);
    check("L2 iso wake ABORT", EVT_ABORT, log_last(L2));
    seg_stuck_high[CORE] = '0;
    expect_state("L2 iso wake core off", CORE, SEQ_OFF, 50, at);
    go_home();

    // Loss: R_LOST waits unisolated and powered until the core is dark
    l2_wait_in_iso();
    first        = evt_count[L2];
    ret_lose[L2] = 1'b1;
    t            = cyc;
    expect_state("L2 iso loss R_LOST", L2, SEQ_R_LOST, 20, at);
    check("L2 iso loss three cycles after the pin", 3, at - t);
    cycles(20);
    check("L2 iso loss waits unisolated", 0, iso[L2]);
    check("L2 iso loss stays powered", 4'hF, seg_en[L2]);
    check("L2 iso loss clock off", 0, clk_pin[L2]);
    check("L2 iso loss reset not asserted unisolated", 1, rst_n_pin[L2]);
    pulse_retry(L2);
    cycles(2);
    check("L2 iso loss retry ignored before the switch-off", SEQ_R_LOST, state[L2]);

    // Core dark in r + 3: isolation in r + 4, reset and switch-off in r + 5
    seg_stuck_high[CORE] = '0;
    r                    = cyc;
    t_iso                = -1;
    t_rst                = -1;
    t_seg                = -1;
    t_core_off           = -1;
    early                = 0;
    n                    = 0;
    while (t_seg < 0 && n < 50) begin
      @(negedge clk);
      if (t_core_off < 0 && state[CORE] == SEQ_OFF) t_core_off = cyc - r;
      if (t_iso < 0 && iso[L2]) t_iso = cyc - r;
      if (t_rst < 0 && !rst_n_pin[L2]) t_rst = cyc - r;
      if (t_seg < 0 && seg_en[L2] == '0) t_seg = cyc - r;
      if (iso[L2] && !iso_q[L2] && !(down[CORE] && core_switch_off)) early++;
      n++;
    end
    check("L2 iso loss core OFF r+3", 1 + SYNC, t_core_off);
    check("L2 iso loss isolation r+4", 2 + SYNC, t_iso);
    check("L2 iso loss reset r+5", 3 + SYNC, t_rst);
    check("L2 iso loss switch-off r+5", 3 + SYNC, t_seg);
    check("L2 iso loss isolated only over a dark core", 0, early);
    check("L2 iso loss clock stays off", 0, clk_pin[L2]);
    check("L2 iso loss RET_LOST", EVT_RET_LOST, log_last(L2));
    check("L2 iso loss one event", 1, evt_count[L2] - first);
    @(negedge clk);
    l2_lost_retry("L2 iso loss");
    go_home();

    // A wake kept by the core in the cycle its L2 sees the loss is dropped
    l2_wait_in_iso();
    ret_lose[L2] = 1'b1;
    cycles(2);
    own_wake[CORE]  = 1'b1;
    wake_from[CORE] = cyc + 1000000;
    @(negedge clk);
    check("L2 iso kept wake L2 lost", SEQ_R_LOST, state[L2]);
    cycles(3);
    seg_stuck_high[CORE] = '0;
    expect_state("L2 iso kept wake core off", CORE, SEQ_OFF, 20, at);
    cycles(20);
    check("L2 iso kept wake core stays off", SEQ_OFF, state[CORE]);
    check("L2 iso kept wake L2 switched off", 4'h0, seg_en[L2]);
    own_wake[CORE] = 1'b0;
    l2_lost_retry("L2 iso kept wake");
    go_home();
    sw_on[LLC] = 1'b0;
    cycles(4);
  endtask

  // The L2 loses its retained state in its R exit with the core switching
  // on beneath it. The core is switched off again, to OFF or back to RET
  // with its request held, and the L2 drops its switches only once the
  // core is dark.
  task automatic test_ret_l2_lost_exit(input logic core_in_r);
    int at;
    int t;
    int n;
    int early;
    int up_unpowered;
    int core_clock;
    int core_run;
    int req_falls;
    int t_swoff;
    int t_l2_off;
    int t_core_down;
    string name;
    name       = core_in_r ? "L2 lost exit, core in R" : "L2 lost exit, core off";
    sw_on[LLC] = 1'b1;
    if (core_in_r) core_ret(WAIT_INF);
    else core_off();
    ret_decide(L2, '0, WAIT_INF, at);
    expect_state({name, " L2 in RET"}, L2, SEQ_RET, 400, at);
    cycles(5);
    ready[L2] = 1'b0;
    wake_pulse(CORE, WAKE_ONE_CYCLE, at);
    n = 0;
    while (seg_en[CORE][1:0] == 2'b00 && n < 200) begin
      @(negedge clk);
      n++;
    end
    check({name, " core switching on"}, 1, seg_en[CORE][1:0] != 2'b00);
    check({name, " L2 waits in X_CLK"}, SEQ_X_CLK, state[L2]);
    ret_lose[L2] = 1'b1;
    t            = cyc;
    t_swoff      = -1;
    t_l2_off     = -1;
    t_core_down  = -1;
    early        = 0;
    up_unpowered = 0;
    core_clock   = 0;
    core_run     = 0;
    req_falls    = 0;
    n            = 0;
    while (t_l2_off < 0 && n < 100) begin
      @(negedge clk);
      if (t_swoff < 0 && state[CORE] == SEQ_N_SWOFF) t_swoff = cyc - t;
      if (t_core_down < 0 && down[CORE] && core_switch_off) t_core_down = cyc;
      if (t_l2_off < 0 && seg_en[L2] == '0) t_l2_off = cyc;
      if ((seg_en_q[L2] & ~seg_en[L2]) != '0 && t_core_down < 0) early++;
      if (seg_en[CORE] != '0 && !pwr_good[L2]) up_unpowered++;
      if (clk_pin[CORE]) core_clock++;
      if (rst_n_pin[CORE]) core_run++;
      if (ret_req_q[CORE] && !ret_req[CORE]) req_falls++;
      n++;
    end
    check({name, " L2 lost"}, SEQ_R_LOST, state[L2]);
    check({name, " core switched off the cycle after the L2 is lost"}, 4, t_swoff);
    check({name, " L2 switches off the cycle after the core is dark"}, t_core_down + 1, t_l2_off);
    check({name, " L2 switched off only after the core"}, 0, early);
    check({name, " core powered only under a powered L2"}, 0, up_unpowered);
    check({name, " core never clocked"}, 0, core_clock);
    check({name, " core never out of reset"}, 0, core_run);
    check({name, " L2 isolated throughout"}, 1, iso[L2]);
    check({name, " L2 RET_LOST"}, EVT_RET_LOST, log_last(L2));
    cycles(2);
    check({name, " core GATED"}, EVT_GATED, log_last(CORE));
    if (core_in_r) begin
      check({name, " core back in RET"}, SEQ_RET, state[CORE]);
      check({name, " core request held"}, 1, ret_req[CORE]);
      check({name, " core still retained"}, 1, retained[CORE]);
      check({name, " core request never fell"}, 0, req_falls);
    end else begin
      check({name, " core back in OFF"}, SEQ_OFF, state[CORE]);
    end
    own_wake[CORE]  = 1'b1;
    wake_from[CORE] = cyc + 1000000;
    cycles(20);
    check({name, " core wake ignored"}, core_in_r ? SEQ_RET : SEQ_OFF, state[CORE]);
    own_wake[CORE] = 1'b0;
    ready[L2]      = 1'b1;
    l2_lost_retry({name, " L2"});
    go_home();
    sw_on[LLC] = 1'b0;
    cycles(4);
  endtask

  // The L2 loses its state in its first X_RRESTORE cycle, in which the
  // core leaves X_CLK for X_RST. The core is switched off from X_RST with
  // its reset held and nothing restored, and the clocks stop at once.
  task automatic test_ret_l2_lost_restore();
    int at;
    int c;
    int n;
    int restores;
    int core_run;
    int l2_iso_low;
    int l2_rst_low;
    int core_clock;
    int l2_clock;
    logic [4:0] l2_at2;
    logic [4:0] l2_at3;
    logic [4:0] core_at3;
    logic [4:0] core_at4;
    sw_on[LLC] = 1'b1;
    core_off();
    ret_decide(L2, '0, WAIT_INF, at);
    expect_state("L2 lost restore L2 in RET", L2, SEQ_RET, 400, at);
    cycles(5);
    ready[L2] = 1'b0;
    wake_pulse(CORE, WAKE_ONE_CYCLE, at);
    expect_state("L2 lost restore core in X_CLK", CORE, SEQ_X_CLK, 200, at);
    check("L2 lost restore L2 in X_CLK", SEQ_X_CLK, state[L2]);
    ret_lose[L2] = 1'b1;
    c            = cyc;
    @(negedge clk);
    ready[L2]  = 1'b1;
    restores   = 0;
    core_run   = 0;
    l2_iso_low = 0;
    l2_rst_low = 0;
    core_clock = 0;
    l2_clock   = 0;
    n          = 0;
    while (state[CORE] != SEQ_OFF && n < 100) begin
      @(negedge clk);
      if (cyc == c + 2) l2_at2 = state[L2];
      if (cyc == c + 3) begin
        l2_at3   = state[L2];
        core_at3 = state[CORE];
      end
      if (cyc == c + 4) core_at4 = state[CORE];
      if (restore_req[CORE]) restores++;
      if (rst_n_pin[CORE]) core_run++;
      if (!iso[L2]) l2_iso_low++;
      if (rst_n_pin[L2]) l2_rst_low++;
      if (clk_pin[CORE]) core_clock += (cyc == c + 3) ? 1 : 100;
      if (clk_pin[L2]) l2_clock += (cyc == c + 2) ? 1 : 100;
      n++;
    end
    check("L2 lost restore L2 X_RRESTORE c+2", SEQ_X_RRESTORE, l2_at2);
    check("L2 lost restore L2 R_LOST c+3", SEQ_R_LOST, l2_at3);
    check("L2 lost restore core X_RST c+3", SEQ_X_RST, core_at3);
    check("L2 lost restore core N_SWOFF c+4", SEQ_N_SWOFF, core_at4);
    check("L2 lost restore core clock only in c+3", 1, core_clock);
    check("L2 lost restore L2 clock only in c+2", 1, l2_clock);
    check("L2 lost restore core reset held", 0, core_run);
    check("L2 lost restore core not restored", 0, restores);
    check("L2 lost restore L2 isolated", 0, l2_iso_low);
    check("L2 lost restore L2 reset held", 0, l2_rst_low);
    check("L2 lost restore core off", SEQ_OFF, state[CORE]);
    cycles(4);
    check("L2 lost restore L2 switched off", 4'h0, seg_en[L2]);
    l2_lost_retry("L2 lost restore");

    // The next wake restores the core's save under a cold L2
    restores = 0;
    wake_pulse(CORE, SEQ_RUN, at);
    while (state[CORE] != SEQ_RUN) begin
      @(negedge clk);
      if (restore_req[L2]) restores += 100;
      if (restore_req[CORE]) restores = (restores >= 100) ? restores : 1;
    end
    check("L2 lost restore L2 cold, core restored", 1, restores);
    sw_on[LLC] = 1'b0;
    cycles(4);
  endtask

  // The L2 loses its state in the power-up of its promotion, with the core
  // in RET beneath it: the core is dark, so the L2 switches off in the cycle
  // after it enters R_LOST, and the core keeps its own retained state
  task automatic test_ret_l2_lost_promo();
    int at;
    int t;
    int t_off;
    int n;
    sw_on[LLC] = 1'b1;
    core_ret(WAIT_INF);
    ret_decide(L2, '0, 16'd2, at);
    expect_state("L2 lost promo L2 in RET", L2, SEQ_RET, 400, at);
    ready[L2] = 1'b0;
    expect_state("L2 lost promo power-up", L2, SEQ_X_CLK, 400, at);
    ret_lose[L2] = 1'b1;
    t            = cyc;
    expect_state("L2 lost promo R_LOST", L2, SEQ_R_LOST, 20, at);
    check("L2 lost promo three cycles after the pin", 3, at - t);
    t_off = -1;
    n     = 0;
    while (t_off < 0 && n < 20) begin
      @(negedge clk);
      if (seg_en[L2] == '0) t_off = cyc - at;
      n++;
    end
    check("L2 lost promo switched off the cycle after R_LOST", 1, t_off);
    check("L2 lost promo isolated", 1, iso[L2]);
    check("L2 lost promo core stays in RET", SEQ_RET, state[CORE]);
    check("L2 lost promo core request held", 1, ret_req[CORE]);
    check("L2 lost promo RET_LOST", EVT_RET_LOST, log_last(L2));
    ready[L2] = 1'b1;
    l2_lost_retry("L2 lost promo");
    go_home();
    check("L2 lost promo core back", SEQ_RUN, state[CORE]);
    sw_on[LLC] = 1'b0;
    cycles(4);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    passed         = 0;
    failed         = 0;
    inv_fail       = 0;
    cyc            = 0;
    rst_n          = 1'b0;
    tick_en        = 1'b1;
    own_wake       = '0;
    sw_on          = '0;
    retry          = '0;
    ready          = '1;
    dec_valid      = '0;
    core_idle      = 1'b1;
    arb_hold       = 1'b0;
    to_quiesce     = '0;
    to_save        = '0;
    to_restore     = '0;
    to_switch      = '0;
    to_ready       = '0;
    to_retain      = '0;
    to_rrestore    = '0;
    dec_deep       = '1;
    ret_lose       = '0;
    ret_vid_ok     = '1;
    uncore_delay   = 16'd1;
    quiesce_mode   = 0;
    evt_auto_ack   = '1;
    flush_fail     = 1'b0;
    flush_residual = '0;
    flush_len      = 6;
    dirty          = '0;
    flush_real     = 1'b0;
    to_flush       = '0;
    l2_done_stick  = 1'b0;
    l2_done_force  = 1'b0;
    meter_en       = 1'b0;
    arb_last       = 0;
    for (int i = 0; i < NI; i++) begin
      dec_wait[i]       = '0;
      save_mode[i]      = 0;
      restore_mode[i]   = 0;
      seg_stuck_low[i]  = '0;
      seg_stuck_high[i] = '0;
      evt_count[i]      = 0;
      dec_promo[i]      = WAIT_INF;
      ret_mode[i]       = 0;
      ret_delay[i]      = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_boot();
    test_entry_latency();
    test_l2_hold();
    test_exit_latency();
    test_clock_gate_wake();
    test_wait_count();
    test_promotion();
    test_wake_every_step();
    test_commit_abort_order();
    test_quiesce_timeout();
    test_save_timeout();
    test_switch_off_timeout();
    test_switch_on_timeout();
    test_exit_timeouts();
    test_flush();
    test_flush_done_stuck();
    test_l2_park();
    test_flush_done_at_go();
    test_event_rank();
    test_device();
    test_l2_wake_steps();
    test_parent_iso_late();
    test_unwind_timeout();
    test_reset_mid_entry();
    test_ret_entry_exit();
    test_ret_aborts();
    test_ret_promote_core();
    test_ret_promote_marked();
    test_ret_l2_deep();
    test_ret_depth_raise();
    test_ret_l2_retain();
    test_ret_cluster();
    test_ret_cluster_fail();
    test_ret_retain_timeout();
    test_ret_restore_timeout();
    test_ret_lost();
    test_ret_fault();
    test_ret_vid_hold();
    test_ret_l2_iso_wait();
    test_ret_l2_lost_exit(1'b0);
    test_ret_l2_lost_exit(1'b1);
    test_ret_l2_lost_restore();
    test_ret_l2_lost_promo();

    $display("RESULT tb_domain_seq: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cyc > WATCHDOG) begin
      $display("FAIL watchdog: %0d cycles", cyc);
      $display("RESULT tb_domain_seq: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
