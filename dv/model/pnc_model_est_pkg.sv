// =============================================================================
// pnc_model_est_pkg.sv : reference model of the power estimate and sensors
// =============================================================================

package pnc_model_est_pkg;
  import pnc_pkg::*;

  localparam int LEAK_DEPTH = 256;
  localparam int WINDOW_BASE_TICKS = 16;
  localparam int WINDOW_CODE_MAX = 8;
  localparam int SWEEP_CYCLES = 108;
  localparam int ROW_PAIRS = 2 * N_DOM;
  localparam int CLASS_COUNT_W = 22;
  localparam int LEAK_COUNT_W = 13;
  localparam int SNAP_BOUND = 7;
  localparam int SCAN_CYCLES = N_SENSOR;
  localparam int AGE_MAX = 65535;

  // Count slot of a domain: classes 0 to 3, then the leaking ticks
  localparam int SLOT_LEAK = N_CLASS;
  localparam int N_SLOT = N_CLASS + 1;

  // ===========================================================================
  // Windows and the drain schedule
  // ===========================================================================
  function automatic int mdl_window_code(input logic [3:0] window_log2);
    return (int'(window_log2) > WINDOW_CODE_MAX) ? WINDOW_CODE_MAX : int'(window_log2);
  endfunction

  function automatic int mdl_window_ticks(input int code);
    return WINDOW_BASE_TICKS << code;
  endfunction

  // Row pair of a count slot: half 0 holds classes 0, 1 and the leak count
  function automatic int mdl_row_pair(input int dom, input int slot);
    return 2 * dom + ((slot == 2 || slot == 3) ? 1 : 0);
  endfunction

  // Sweep whose visit drains an event of cycle e: the first visit after e
  function automatic int mdl_drain_sweep(input int e, input int row_pair);
    return (e - 2 * row_pair + SWEEP_CYCLES) / SWEEP_CYCLES;
  endfunction

  // First sweep that starts after cycle c
  function automatic int mdl_sweep_after(input int c);
    return (c < 0) ? 0 : c / SWEEP_CYCLES + 1;
  endfunction

  // ===========================================================================
  // Domain states
  // ===========================================================================
  function automatic logic mdl_leaking(input logic [4:0] state);
    case (state)
      SEQ_X_RST, SEQ_X_RESTORE, SEQ_X_ISO, SEQ_X_QUIESCE, SEQ_RUN, SEQ_N_HOLD, SEQ_N_QUIESCE,
          SEQ_N_FLUSH, SEQ_N_SAVE, SEQ_N_ISO, SEQ_N_RST, SEQ_A_UNWIND:
      return 1'b1;
      SEQ_X_CLK, SEQ_N_CLKGATE, SEQ_N_WAIT, SEQ_X_HOLD: return 1'b1;
      SEQ_X_RRESTORE: return 1'b1;
      SEQ_N_RETAIN, SEQ_R_FAULT: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Window energy
  // ===========================================================================
  function automatic logic [7:0] mdl_leak_addr(input int kind, input logic [VID_W-1:0] vid,
                                               input logic [TEMP_W-1:0] temp,
                                               input logic temp_valid);
    logic [2:0] t;
    t = temp_valid ? temp[TEMP_W-1-:3] : 3'd7;
    return {2'(kind), vid[VID_W-1-:3], t};
  endfunction

  function automatic longint unsigned mdl_sat_count(input longint unsigned value, input int width);
    longint unsigned top;
    top = (64'd1 << width) - 1;
    return (value > top) ? top : value;
  endfunction

  // Retained ticks of a core or L2 are drained with its second row pair
  function automatic int mdl_ret_row_pair(input int dom);
    return 2 * dom + 1;
  endfunction

  // Retention term of a core or L2 from its raw retained ticks of one window
  function automatic longint unsigned mdl_ret_energy(input longint unsigned ticks,
                                                     input logic [LEAK_W-1:0] ret_leak);
    return ticks * longint'(ret_leak);
  endfunction

  // E[d] from the raw drained totals of one window. A window holds at most
  // 4,204 leaking or retained ticks, which their 13-bit fields keep whole.
  function automatic longint unsigned mdl_dom_energy(input logic [N_SLOT-1:0][63:0] count,
                                                     input logic [N_CLASS-1:0][WEIGHT_W-1:0] weight,
                                                     input logic [LEAK_W-1:0] leak);
    longint unsigned sum;
    sum = count[SLOT_LEAK] * longint'(leak);
    for (int c = 0; c < N_CLASS; c++)
    sum = sum + ((mdl_sat_count(count[c], CLASS_COUNT_W) * longint'(weight[c])) >> 4);
    return sum;
  endfunction

  function automatic logic [POWER_W-1:0] mdl_pkg_power(input longint unsigned pkg_window,
                                                       input int code);
    longint unsigned power;
    power = pkg_window >> (4 + code);
    return (power > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : power[31:0];
  endfunction

endpackage
