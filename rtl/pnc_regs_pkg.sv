// =============================================================================
// pnc_regs_pkg.sv : register map of the APB register file
// =============================================================================

package pnc_regs_pkg;

  import pnc_pkg::*;

  localparam int ADDR_W = APB_ADDR_W;
  localparam int DATA_W = APB_DATA_W;

  // ===========================================================================
  // Register map
  // ===========================================================================
  // Block
  localparam logic [ADDR_W-1:0] A_ID = 12'h000;
  localparam logic [ADDR_W-1:0] A_IRQ_STATUS = 12'h004;
  localparam logic [ADDR_W-1:0] A_IRQ_ENABLE = 12'h008;
  localparam logic [ADDR_W-1:0] A_LOG_DATA = 12'h010;
  localparam logic [ADDR_W-1:0] A_LOG_STATUS = 12'h014;
  localparam logic [ADDR_W-1:0] A_LOG_CTRL = 12'h018;

  // Time base and wake timers
  localparam logic [ADDR_W-1:0] A_NOW = 12'h040;
  localparam logic [ADDR_W-1:0] A_NOW_STATUS = 12'h044;
  localparam logic [ADDR_W-1:0] A_TIMER_ARM = 12'h048;
  localparam logic [ADDR_W-1:0] A_TIMER_DISARM = 12'h04C;
  localparam logic [ADDR_W-1:0] A_TIMER_DL = 12'h080;

  // Idle policy
  localparam logic [ADDR_W-1:0] A_POLICY_MODE = 12'h100;
  localparam logic [ADDR_W-1:0] A_POLICY_CTRL = 12'h104;
  localparam logic [ADDR_W-1:0] A_POLICY_DELAY = 12'h108;
  localparam logic [ADDR_W-1:0] A_STORM = 12'h10C;
  localparam logic [ADDR_W-1:0] A_BIN_EDGE01 = 12'h110;
  localparam logic [ADDR_W-1:0] A_BIN_EDGE23 = 12'h114;
  localparam logic [ADDR_W-1:0] A_BIN_EDGE45 = 12'h118;
  localparam logic [ADDR_W-1:0] A_BIN_EDGE6 = 12'h11C;

  // Break-even
  localparam logic [ADDR_W-1:0] A_BE_SET = 12'h140;
  localparam logic [ADDR_W-1:0] A_BE_COMMIT = 12'h160;

  // Domains
  localparam logic [ADDR_W-1:0] A_DOM_ON = 12'h180;
  localparam logic [ADDR_W-1:0] A_DOM_OFF = 12'h184;
  localparam logic [ADDR_W-1:0] A_DOM_RETRY = 12'h188;
  localparam logic [ADDR_W-1:0] A_DOM_FAULT = 12'h18C;
  localparam logic [ADDR_W-1:0] A_DOM_STATE = 12'h1A0;
  localparam logic [ADDR_W-1:0] A_TIMEOUT0 = 12'h1C0;
  localparam logic [ADDR_W-1:0] A_TIMEOUT1 = 12'h1C4;
  localparam logic [ADDR_W-1:0] A_TIMEOUT2 = 12'h1C8;
  localparam logic [ADDR_W-1:0] A_TIMEOUT3 = 12'h1CC;
  localparam logic [ADDR_W-1:0] A_RUSH_BUDGET = 12'h1D0;
  localparam logic [ADDR_W-1:0] A_SEG_COST = 12'h1D4;
  localparam logic [ADDR_W-1:0] A_TIMEOUT4 = 12'h1D8;
  localparam logic [ADDR_W-1:0] A_PKG_CTRL = 12'h1E0;
  localparam logic [ADDR_W-1:0] A_PKG_STATUS = 12'h1E4;
  localparam logic [ADDR_W-1:0] A_PKG_RESIDENCY = 12'h1E8;

  // L2
  localparam logic [ADDR_W-1:0] A_L2_DIRTY = 12'h200;

  // Retention
  localparam logic [ADDR_W-1:0] A_RET_CTRL = 12'h300;
  localparam logic [ADDR_W-1:0] A_RET_TBE = 12'h304;
  localparam logic [ADDR_W-1:0] A_RET_TX = 12'h308;
  localparam logic [ADDR_W-1:0] A_RET_X = 12'h30C;
  localparam logic [ADDR_W-1:0] A_RET_PROMO = 12'h310;
  localparam logic [ADDR_W-1:0] A_RET_VID0 = 12'h314;
  localparam logic [ADDR_W-1:0] A_RET_VID1 = 12'h318;
  localparam logic [ADDR_W-1:0] A_RET_LEAK = 12'h31C;
  localparam logic [ADDR_W-1:0] A_RET_COUNT = 12'h340;

  // DVFS
  localparam logic [ADDR_W-1:0] A_PSTATE_REQ = 12'h400;
  localparam logic [ADDR_W-1:0] A_IDLE_PSTATE = 12'h404;
  localparam logic [ADDR_W-1:0] A_RAIL_FLOOR0 = 12'h408;
  localparam logic [ADDR_W-1:0] A_RAIL_FLOOR1 = 12'h40C;
  localparam logic [ADDR_W-1:0] A_RAIL_SLEEP0 = 12'h410;
  localparam logic [ADDR_W-1:0] A_RAIL_SLEEP1 = 12'h414;
  localparam logic [ADDR_W-1:0] A_DVFS_CTRL = 12'h418;
  localparam logic [ADDR_W-1:0] A_RAIL_VID0 = 12'h420;
  localparam logic [ADDR_W-1:0] A_RAIL_VID1 = 12'h424;
  localparam logic [ADDR_W-1:0] A_PLL_FREQ = 12'h430;
  localparam logic [ADDR_W-1:0] A_PLL_CEIL = 12'h440;
  localparam logic [ADDR_W-1:0] A_PSTATE = 12'h500;

  // Power estimation
  localparam logic [ADDR_W-1:0] A_EST_CTRL = 12'h600;
  localparam logic [ADDR_W-1:0] A_PKG_POWER = 12'h604;
  localparam logic [ADDR_W-1:0] A_PKG_ENERGY_L = 12'h608;
  localparam logic [ADDR_W-1:0] A_PKG_ENERGY_H = 12'h60C;
  localparam logic [ADDR_W-1:0] A_ENERGY_SEL = 12'h610;
  localparam logic [ADDR_W-1:0] A_DOM_ENERGY_L = 12'h614;
  localparam logic [ADDR_W-1:0] A_DOM_ENERGY_H = 12'h618;
  localparam logic [ADDR_W-1:0] A_ACT_WEIGHT = 12'h620;

  // Capping, thermal and current
  localparam logic [ADDR_W-1:0] A_CAP_CTRL = 12'h700;
  localparam logic [ADDR_W-1:0] A_CAP_LIMIT = 12'h704;
  localparam logic [ADDR_W-1:0] A_CAP_PI = 12'h708;
  localparam logic [ADDR_W-1:0] A_CAP_STEP = 12'h70C;
  localparam logic [ADDR_W-1:0] A_THERM_LEVEL = 12'h720;
  localparam logic [ADDR_W-1:0] A_THERM_CTRL = 12'h724;
  localparam logic [ADDR_W-1:0] A_SENSOR_MAP0 = 12'h728;
  localparam logic [ADDR_W-1:0] A_SENSOR_MAP1 = 12'h72C;
  localparam logic [ADDR_W-1:0] A_THERM_STATUS = 12'h730;
  localparam logic [ADDR_W-1:0] A_RAIL_TEMP0 = 12'h734;
  localparam logic [ADDR_W-1:0] A_RAIL_TEMP1 = 12'h738;
  localparam logic [ADDR_W-1:0] A_RAIL_TEMP2 = 12'h73C;
  localparam logic [ADDR_W-1:0] A_CUR_WEIGHT = 12'h740;
  localparam logic [ADDR_W-1:0] A_CUR_LIMIT0 = 12'h744;
  localparam logic [ADDR_W-1:0] A_CUR_LIMIT1 = 12'h748;
  localparam logic [ADDR_W-1:0] A_CUR_HYST = 12'h74C;
  localparam logic [ADDR_W-1:0] A_CAP_STATUS = 12'h750;
  localparam logic [ADDR_W-1:0] A_THERM_PSTATE = 12'h754;
  localparam logic [ADDR_W-1:0] A_SENSOR_CTRL = 12'h758;
  localparam logic [ADDR_W-1:0] A_SENSOR_STATUS = 12'h75C;
  localparam logic [ADDR_W-1:0] A_CUR_STATUS = 12'h760;

  // Leakage table window
  localparam logic [ADDR_W-1:0] A_LEAK = 12'hC00;

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h504E_0100;

  // ===========================================================================
  // Event log entry
  // ===========================================================================
  localparam int LOG_DEPTH = 32;
  localparam int LOG_TIME_W = 18;
  localparam int LOG_SRC_W = $clog2(N_LOG_SRC);
  localparam int LOG_ENTRY_W = EVT_ARG_W + EVT_CODE_W + LOG_SRC_W + LOG_TIME_W;
  localparam int LOG_COUNT_W = $clog2(LOG_DEPTH) + 1;
  localparam int LOG_DROPS_W = 8;
  localparam int LOG_VALID_BIT = 31;
  localparam int LOG_ARG_LSB = 28;
  localparam int LOG_CODE_LSB = 23;
  localparam int LOG_SRC_LSB = 18;

  // ===========================================================================
  // Register fields and tables
  // ===========================================================================
  localparam int N_DOM_STATE_WORD = (N_DOM + 3) / 4;
  localparam int PSTATE_ENTRY_W = FREQ_W + VID_W;
  localparam int EST_CLEAR_BIT = 8;
  localparam int SNAP_VALID_BIT = 31;
  localparam int PKG_ENTRY_W = 16;
  localparam int ENERGY_HIGH_W = ENERGY_W - DATA_W;
  localparam int RET_COUNT_W = 16;

endpackage
