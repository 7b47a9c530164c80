// =============================================================================
// pnc_model_seq_pkg.sv : sequence reference model of the domain steps
// =============================================================================

// Every function is pure and marked no_inline_task, so Verilator emits it
// once instead of at each of its many call sites in the testbench.
package pnc_model_seq_pkg;
  import pnc_pkg::*;

  // ===========================================================================
  // Port steps
  // ===========================================================================
  // One code per edge seen at a domain's ports. Codes below ST_ACK_BASE are
  // driven by the PMU; the others are model acknowledges and are not part of
  // the step order.
  localparam int ST_END = 0;
  localparam int ST_QREQ_1 = 1;
  localparam int ST_QREQ_0 = 2;
  localparam int ST_CLK_0 = 3;
  localparam int ST_CLK_1 = 4;
  localparam int ST_FLUSH_1 = 5;
  localparam int ST_ABORT_1 = 6;
  localparam int ST_FLUSH_0 = 7;
  localparam int ST_SAVE_1 = 8;
  localparam int ST_SAVE_0 = 9;
  localparam int ST_ISO_1 = 10;
  localparam int ST_ISO_0 = 11;
  localparam int ST_RST_0 = 12;
  localparam int ST_RST_1 = 13;
  localparam int ST_SEG_OFF = 14;
  localparam int ST_SEG_ON = 15;
  localparam int ST_RESTORE_1 = 16;
  localparam int ST_RESTORE_0 = 17;
  localparam int ST_RET_1 = 18;
  localparam int ST_RET_0 = 19;
  localparam int ST_ACK_BASE = 32;
  localparam int ST_QACK_1 = 32;
  localparam int ST_QACK_0 = 33;
  localparam int ST_FDONE_1 = 34;
  localparam int ST_SAVE_ACK_1 = 35;
  localparam int ST_RESTORE_ACK_1 = 36;
  localparam int ST_OFF = 37;
  localparam int ST_PG = 38;
  localparam int ST_RET_ACK_1 = 39;
  localparam int ST_RET_ACK_0 = 40;

  function automatic string step_name(input int s);
    /* verilator no_inline_task */
    case (s)
      ST_END:           return "end";
      ST_QREQ_1:        return "quiesce_req+";
      ST_QREQ_0:        return "quiesce_req-";
      ST_CLK_0:         return "clk_en-";
      ST_CLK_1:         return "clk_en+";
      ST_FLUSH_1:       return "flush_req+";
      ST_ABORT_1:       return "flush_abort+";
      ST_FLUSH_0:       return "flush_req-";
      ST_SAVE_1:        return "save_req+";
      ST_SAVE_0:        return "save_req-";
      ST_ISO_1:         return "iso+";
      ST_ISO_0:         return "iso-";
      ST_RST_0:         return "rst_n-";
      ST_RST_1:         return "rst_n+";
      ST_SEG_OFF:       return "seg_off";
      ST_SEG_ON:        return "seg_on";
      ST_RESTORE_1:     return "restore_req+";
      ST_RESTORE_0:     return "restore_req-";
      ST_RET_1:         return "ret_req+";
      ST_RET_0:         return "ret_req-";
      ST_RET_ACK_1:     return "ret_ack+";
      ST_RET_ACK_0:     return "ret_ack-";
      ST_QACK_1:        return "quiesce_ack+";
      ST_QACK_0:        return "quiesce_ack-";
      ST_FDONE_1:       return "flush_done+";
      ST_SAVE_ACK_1:    return "save_ack+";
      ST_RESTORE_ACK_1: return "restore_ack+";
      ST_OFF:           return "power_off";
      ST_PG:            return "power_good";
      default:          return "?";
    endcase
  endfunction

  // ===========================================================================
  // Rush-current staging
  // ===========================================================================
  // Segments that fit the budget at once: floor(B / c), 1 when c > B, and
  // unlimited (returned as 1 << 30) when c = 0.
  function automatic int rush_n(input int budget, input int cost);
    /* verilator no_inline_task */
    if (cost == 0) return 1 << 30;
    if (cost > budget) return 1;
    return budget / cost;
  endfunction

  // Cycle offset of grant i from an idle arbiter: i + floor(i/n) * max(0, L-n)
  function automatic int rush_grant_offset(input int i, input int n, input int loop_l);
    /* verilator no_inline_task */
    int gap;
    gap = (loop_l > n) ? loop_l - n : 0;
    return i + (i / n) * gap;
  endfunction

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  // Every scenario starts from a stable state and lists the PMU step edges
  // that the domain's ports show, in order. Edges that fall in one cycle are
  // listed in the order the harness records them. The fall of the restore
  // request is left out because it may meet the isolation release in one
  // cycle or precede it, depending on the parent.
  localparam int SC_GATE = 0;  // RUN to clock gated (infinite wait)
  localparam int SC_UNGATE = 1;  // clock gated back to RUN
  localparam int SC_ENTRY = 2;  // RUN to OFF
  localparam int SC_EXIT = 3;  // OFF to RUN
  localparam int SC_ENTRY_EXIT = 4;  // RUN to OFF and back to RUN
  localparam int SC_ABORT = 5;  // RUN, entry aborted in state abort_at
  localparam int SC_TO_SAVE = 6;  // RUN, save timeout, left clock gated
  localparam int SC_FAULT = 7;  // RUN, switch-off timeout, FAULT
  localparam int SC_ABORT_FLUSHED = 8;  // RUN, L2 entry aborted after its flush ended
  localparam int SC_TO_FLUSH = 9;  // RUN, L2 flush ended with done held, watchdog, clock gated
  localparam int SC_TO_FLUSH_IDLE = 10;  // RUN, L2 done stuck before go, watchdog, clock gated
  localparam int SC_FLUSH_ERR = 11;  // RUN, L2 done high when go rises, protocol error, clock gated
  localparam int SC_PARK_ENTRY = 12;  // RUN to OFF, L2 parked in N_ISO
  localparam int SC_PARK_ENTRY_EXIT = 13;  // RUN to OFF through the park and back to RUN
  localparam int SC_PARK_WAKE = 14;  // RUN, L2 parked and woken before isolation
  localparam int SC_PARK_ABORT = 15;  // RUN, L2 parked and isolated, aborted in abort_at
  localparam int SC_R_ENTRY = 16;  // RUN to RET
  localparam int SC_R_EXIT = 17;  // RET to RUN, also a wake in a promotion's power-up
  localparam int SC_R_ABORT = 18;  // RUN, R entry aborted in abort_at
  localparam int SC_R_WITHDRAW = 19;  // RUN, wake in N_RETAIN, request withdrawn
  localparam int SC_R_ABORT_ISO0 = 20;  // RUN, wake in N_ISO before isolation, withdrawn
  localparam int SC_R_PROMO = 21;  // RET to OFF by promotion
  localparam int SC_R_PROMO_ABORT = 22;  // RET, promoted, wake in the OFF part at abort_at
  localparam int SC_R_TO_RETAIN = 23;  // RUN, acknowledge missing, R_FAULT
  localparam int SC_R_FAULT_WAKE = 24;  // R_FAULT cleared by the acknowledge, wake kept, RUN
  localparam int SC_R_FAULT_GATE = 25;  // R_FAULT cleared by the acknowledge, clock gated
  localparam int SC_R_LOST = 26;  // RET, acknowledge fell unasked, R_LOST
  localparam int SC_R_TO_RRESTORE = 27;  // RET, wake, restore acknowledge stuck, X_HOLD
  localparam int SC_R_SWFAULT = 28;  // RUN, R entry, switch-off timeout, FAULT kept retained
  localparam int SC_R_LOST_ENTRY = 29;  // RUN, R entry, acknowledge lost in abort_at, R_LOST
  localparam int SC_R_LOST_EXIT = 30;  // RET, wake, acknowledge lost in abort_at, R_LOST
  localparam int SC_R_LAST = 30;

  localparam int MAX_STEPS = 40;

  // Entry edges registered on the way into or inside each state
  function automatic int entry_do(input kind_e kind, input int state, input int idx);
    /* verilator no_inline_task */
    int l [4];
    int n;
    n = 0;
    case (state)
      SEQ_N_QUIESCE:
      if (kind == KIND_CORE) begin
        l[n] = ST_QREQ_1;
        n++;
      end
      SEQ_N_CLKGATE: begin
        l[n] = ST_CLK_0;
        n++;
      end
      SEQ_N_FLUSH:
      if (kind == KIND_L2) begin
        l[n] = ST_CLK_1;
        n++;
        l[n] = ST_FLUSH_1;
        n++;
      end
      SEQ_N_SAVE: begin
        if (kind == KIND_L2) l[n] = ST_FLUSH_0;
        else l[n] = ST_CLK_1;
        n++;
        l[n] = ST_SAVE_1;
        n++;
      end
      SEQ_N_ISO: begin
        l[n] = ST_SAVE_0;
        n++;
        l[n] = ST_ISO_1;
        n++;
      end
      SEQ_N_RST: begin
        l[n] = ST_RST_0;
        n++;
      end
      SEQ_N_SWOFF: begin
        l[n] = ST_CLK_0;
        n++;
        l[n] = ST_SEG_OFF;
        n++;
      end
      default: ;
    endcase
    return (idx < n) ? l[idx] : ST_END;
  endfunction

  // An L2 parked in N_ISO stops its clock after the save request falls and
  // runs it again for the single N_RST cycle
  function automatic int entry_do_parked(input kind_e kind, input int state, input int idx);
    /* verilator no_inline_task */
    int l [4];
    int n;
    n = 0;
    case (state)
      SEQ_N_ISO: begin
        l[n] = ST_SAVE_0;
        n++;
        l[n] = ST_CLK_0;
        n++;
        l[n] = ST_ISO_1;
        n++;
      end
      SEQ_N_RST: begin
        l[n] = ST_CLK_1;
        n++;
        l[n] = ST_RST_0;
        n++;
      end
      default: return entry_do(kind, state, idx);
    endcase
    return (idx < n) ? l[idx] : ST_END;
  endfunction

  // Entry states in order for a kind
  function automatic int entry_state(input kind_e kind, input int idx);
    /* verilator no_inline_task */
    int l [9];
    int n;
    n = 0;
    if (kind == KIND_L2) begin
      l[n] = SEQ_N_HOLD;
      n++;
    end
    if (kind == KIND_CORE) begin
      l[n] = SEQ_N_QUIESCE;
      n++;
    end
    l[n] = SEQ_N_CLKGATE;
    n++;
    l[n] = SEQ_N_WAIT;
    n++;
    if (kind == KIND_L2) begin
      l[n] = SEQ_N_FLUSH;
      n++;
    end
    l[n] = SEQ_N_SAVE;
    n++;
    l[n] = SEQ_N_ISO;
    n++;
    l[n] = SEQ_N_RST;
    n++;
    l[n] = SEQ_N_SWOFF;
    n++;
    return (idx < n) ? l[idx] : -1;
  endfunction

  // ===========================================================================
  // Parked L2 scenarios
  // ===========================================================================
  function automatic logic scen_parked(input int scen);
    /* verilator no_inline_task */
    return scen >= SC_PARK_ENTRY && scen <= SC_PARK_ABORT;
  endfunction

  // The scenario that a parked one follows outside N_ISO and N_RST
  function automatic int park_base(input int scen);
    /* verilator no_inline_task */
    case (scen)
      SC_PARK_ENTRY:               return SC_ENTRY;
      SC_PARK_ENTRY_EXIT:          return SC_ENTRY_EXIT;
      SC_PARK_WAKE, SC_PARK_ABORT: return SC_ABORT;
      default:                     return scen;
    endcase
  endfunction

  // Only an L2 parks. A wake before isolation is taken in N_ISO, and one
  // after it in N_ISO, N_RST or N_SWOFF.
  function automatic logic park_legal(input kind_e kind, input int scen, input int abort_at);
    /* verilator no_inline_task */
    if (!scen_parked(scen)) return 1'b1;
    if (kind != KIND_L2) return 1'b0;
    if (scen == SC_PARK_WAKE) return abort_at == SEQ_N_ISO;
    if (scen == SC_PARK_ABORT)
      return abort_at == SEQ_N_ISO || abort_at == SEQ_N_RST || abort_at == SEQ_N_SWOFF;
    return 1'b1;
  endfunction

  // Entry step idx of a state in a scenario. Isolation never rises when
  // the wake comes while the parked L2 still waits for its cores.
  function automatic int scen_entry_do(input kind_e kind, input int scen, input int state,
                                       input int idx);
    /* verilator no_inline_task */
    if (!scen_parked(scen)) return entry_do(kind, state, idx);
    if (scen == SC_PARK_WAKE && state == SEQ_N_ISO && idx >= 2) return ST_END;
    return entry_do_parked(kind, state, idx);
  endfunction

  // Number of steps that an aborted entry shows before its unwind
  function automatic int abort_prefix(input kind_e kind, input int scen, input int abort_at);
    /* verilator no_inline_task */
    int n;
    int st;
    n = 0;
    for (int i = 0; entry_state(kind, i) >= 0; i++) begin
      st = entry_state(kind, i);
      for (int j = 0; scen_entry_do(kind, scen, st, j) != ST_END; j++) n++;
      if (st == abort_at) break;
    end
    return n;
  endfunction

  // Builds the whole list of a scenario and returns entry idx
  function automatic int exp_step(input kind_e kind, input int scen, input int abort_at,
                                  input logic saved, input int idx);
    /* verilator no_inline_task */
    int l  [MAX_STEPS];
    int n;
    int st;
    int e;
    int base;
    n = 0;
    for (int i = 0; i < MAX_STEPS; i++) l[i] = ST_END;
    if (scen >= SC_R_ENTRY) return r_exp_step(kind, scen, abort_at, idx);
    if (!park_legal(kind, scen, abort_at)) return ST_END;
    base = park_base(scen);

    case (base)
      SC_GATE: begin
        if (kind == KIND_CORE) begin
          l[n] = ST_QREQ_1;
          n++;
        end
        l[n] = ST_CLK_0;
        n++;
      end

      SC_UNGATE: begin
        l[n] = ST_CLK_1;
        n++;
        if (kind == KIND_CORE) begin
          l[n] = ST_QREQ_0;
          n++;
        end
      end

      SC_ENTRY, SC_ENTRY_EXIT, SC_ABORT, SC_TO_SAVE, SC_FAULT, SC_ABORT_FLUSHED, SC_TO_FLUSH,
          SC_TO_FLUSH_IDLE, SC_FLUSH_ERR: begin
        for (int i = 0; entry_state(kind, i) >= 0; i++) begin
          st = entry_state(kind, i);
          for (int j = 0; scen_entry_do(kind, scen, st, j) != ST_END; j++) begin
            // A done seen high before go keeps the request down
            if (!((scen == SC_TO_FLUSH_IDLE || scen == SC_FLUSH_ERR)
                  && entry_do(kind, st, j) == ST_FLUSH_1)) begin
              l[n] = scen_entry_do(kind, scen, st, j);
              n++;
            end
          end
          if (base == SC_ABORT && st == abort_at) break;
          if (scen == SC_ABORT_FLUSHED && st == SEQ_N_FLUSH) break;
          if (scen == SC_TO_SAVE && st == SEQ_N_SAVE) break;
          if ((scen == SC_TO_FLUSH || scen == SC_TO_FLUSH_IDLE || scen == SC_FLUSH_ERR)
              && st == SEQ_N_FLUSH)
            break;
        end
        if (scen == SC_TO_SAVE) begin
          l[n] = ST_CLK_0;
          n++;
          l[n] = ST_SAVE_0;
          n++;
        end
        // The request falls on the held done, and the clock stops at the
        // watchdog expiry that follows
        if (scen == SC_TO_FLUSH) begin
          l[n] = ST_FLUSH_0;
          n++;
        end
        if (scen == SC_TO_FLUSH || scen == SC_TO_FLUSH_IDLE || scen == SC_FLUSH_ERR) begin
          l[n] = ST_CLK_0;
          n++;
        end
      end

      default: ;
    endcase

    // Unwind of an aborted entry
    if (base == SC_ABORT) begin
      case (abort_at)
        SEQ_N_CLKGATE, SEQ_N_WAIT: begin
          l[n] = ST_CLK_1;
          n++;
        end
        SEQ_N_FLUSH: begin
          l[n] = ST_ABORT_1;
          n++;
          l[n] = ST_FLUSH_0;
          n++;
        end
        SEQ_N_SAVE: begin
          l[n] = ST_SAVE_0;
          n++;
        end
        SEQ_N_ISO: begin
          if (scen_parked(scen)) begin
            l[n] = ST_CLK_1;
            n++;
          end
          if (scen != SC_PARK_WAKE) begin
            l[n] = ST_ISO_0;
            n++;
          end
        end
        default: ;
      endcase
    end

    // The flush interface saw done before go fell, so the flush ended
    // without an abort. The wake came late in N_FLUSH or in the first cycle
    // of N_SAVE, before the save request rose.
    if (scen == SC_ABORT_FLUSHED) begin
      l[n] = ST_FLUSH_0;
      n++;
    end

    // Exit, or the exit tail after a reset already asserted
    e = -1;
    if (base == SC_EXIT || base == SC_ENTRY_EXIT || (base == SC_ABORT && abort_at == SEQ_N_SWOFF))
      e = 0;
    if (base == SC_ABORT && abort_at == SEQ_N_RST) e = 1;
    if (e >= 0) begin
      if (e == 0) begin
        l[n] = ST_SEG_ON;
        n++;
        l[n] = ST_CLK_1;
        n++;
      end
      l[n] = ST_RST_1;
      n++;
      if (saved || base != SC_EXIT) begin
        l[n] = ST_RESTORE_1;
        n++;
      end
      l[n] = ST_ISO_0;
      n++;
    end

    // Quiesce release closes every return to RUN of a core
    if (kind == KIND_CORE && (base == SC_EXIT || base == SC_ENTRY_EXIT || base == SC_ABORT)) begin
      l[n] = ST_QREQ_0;
      n++;
    end

    return (idx < MAX_STEPS) ? l[idx] : ST_END;
  endfunction

  function automatic int exp_count(input kind_e kind, input int scen, input int abort_at,
                                   input logic saved);
    /* verilator no_inline_task */
    int n;
    n = 0;
    while (n < MAX_STEPS && exp_step(kind, scen, abort_at, saved, n) != ST_END) n++;
    return n;
  endfunction

  // Steps that take part in the order comparison
  function automatic logic is_order_step(input int s);
    /* verilator no_inline_task */
    return s != ST_END && s < ST_ACK_BASE && s != ST_RESTORE_0;
  endfunction

  // ===========================================================================
  // Outcomes
  // ===========================================================================
  // Final state of a scenario: RUN, OFF or the clock-gated wait
  function automatic int exp_final_state(input int scen, input int abort_at);
    /* verilator no_inline_task */
    if (scen >= SC_R_ENTRY) return r_final_state(scen, abort_at);
    case (park_base(scen))
      SC_GATE, SC_TO_SAVE, SC_TO_FLUSH, SC_TO_FLUSH_IDLE, SC_FLUSH_ERR: return SEQ_N_WAIT;
      SC_ENTRY:                                           return SEQ_OFF;
      SC_FAULT:                                           return SEQ_FAULT;
      default:                                            return SEQ_RUN;
    endcase
  endfunction

  // Event log codes in order, ST_END style terminator EVT_NONE
  function automatic int exp_event(input int scen, input int abort_at, input int idx);
    /* verilator no_inline_task */
    int l [3];
    int n;
    n = 0;
    for (int i = 0; i < 3; i++) l[i] = EVT_NONE;
    if (scen >= SC_R_ENTRY) return r_exp_event(scen, abort_at, idx);
    case (park_base(scen))
      SC_ENTRY: begin
        l[n] = EVT_GATED;
        n++;
      end
      SC_TO_SAVE: begin
        l[n] = EVT_TO_SAVE;
        n++;
      end
      SC_TO_FLUSH, SC_TO_FLUSH_IDLE: begin
        l[n] = EVT_TO_FLUSH;
        n++;
      end
      SC_FLUSH_ERR: begin
        l[n] = EVT_FLUSH_ERR;
        n++;
      end
      // A wake in N_WAIT unwinds the entry, so it logs ABORT
      SC_UNGATE: begin
        l[n] = EVT_ABORT;
        n++;
      end
      SC_FAULT: begin
        l[n] = EVT_TO_SWITCH;
        n++;
      end
      SC_EXIT: begin
        l[n] = EVT_RUNNING;
        n++;
      end
      SC_ENTRY_EXIT: begin
        l[n] = EVT_GATED;
        n++;
        l[n] = EVT_RUNNING;
        n++;
      end
      SC_ABORT_FLUSHED: begin
        l[n] = EVT_ABORT;
        n++;
      end
      SC_ABORT: begin
        if (abort_at == SEQ_N_SWOFF) begin
          l[n] = EVT_GATED;
          n++;
          l[n] = EVT_RUNNING;
          n++;
        end else begin
          l[n] = EVT_ABORT;
          n++;
          if (abort_at == SEQ_N_RST) begin
            l[n] = EVT_RUNNING;
            n++;
          end
        end
      end
      default: ;
    endcase
    return (idx < 3) ? l[idx] : EVT_NONE;
  endfunction

  // ===========================================================================
  // Retention scenarios
  // ===========================================================================
  // R entry steps up to and including a state. The clock stays off from the
  // clock gate to the switch-off, so no clock step follows N_CLKGATE.
  function automatic int r_entry_do(input kind_e kind, input int state, input int idx);
    /* verilator no_inline_task */
    int l [2];
    int n;
    n = 0;
    case (state)
      SEQ_N_QUIESCE:
      if (kind == KIND_CORE) begin
        l[n] = ST_QREQ_1;
        n++;
      end
      SEQ_N_CLKGATE: begin
        l[n] = ST_CLK_0;
        n++;
      end
      SEQ_N_RETAIN: begin
        l[n] = ST_RET_1;
        n++;
      end
      SEQ_N_ISO: begin
        l[n] = ST_ISO_1;
        n++;
      end
      SEQ_N_RST: begin
        l[n] = ST_RST_0;
        n++;
      end
      SEQ_N_SWOFF: begin
        l[n] = ST_SEG_OFF;
        n++;
      end
      default: ;
    endcase
    return (idx < n) ? l[idx] : ST_END;
  endfunction

  function automatic int r_entry_state(input kind_e kind, input int idx);
    /* verilator no_inline_task */
    int l [8];
    int n;
    n = 0;
    if (kind == KIND_L2) begin
      l[n] = SEQ_N_HOLD;
      n++;
    end
    if (kind == KIND_CORE) begin
      l[n] = SEQ_N_QUIESCE;
      n++;
    end
    l[n] = SEQ_N_CLKGATE;
    n++;
    l[n] = SEQ_N_WAIT;
    n++;
    l[n] = SEQ_N_RETAIN;
    n++;
    l[n] = SEQ_N_ISO;
    n++;
    l[n] = SEQ_N_RST;
    n++;
    l[n] = SEQ_N_SWOFF;
    n++;
    return (idx < n) ? l[idx] : -1;
  endfunction

  // Builds the list of an R scenario and returns entry idx
  function automatic int r_exp_step(input kind_e kind, input int scen, input int abort_at,
                                    input int idx);
    /* verilator no_inline_task */
    int   l        [MAX_STEPS];
    int   n;
    int   st;
    int   upto;
    logic exit_tail;
    logic rst_tail;
    logic iso_tail;
    int   sc;
    n         = 0;
    exit_tail = 1'b0;
    rst_tail  = 1'b0;
    iso_tail  = 1'b0;
    for (int i = 0; i < MAX_STEPS; i++) l[i] = ST_END;

    // Aborts before the retain step are those of release 1.0
    if (scen == SC_R_ABORT && (abort_at == SEQ_N_QUIESCE || abort_at == SEQ_N_CLKGATE
                               || abort_at == SEQ_N_WAIT || abort_at == SEQ_N_HOLD))
      return exp_step(kind, SC_ABORT, abort_at, 1'b0, idx);

    // A wake before isolation withdraws the request, acknowledged or not
    sc = scen;
    if ((scen == SC_R_ABORT && abort_at == SEQ_N_RETAIN) || scen == SC_R_ABORT_ISO0)
      sc = SC_R_WITHDRAW;

    // Entry prefix
    upto = -1;
    case (sc)
      SC_R_ENTRY, SC_R_SWFAULT: upto = SEQ_N_SWOFF;
      SC_R_ABORT:               upto = abort_at;
      SC_R_WITHDRAW, SC_R_TO_RETAIN, SC_R_FAULT_WAKE, SC_R_FAULT_GATE: upto = SEQ_N_RETAIN;
      SC_R_LOST_ENTRY:          upto = (abort_at == SEQ_N_ISO) ? SEQ_N_ISO : SEQ_N_RETAIN;
      default: ;
    endcase
    if (upto >= 0) begin
      for (int i = 0; r_entry_state(kind, i) >= 0; i++) begin
        st = r_entry_state(kind, i);
        for (int j = 0; r_entry_do(kind, st, j) != ST_END; j++) begin
          l[n] = r_entry_do(kind, st, j);
          n++;
        end
        if (st == upto) break;
      end
    end

    case (sc)
      // Abort through X_RRESTORE, entered isolated: clock on with the reset
      // asserted at one edge, then the restore, reset release and isolation
      // release
      SC_R_ABORT: begin
        if (abort_at == SEQ_N_SWOFF) begin
          exit_tail = 1'b1;
        end else begin
          l[n] = ST_CLK_1;
          n++;
          if (abort_at != SEQ_N_RST) begin
            l[n] = ST_RST_0;
            n++;
          end
          l[n] = ST_RET_0;
          n++;
          l[n] = ST_RST_1;
          n++;
          l[n] = ST_ISO_0;
          n++;
          rst_tail = 1'b1;
        end
      end
      SC_R_WITHDRAW, SC_R_FAULT_WAKE: begin
        l[n] = ST_RET_0;
        n++;
        l[n] = ST_CLK_1;
        n++;
        rst_tail = 1'b1;
      end
      SC_R_FAULT_GATE, SC_R_LOST: begin
        l[n] = ST_RET_0;
        n++;
      end
      // Lost in the entry: the request falls, isolation rises once every
      // child is dark unless it has risen already, the reset follows it, and
      // the enables fall with isolation high
      SC_R_LOST_ENTRY: begin
        l[n] = ST_RET_0;
        n++;
        if (abort_at != SEQ_N_ISO) begin
          l[n] = ST_ISO_1;
          n++;
        end
        l[n] = ST_RST_0;
        n++;
        l[n] = ST_SEG_OFF;
        n++;
      end
      // Lost in the power-up of an exit, before the clock ran (X_SEG, X_CLK)
      // or in the first cycle of X_RRESTORE: the clock stops with the request
      // falling, and the enables fall once every child is dark
      SC_R_LOST_EXIT: begin
        l[n] = ST_SEG_ON;
        n++;
        if (abort_at == SEQ_X_RRESTORE) begin
          l[n] = ST_CLK_1;
          n++;
          l[n] = ST_CLK_0;
          n++;
        end
        l[n] = ST_RET_0;
        n++;
        l[n] = ST_SEG_OFF;
        n++;
      end
      SC_R_EXIT: exit_tail = 1'b1;
      SC_R_PROMO, SC_R_PROMO_ABORT: begin
        l[n] = ST_SEG_ON;
        n++;
        l[n] = ST_CLK_1;
        n++;
        l[n] = ST_RET_0;
        n++;
        l[n] = ST_RST_1;
        n++;
        l[n] = ST_ISO_0;
        n++;
        // OFF entry from the flush (L2) or the save (core)
        if (kind == KIND_L2 && !(scen == SC_R_PROMO_ABORT && abort_at == SEQ_N_HOLD)) begin
          l[n] = ST_FLUSH_1;
          n++;
          if (scen == SC_R_PROMO_ABORT && abort_at == SEQ_N_FLUSH) begin
            l[n] = ST_ABORT_1;
            n++;
          end
          l[n] = ST_FLUSH_0;
          n++;
        end
        if (!(scen == SC_R_PROMO_ABORT && (abort_at == SEQ_N_FLUSH || abort_at == SEQ_N_HOLD))) begin
          l[n] = ST_SAVE_1;
          n++;
          l[n] = ST_SAVE_0;
          n++;
          if (scen == SC_R_PROMO || abort_at != SEQ_N_SAVE) begin
            l[n] = ST_ISO_1;
            n++;
          end
          if (scen == SC_R_PROMO || abort_at == SEQ_N_RST || abort_at == SEQ_N_SWOFF) begin
            l[n] = ST_RST_0;
            n++;
          end
          if (scen == SC_R_PROMO || abort_at == SEQ_N_SWOFF) begin
            l[n] = ST_CLK_0;
            n++;
            l[n] = ST_SEG_OFF;
            n++;
          end
        end
        // OFF aborts: the unwind of N_ISO drops isolation, and a wake in
        // the commit cycle or later runs the OFF exit with its restore
        if (scen == SC_R_PROMO_ABORT) begin
          if (abort_at == SEQ_N_ISO) begin
            l[n] = ST_ISO_0;
            n++;
          end
          if (abort_at == SEQ_N_SWOFF) begin
            l[n] = ST_SEG_ON;
            n++;
            l[n] = ST_CLK_1;
            n++;
          end
          if (abort_at == SEQ_N_RST || abort_at == SEQ_N_SWOFF) begin
            l[n] = ST_RST_1;
            n++;
            l[n] = ST_RESTORE_1;
            n++;
            l[n] = ST_ISO_0;
            n++;
          end
          if (kind == KIND_CORE) begin
            l[n] = ST_QREQ_0;
            n++;
          end
        end
      end
      SC_R_TO_RRESTORE: begin
        l[n] = ST_SEG_ON;
        n++;
        l[n] = ST_CLK_1;
        n++;
        l[n] = ST_RET_0;
        n++;
        l[n] = ST_CLK_0;
        n++;
      end
      default: ;
    endcase

    // R exit after a completed switch-off
    if (exit_tail) begin
      l[n] = ST_SEG_ON;
      n++;
      l[n] = ST_CLK_1;
      n++;
      l[n] = ST_RET_0;
      n++;
      l[n] = ST_RST_1;
      n++;
      l[n] = ST_ISO_0;
      n++;
      rst_tail = 1'b1;
    end
    if (rst_tail && kind == KIND_CORE) begin
      l[n] = ST_QREQ_0;
      n++;
    end
    return (idx < MAX_STEPS) ? l[idx] : ST_END;
  endfunction

  function automatic int r_exp_event(input int scen, input int abort_at, input int idx);
    /* verilator no_inline_task */
    int l [3];
    int n;
    n = 0;
    for (int i = 0; i < 3; i++) l[i] = EVT_NONE;
    case (scen)
      SC_R_ENTRY, SC_R_PROMO: begin
        l[n] = EVT_GATED;
        n++;
      end
      SC_R_EXIT: begin
        l[n] = EVT_RUNNING;
        n++;
      end
      SC_R_ABORT, SC_R_ABORT_ISO0: begin
        if (scen == SC_R_ABORT_ISO0 || abort_at == SEQ_N_RETAIN) begin
          l[n] = EVT_ABORT;
          n++;
        end else if (abort_at == SEQ_N_SWOFF) begin
          l[n] = EVT_GATED;
          n++;
          l[n] = EVT_RUNNING;
          n++;
        end else if (abort_at == SEQ_N_ISO || abort_at == SEQ_N_RST) begin
          l[n] = EVT_ABORT;
          n++;
          l[n] = EVT_RUNNING;
          n++;
        end else begin
          l[n] = EVT_ABORT;
          n++;
        end
      end
      SC_R_WITHDRAW: begin
        l[n] = EVT_ABORT;
        n++;
      end
      SC_R_PROMO_ABORT: begin
        if (abort_at == SEQ_N_SWOFF) begin
          l[n] = EVT_GATED;
          n++;
        end else begin
          l[n] = EVT_ABORT;
          n++;
        end
        if (abort_at == SEQ_N_RST || abort_at == SEQ_N_SWOFF) begin
          l[n] = EVT_RUNNING;
          n++;
        end
      end
      SC_R_TO_RETAIN: begin
        l[n] = EVT_TO_RETAIN;
        n++;
      end
      SC_R_LOST, SC_R_LOST_ENTRY, SC_R_LOST_EXIT: begin
        l[n] = EVT_RET_LOST;
        n++;
      end
      SC_R_TO_RRESTORE: begin
        l[n] = EVT_TO_RRESTORE;
        n++;
      end
      SC_R_SWFAULT: begin
        l[n] = EVT_TO_SWITCH;
        n++;
      end
      default: ;
    endcase
    return (idx < 3) ? l[idx] : EVT_NONE;
  endfunction

  // State read through DOM_STATE once the scenario has settled
  function automatic int r_final_state(input int scen, input int abort_at);
    /* verilator no_inline_task */
    case (scen)
      SC_R_ENTRY:       return SEQ_RET;
      SC_R_PROMO:       return SEQ_OFF;
      SC_R_TO_RETAIN:   return SEQ_R_FAULT;
      SC_R_FAULT_GATE:  return SEQ_N_WAIT;
      SC_R_LOST:        return SEQ_R_LOST;
      SC_R_LOST_ENTRY:  return SEQ_R_LOST;
      SC_R_LOST_EXIT:   return SEQ_R_LOST;
      SC_R_TO_RRESTORE: return SEQ_X_HOLD;
      SC_R_SWFAULT:     return SEQ_FAULT;
      default:          return SEQ_RUN;
    endcase
  endfunction

  // Depth and promotion wait of a decision in the modes 0 to 3 (and the
  // reserved codes): the default depth of the kind, and the promotion
  // constant or WAIT_INF when promotion is disabled. With R disabled for the
  // kind the depth is OFF.
  function automatic logic r_mode_deep(input logic ret_en, input logic depth_default);
    /* verilator no_inline_task */
    return !ret_en || depth_default;
  endfunction

  function automatic logic [15:0] r_mode_promo(input logic promo_dis, input logic [15:0] promo);
    /* verilator no_inline_task */
    return promo_dis ? WAIT_INF : promo;
  endfunction

  // RET_CTRL word
  function automatic logic [31:0] r_ctrl_word(input logic en_core, input logic en_l2,
                                              input logic depth_core, input logic depth_l2,
                                              input logic [3:0] shift_core,
                                              input logic [3:0] shift_l2,
                                              input logic dis_core, input logic dis_l2);
    /* verilator no_inline_task */
    return {14'h0, dis_l2, dis_core, shift_l2, shift_core, 2'b00, depth_l2, depth_core, 2'b00,
            en_l2, en_core};
  endfunction

  // ===========================================================================
  // Flush watchdog
  // ===========================================================================
  // Cycles are counted at the pins. Done reaches the flush interface two
  // synchronizer cycles after its pin, the expiry comes on the 16 x TO-th
  // counted cycle, the error one cycle later, and the clock enable falls at
  // the pins one cycle after the error.
  localparam int DONE_SYNC = 2;

  function automatic int flush_wd_cycles(input logic [15:0] to_flush);
    /* verilator no_inline_task */
    return 16 * int'(to_flush);
  endfunction

  // Held done after a completion: the request fell at req_fall, which is
  // the first cycle counted
  function automatic int to_flush_held_clk_off(input int req_fall, input logic [15:0] to_flush);
    /* verilator no_inline_task */
    return req_fall + flush_wd_cycles(to_flush) + 1;
  endfunction

  // Done stuck since its pin rose at done_rise with no request: errors fall
  // in every 16 x TO cycles, and the first one seen in N_FLUSH, whose clock
  // rose at flush_on, ends the entry
  function automatic int to_flush_stuck_clk_off(input int done_rise, input int flush_on,
                                                input logic [15:0] to_flush);
    /* verilator no_inline_task */
    int err;
    if (to_flush == 0) return -1;
    err = done_rise + DONE_SYNC + flush_wd_cycles(to_flush);
    while (err < flush_on) err += flush_wd_cycles(to_flush);
    return err + 1;
  endfunction

  // Protocol error: done high at the interface in f + 1, where go rises, f
  // being the first cycle of N_FLUSH. The error is seen in f + 2 and the
  // clock enable is low at the pin from f + 3.
  function automatic int flush_err_clk_off(input int flush_on);
    /* verilator no_inline_task */
    return flush_on + 3;
  endfunction

  function automatic logic flush_err_expected(input int done_rise, input int flush_on);
    /* verilator no_inline_task */
    return done_rise <= flush_on + 1 - DONE_SYNC;
  endfunction

  // ===========================================================================
  // Event log and interrupt causes
  // ===========================================================================
  // Entry of a domain source, whose ARG is always 0
  function automatic logic [31:0] log_word(input int code, input int source, input int now);
    /* verilator no_inline_task */
    return {1'b1, 3'b000, 5'(code), 5'(source), 18'(now)};
  endfunction

  // IRQ_STATUS bits set when the log takes an event
  function automatic logic [9:0] log_irq_bits(input int code, input int count);
    /* verilator no_inline_task */
    logic [9:0] b;
    b = '0;
    if (count == 0) b[IRQ_LOG] = 1'b1;
    if (count >= 32) b[IRQ_LOG_OVF] = 1'b1;
    if (code >= EVT_TO_QUIESCE && code <= EVT_TO_PLL) b[IRQ_TIMEOUT] = 1'b1;
    if (code == EVT_FLUSH_ERR) b[IRQ_TIMEOUT] = 1'b1;
    return b;
  endfunction

  // ===========================================================================
  // Tree permissions
  // ===========================================================================
  // Only OFF and FAULT are dark, so a domain left clock gated by a timeout
  // keeps its parent and the package up
  function automatic logic seq_dark(input int state);
    /* verilator no_inline_task */
    return state == SEQ_OFF || state == SEQ_FAULT;
  endfunction

  // A decision starts an entry only from RUN, and nothing but a wake ends
  // the infinite wait of an L2
  function automatic logic seq_takes_decision(input int state);
    /* verilator no_inline_task */
    return state == SEQ_RUN;
  endfunction

  // ===========================================================================
  // Break-even and decision
  // ===========================================================================
  // Bit-exact break-even of one context from the active coefficients
  function automatic logic [15:0] sat16(input longint unsigned v);
    /* verilator no_inline_task */
    return (v > 65535) ? 16'hFFFF : v[15:0];
  endfunction

  function automatic logic [15:0] be_tbe(input be_coef_t coef, input int unsigned dirty);
    /* verilator no_inline_task */
    longint unsigned e_ovh;
    longint unsigned t;
    e_ovh = longint'(coef.e_fixed) + ((longint'(dirty) * coef.e_line) >> 8);
    t = ((e_ovh * coef.recip) >> 16) + ((longint'(dirty) * coef.c_line * coef.k_tick) >> 28)
      + coef.t_restore;
    return sat16(t);
  endfunction

  function automatic logic [15:0] be_fallback(input logic [15:0] tbe, input logic [7:0] factor);
    /* verilator no_inline_task */
    if (factor == 0) return WAIT_INF;
    return sat16((longint'(tbe) * factor) >> 4);
  endfunction

  // Wait of a decision. pred_valid/pred: prediction after timer override.
  function automatic logic [15:0] dec_wait(input mode_e mode, input logic [15:0] fixed_delay,
                                           input logic demoted, input logic pred_valid,
                                           input logic [15:0] pred, input logic [15:0] tbe,
                                           input logic [15:0] fallback);
    /* verilator no_inline_task */
    case (mode)
      MODE_ALWAYS:           return 16'd0;
      MODE_FIXED:            return fixed_delay;
      MODE_STORM:            return demoted ? WAIT_INF : 16'd0;
      MODE_MAVG, MODE_TABLE: return (pred_valid && pred >= tbe) ? 16'd0 : fallback;
      default:               return WAIT_INF;
    endcase
  endfunction

  // Remaining time of an armed timer, clamped to 0..65535
  function automatic logic [15:0] timer_remaining(input logic [31:0] deadline,
                                                  input logic [31:0] now);
    /* verilator no_inline_task */
    logic signed [31:0] r;
    r = signed'(deadline - now);
    if (r <= 0) return 16'd0;
    if (r > 65535) return 16'hFFFF;
    return r[15:0];
  endfunction

endpackage
