// =============================================================================
// tests_apb.svh : register file access tests at the APB port
// =============================================================================

// =============================================================================
// Reset values
// =============================================================================
// Expected values are typed from the register map of the interface
// specification.
task automatic apb_check_reset_values();
  int           addr[96];
  logic  [31:0] val [96];
  string        name[96];
  int           n;
  n = 0;
  addr[n] = R_ID;
  val[n] = 32'h504E_0100;
  name[n] = "ID reset value";
  n++;
  addr[n] = R_IRQ_STATUS;
  val[n]  = 32'h0000_0001;
  name[n] = "IRQ_STATUS after boot (LOG set by the boot events)";
  n++;
  addr[n] = R_IRQ_ENABLE;
  val[n]  = 32'h0000_0000;
  name[n] = "IRQ_ENABLE reset value";
  n++;
  addr[n] = R_LOG_CTRL;
  val[n]  = 32'h0000_0000;
  name[n] = "LOG_CTRL reads 0 (W1P)";
  n++;
  addr[n] = R_TIMER_ARM;
  val[n]  = 32'h0000_0000;
  name[n] = "TIMER_ARM reset value";
  n++;
  addr[n] = R_TIMER_DISARM;
  val[n]  = 32'h0000_0000;
  name[n] = "TIMER_DISARM reads as TIMER_ARM";
  n++;
  addr[n] = R_TIMER_DL + 4 * 9;
  val[n]  = 32'h0000_0000;
  name[n] = "TIMER_DL[9] reset value";
  n++;
  addr[n] = R_POLICY_MODE;
  val[n]  = 32'h0000_2222;
  name[n] = "POLICY_MODE reset value";
  n++;
  addr[n] = R_POLICY_CTRL;
  val[n]  = 32'h0020_2020;
  name[n] = "POLICY_CTRL reset value";
  n++;
  addr[n] = R_POLICY_DELAY;
  val[n]  = 32'h0080_0040;
  name[n] = "POLICY_DELAY reset value";
  n++;
  addr[n] = R_STORM;
  val[n]  = 32'h0010_0400;
  name[n] = "STORM reset value";
  n++;
  addr[n] = R_BIN_EDGE01;
  val[n]  = 32'h0020_0010;
  name[n] = "BIN_EDGE01 reset value";
  n++;
  addr[n] = R_BIN_EDGE23;
  val[n]  = 32'h0080_0040;
  name[n] = "BIN_EDGE23 reset value";
  n++;
  addr[n] = R_BIN_EDGE45;
  val[n]  = 32'h0200_0100;
  name[n] = "BIN_EDGE45 reset value";
  n++;
  addr[n] = R_BIN_EDGE6;
  val[n]  = 32'h0000_0400;
  name[n] = "BIN_EDGE6 reset value";
  n++;
  addr[n] = R_BE_E_FIXED;
  val[n]  = 32'h0000_0800;
  name[n] = "BE_E_FIXED[0] reset value";
  n++;
  addr[n] = R_BE_ENERGY;
  val[n]  = 32'h0200_0100;
  name[n] = "BE_ENERGY[0] reset value";
  n++;
  addr[n] = R_BE_FLUSH;
  val[n]  = 32'h0010_8889;
  name[n] = "BE_FLUSH[0] reset value";
  n++;
  addr[n] = R_BE_RESTORE;
  val[n]  = 32'h0000_0004;
  name[n] = "BE_RESTORE[0] reset value";
  n++;
  addr[n] = R_BE_E_FIXED + 16;
  val[n]  = 32'h0000_4000;
  name[n] = "BE_E_FIXED[1] reset value";
  n++;
  addr[n] = R_BE_ENERGY + 16;
  val[n]  = 32'h0100_0100;
  name[n] = "BE_ENERGY[1] reset value";
  n++;
  addr[n] = R_BE_FLUSH + 16;
  val[n]  = 32'h0040_8889;
  name[n] = "BE_FLUSH[1] reset value";
  n++;
  addr[n] = R_BE_RESTORE + 16;
  val[n]  = 32'h0000_0010;
  name[n] = "BE_RESTORE[1] reset value";
  n++;
  addr[n] = R_BE_COMMIT;
  val[n]  = 32'h0000_0000;
  name[n] = "BE_COMMIT reset value";
  n++;
  addr[n] = R_DOM_ON;
  val[n]  = 32'h0400_0000;
  name[n] = "DOM_ON reset value";
  n++;
  addr[n] = R_DOM_OFF;
  val[n]  = 32'h0400_0000;
  name[n] = "DOM_OFF reads as DOM_ON";
  n++;
  addr[n] = R_DOM_RETRY;
  val[n]  = 32'h0000_0000;
  name[n] = "DOM_RETRY reads 0";
  n++;
  addr[n] = R_DOM_FAULT;
  val[n]  = 32'h0000_0000;
  name[n] = "DOM_FAULT reset value";
  n++;
  addr[n] = R_TIMEOUT0;
  val[n]  = 32'h0400_0100;
  name[n] = "TIMEOUT0 reset value";
  n++;
  addr[n] = R_TIMEOUT1;
  val[n]  = 32'h0100_0100;
  name[n] = "TIMEOUT1 reset value";
  n++;
  addr[n] = R_TIMEOUT2;
  val[n]  = 32'h1000_0100;
  name[n] = "TIMEOUT2 reset value";
  n++;
  addr[n] = R_TIMEOUT3;
  val[n]  = 32'h0800_1000;
  name[n] = "TIMEOUT3 reset value";
  n++;
  addr[n] = R_RUSH_BUDGET;
  val[n]  = 32'h0000_0010;
  name[n] = "RUSH_BUDGET reset value";
  n++;
  addr[n] = R_SEG_COST;
  val[n]  = 32'h0808_0804;
  name[n] = "SEG_COST reset value";
  n++;
  addr[n] = R_PSTATE_REQ;
  val[n]  = 32'h0444_4444;
  name[n] = "PSTATE_REQ reset value";
  n++;
  addr[n] = R_IDLE_PSTATE;
  val[n]  = 32'h0000_0000;
  name[n] = "IDLE_PSTATE reset value";
  n++;
  addr[n] = R_RAIL_FLOOR0;
  val[n]  = 32'h3030_3030;
  name[n] = "RAIL_FLOOR0 reset value";
  n++;
  addr[n] = R_RAIL_FLOOR0 + 4;
  val[n]  = 32'h0000_3030;
  name[n] = "RAIL_FLOOR1 reset value";
  n++;
  addr[n] = R_RAIL_SLEEP1;
  val[n]  = 32'h0000_2020;
  name[n] = "RAIL_SLEEP1 reset value";
  n++;
  addr[n] = R_DVFS_CTRL;
  val[n]  = 32'h0000_0140;
  name[n] = "DVFS_CTRL reset value";
  n++;
  addr[n] = R_PSTATE_TBL;
  val[n]  = 32'h0030_0080;
  name[n] = "PSTATE[0][0] reset value";
  n++;
  addr[n] = R_PSTATE_TBL + 32'h20 * 3 + 4 * 5;
  val[n]  = 32'h0058_0300;
  name[n] = "PSTATE[3][5] reset value";
  n++;
  addr[n] = R_PSTATE_TBL + 32'h20 * 6 + 4 * 7;
  val[n]  = 32'h0068_0400;
  name[n] = "PSTATE[6][7] reset value";
  n++;
  addr[n] = R_EST_CTRL;
  val[n]  = 32'h0000_0006;
  name[n] = "EST_CTRL reset value";
  n++;
  addr[n] = R_ACT_WEIGHT + 8 * 3 + 4;
  val[n]  = 32'h0010_0010;
  name[n] = "ACT_WEIGHT[3][1] reset value";
  n++;
  addr[n] = R_CAP_CTRL;
  val[n]  = 32'h0000_0F00;
  name[n] = "CAP_CTRL reset value";
  n++;
  addr[n] = R_CAP_LIMIT;
  val[n]  = 32'h0000_FFFF;
  name[n] = "CAP_LIMIT reset value";
  n++;
  addr[n] = R_THERM_LEVEL;
  val[n]  = 32'h01A4_0168;
  name[n] = "THERM_LEVEL reset value";
  n++;
  addr[n] = R_SENSOR_MAP0;
  val[n]  = 32'h2211_1000;
  name[n] = "SENSOR_MAP0 reset value";
  n++;
  addr[n] = R_SENSOR_MAP1;
  val[n]  = 32'h5544_3332;
  name[n] = "SENSOR_MAP1 reset value";
  n++;
  addr[n] = R_THERM_STATUS;
  val[n]  = 32'h0000_0000;
  name[n] = "THERM_STATUS reset value";
  n++;
  addr[n] = R_CUR_WEIGHT;
  val[n]  = 32'h0804_0201;
  name[n] = "CUR_WEIGHT reset value";
  n++;
  addr[n] = R_CUR_HYST;
  val[n]  = 32'h0000_0010;
  name[n] = "CUR_HYST reset value";
  n++;
  addr[n] = 12'h1E0;
  val[n]  = 32'h0000_0000;
  name[n] = "PKG_CTRL reset value";
  n++;
  addr[n] = 12'h1E4;
  val[n]  = 32'h0000_0000;
  name[n] = "PKG_STATUS with no package sleep unit";
  n++;
  addr[n] = 12'h1E8;
  val[n]  = 32'h0000_0000;
  name[n] = "PKG_RESIDENCY with no package sleep unit";
  n++;
  addr[n] = 12'h608;
  val[n]  = 32'h0000_0000;
  name[n] = "PKG_ENERGY_LO with no estimation unit";
  n++;
  addr[n] = 12'h60C;
  val[n]  = 32'h0000_0000;
  name[n] = "PKG_ENERGY_HI with no estimation unit";
  n++;
  addr[n] = 12'h610;
  val[n]  = 32'h0000_0000;
  name[n] = "ENERGY_SEL reset value";
  n++;
  addr[n] = 12'h614;
  val[n]  = 32'h0000_0000;
  name[n] = "DOM_ENERGY_LO with no estimation unit";
  n++;
  addr[n] = 12'h618;
  val[n]  = 32'h0000_0000;
  name[n] = "DOM_ENERGY_HI with no estimation unit";
  n++;
  addr[n] = 12'h750;
  val[n]  = 32'h0000_FFFF;
  name[n] = "CAP_STATUS reset value";
  n++;
  addr[n] = 12'h754;
  val[n]  = 32'h0077_7777;
  name[n] = "THERM_PSTATE reset value";
  n++;
  addr[n] = 12'h758;
  val[n]  = 32'h0000_0100;
  name[n] = "SENSOR_CTRL reset value";
  n++;
  addr[n] = 12'h75C;
  val[n]  = 32'h0000_0000;
  name[n] = "SENSOR_STATUS reset value";
  n++;
  addr[n] = 12'h760;
  val[n]  = 32'h0000_0000;
  name[n] = "CUR_STATUS reset value";
  n++;
  addr[n] = R_LEAK;
  val[n]  = 32'h0000_0000;
  name[n] = "LEAK[0] cleared after reset";
  n++;
  addr[n] = R_LEAK + 4 * 255;
  val[n]  = 32'h0000_0000;
  name[n] = "LEAK[255] cleared after reset";
  n++;
  for (int c = 0; c < N_CLUSTER; c++) begin
    addr[n] = R_L2_DIRTY + 4 * c;
    val[n]  = 32'h0;
    name[n] = $sformatf("L2_DIRTY[%0d] with a clean L2", c);
    n++;
  end
  for (int i = 0; i < n; i++) reg_expect(addr[i], val[i], name[i]);
endtask

// Domain states after boot: the boot domains run, every other domain is off,
// and each boot domain has logged one RUNNING event
task automatic apb_check_boot_states();
  logic [31:0] data;
  logic [N_DOM-1:0] seen;
  reg_expect(R_LOG_STATUS, 32'h0000_0005, "LOG_STATUS after boot: five events, no drops");
  seen = '0;
  for (int i = 0; i < 5; i++) begin
    reg_rd(R_LOG_DATA, data);
    check(data[31] && data[27:23] == EVT_RUNNING, $sformatf(
          "boot log entry %0d is a RUNNING event (0x%08h)", i, data));
    if (data[22:18] < N_DOM) seen[data[22:18]] = 1'b1;
  end
  check_eq("boot RUNNING events name exactly the boot domains", BOOT_MASK, seen);
  reg_expect(R_LOG_STATUS, 32'h0000_0000, "LOG_STATUS empty after five reads");
  reg_expect(R_DOM_STATE0, 32'h0000_0007, "DOM_STATE0 after boot (core 0 RUN)");
  reg_expect(R_DOM_STATE0 + 4, 32'h0000_0000, "DOM_STATE1 after boot (cores 4-7 OFF)");
  reg_expect(R_DOM_STATE0 + 16, 32'h0000_0007, "DOM_STATE4 after boot (L2 0 RUN)");
  reg_expect(R_DOM_STATE0 + 20, 32'h0000_0707, "DOM_STATE5 after boot (LLC, fabric RUN)");
  reg_expect(R_DOM_STATE0 + 24, 32'h0007_0000, "DOM_STATE6 after boot (I/O RUN)");
  reg_expect(R_NOW_STATUS, 32'h0000_0001, "NOW_STATUS valid after boot");
endtask

// =============================================================================
// Read and write
// =============================================================================
task automatic apb_rw_pattern(input int addr, input logic [31:0] mask, input logic [31:0] restore,
                              input string name);
  logic [31:0] pat[3];
  pat[0] = 32'hFFFF_FFFF;
  pat[1] = 32'hA5C3_5A3C;
  pat[2] = 32'h0000_0000;
  for (int i = 0; i < 3; i++) begin
    reg_wr(addr, pat[i]);
    reg_expect(addr, pat[i] & mask, $sformatf("%s write 0x%08h reads back masked", name, pat[i]));
  end
  reg_wr(addr, restore);
endtask

task automatic apb_check_rw();
  int           addr[13];
  logic  [31:0] mask[13];
  logic  [31:0] rst [13];
  string        name[13];
  addr[0] = R_IRQ_ENABLE;
  mask[0] = 32'h0000_07FF;
  rst[0]  = 32'h0;
  name[0] = "IRQ_ENABLE";
  addr[1] = R_TIMER_DL + 4 * 3;
  mask[1] = 32'hFFFF_FFFF;
  rst[1]  = 32'h0;
  name[1] = "TIMER_DL[3]";
  addr[2] = R_BIN_EDGE6;
  mask[2] = 32'h0000_FFFF;
  rst[2]  = 32'h0400;
  name[2] = "BIN_EDGE6";
  addr[3] = R_STORM;
  mask[3] = 32'h00FF_FFFF;
  rst[3]  = 32'h0010_0400;
  name[3] = "STORM";
  addr[4] = R_BE_FLUSH + 16;
  mask[4] = 32'h00FF_FFFF;
  rst[4]  = 32'h0040_8889;
  name[4] = "BE_FLUSH[1]";
  addr[5] = R_TIMEOUT2;
  mask[5] = 32'hFFFF_FFFF;
  rst[5]  = 32'h1000_0100;
  name[5] = "TIMEOUT2";
  addr[6] = R_EST_CTRL;
  mask[6] = 32'h0000_000F;
  rst[6]  = 32'h6;
  name[6] = "EST_CTRL";
  addr[7] = R_CUR_HYST;
  mask[7] = 32'h0000_0FFF;
  rst[7]  = 32'h10;
  name[7] = "CUR_HYST";
  addr[8] = R_PSTATE_TBL + 32'h20 * 2 + 4 * 1;
  mask[8] = 32'h00FF_0FFF;
  rst[8]  = 32'h0038_0100;
  name[8] = "PSTATE[2][1]";
  addr[9] = R_LEAK + 4 * 77;
  mask[9] = 32'h0000_FFFF;
  rst[9]  = 32'h0;
  name[9] = "LEAK[77]";
  addr[10] = 12'h1E0;
  mask[10] = 32'h0000_0001;
  rst[10]  = 32'h0;
  name[10] = "PKG_CTRL";
  addr[11] = 12'h610;
  mask[11] = 32'h0000_001F;
  rst[11]  = 32'h0;
  name[11] = "ENERGY_SEL";
  addr[12] = 12'h758;
  mask[12] = 32'h0000_FFFF;
  rst[12]  = 32'h0100;
  name[12] = "SENSOR_CTRL";
  for (int i = 0; i < 13; i++) apb_rw_pattern(addr[i], mask[i], rst[i], name[i]);
endtask

// Byte strobes: lanes with a low strobe keep their value
task automatic apb_check_strobes();
  logic        err;
  logic [31:0] dummy;
  reg_wr(R_TIMER_DL + 4 * 5, 32'hFFFF_FFFF);
  apb_do(1'b1, R_TIMER_DL + 4 * 5, 32'h1234_5678, 4'b0101, dummy, err);
  check(!err, "strobed write completes without PSLVERR");
  reg_expect(R_TIMER_DL + 4 * 5, 32'hFF34_FF78, "PSTRB 0101 writes lanes 0 and 2 only");
  apb_do(1'b1, R_TIMER_DL + 4 * 5, 32'h0000_0000, 4'b0000, dummy, err);
  check(!err, "write with PSTRB 0 completes without PSLVERR");
  reg_expect(R_TIMER_DL + 4 * 5, 32'hFF34_FF78, "PSTRB 0000 writes nothing");
  apb_do(1'b1, R_TIMER_DL + 4 * 5, 32'hAABB_CCDD, 4'b1000, dummy, err);
  reg_expect(R_TIMER_DL + 4 * 5, 32'hAA34_FF78, "PSTRB 1000 writes lane 3 only");
  reg_wr(R_TIMER_DL + 4 * 5, 32'h0);
endtask

// =============================================================================
// Errors: read-only, unmapped and unprivileged accesses
// =============================================================================
task automatic apb_expect_error(input logic wr, input int addr, input logic [31:0] wdata,
                                input string what);
  logic [31:0] rdata;
  logic        err;
  apb_do(wr, addr, wdata, 4'hF, rdata, err);
  check(err === 1'b1, $sformatf("%s: PSLVERR on %s 0x%03x", what, wr ? "write" : "read", addr));
  check_eq($sformatf("%s: PRDATA is 0 on the error response", what), 32'h0, rdata);
endtask

task automatic apb_check_errors();
  int unmapped[15];
  unmapped[0]  = 12'h00C;
  unmapped[1]  = 12'h01C;
  unmapped[2]  = 12'h050;
  unmapped[3]  = 12'h1BC;
  unmapped[4]  = 12'h120;
  unmapped[5]  = 12'h164;
  unmapped[6]  = 12'h190;
  unmapped[7]  = 12'h1DC;
  unmapped[8]  = 12'h210;
  unmapped[9]  = 12'h5E0;
  unmapped[10] = 12'h5FC;
  unmapped[11] = 12'hBFC;
  unmapped[12] = 12'h1EC;
  unmapped[13] = 12'h61C;
  unmapped[14] = 12'h764;
  for (int i = 0; i < 15; i++) begin
    apb_expect_error(1'b0, unmapped[i], 32'h0, "unmapped read");
    apb_expect_error(1'b1, unmapped[i], 32'hFFFF_FFFF, "unmapped write");
  end

  // Read-only registers: the write fails and changes nothing
  apb_expect_error(1'b1, R_ID, 32'h0, "write to RO ID");
  reg_expect(R_ID, 32'h504E_0100, "ID unchanged by a failed write");
  apb_expect_error(1'b1, R_DOM_FAULT, 32'hFFFF_FFFF, "write to RO DOM_FAULT");
  reg_expect(R_DOM_FAULT, 32'h0, "DOM_FAULT unchanged by a failed write");
  apb_expect_error(1'b1, R_LOG_STATUS, 32'hFFFF_FFFF, "write to RO LOG_STATUS");
  apb_expect_error(1'b1, R_NOW_STATUS, 32'h0, "write to RO NOW_STATUS");
  apb_expect_error(1'b1, R_DOM_STATE0 + 8, 32'hFFFF_FFFF, "write to RO DOM_STATE2");
  apb_expect_error(1'b1, R_L2_DIRTY + 4, 32'h1, "write to RO L2_DIRTY[1]");
  apb_expect_error(1'b1, 12'h1E4, 32'hFFFF_FFFF, "write to RO PKG_STATUS");
  apb_expect_error(1'b1, 12'h60C, 32'hFFFF_FFFF, "write to RO PKG_ENERGY_HI");
  apb_expect_error(1'b1, 12'h750, 32'h0, "write to RO CAP_STATUS");
  reg_expect(12'h750, 32'h0000_FFFF, "CAP_STATUS unchanged by a failed write");
  apb_expect_error(1'b1, 12'h754, 32'h0, "write to RO THERM_PSTATE");
  reg_expect(12'h754, 32'h0077_7777, "THERM_PSTATE unchanged by a failed write");
  apb_expect_error(1'b1, 12'h760, 32'hF, "write to RO CUR_STATUS");

  // Unprivileged access: error, no effect, reads 0
  u_apb.prot = 3'b000;
  apb_expect_error(1'b1, R_BIN_EDGE6, 32'h0000_1234, "unprivileged write");
  apb_expect_error(1'b0, R_ID, 32'h0, "unprivileged read");
  u_apb.prot = 3'b001;
  reg_expect(R_BIN_EDGE6, 32'h0000_0400, "BIN_EDGE6 unchanged by an unprivileged write");
  u_apb.prot = 3'b111;
  reg_expect(R_ID, 32'h504E_0100, "PPROT[2:1] ignored");
  u_apb.prot = 3'b001;
endtask

// =============================================================================
// Retention registers
// =============================================================================
// Reset values, read and write masks, the read-only counters and the
// unmapped offsets around the group, typed from the register map. With
// retention disabled no context enters R, so every counter reads 0.
task automatic apb_check_ret_regs();
  int           addr[9];
  logic  [31:0] mask[9];
  logic  [31:0] rst [9];
  string        name[9];
  int           holes[5];
  addr[0] = 12'h1D8;
  mask[0] = 32'hFFFF_FFFF;
  rst[0]  = 32'h0100_0100;
  name[0] = "TIMEOUT4";
  addr[1] = 12'h300;
  mask[1] = 32'h0003_FF33;
  rst[1]  = 32'h0000_2230;
  name[1] = "RET_CTRL";
  addr[2] = 12'h304;
  mask[2] = 32'hFFFF_FFFF;
  rst[2]  = 32'h0010_0004;
  name[2] = "RET_TBE";
  addr[3] = 12'h308;
  mask[3] = 32'h0000_FFFF;
  rst[3]  = 32'h0000_0040;
  name[3] = "RET_TX";
  addr[4] = 12'h30C;
  mask[4] = 32'hFFFF_FFFF;
  rst[4]  = 32'h0100_0100;
  name[4] = "RET_X";
  addr[5] = 12'h310;
  mask[5] = 32'hFFFF_FFFF;
  rst[5]  = 32'h0400_0200;
  name[5] = "RET_PROMO";
  addr[6] = 12'h314;
  mask[6] = 32'hFFFF_FFFF;
  rst[6]  = 32'h3030_3030;
  name[6] = "RET_VID0";
  addr[7] = 12'h318;
  mask[7] = 32'h0000_FFFF;
  rst[7]  = 32'h0000_3030;
  name[7] = "RET_VID1";
  addr[8] = 12'h31C;
  mask[8] = 32'hFFFF_FFFF;
  rst[8]  = 32'h0000_0000;
  name[8] = "RET_LEAK";
  for (int i = 0; i < 9; i++) reg_expect(addr[i], rst[i], $sformatf("%s reset value", name[i]));
  for (int x = 0; x < N_RET; x++) begin
    reg_expect(12'h340 + 4 * x, 32'h0, $sformatf("RET_COUNT[%0d] with retention disabled", x));
  end
  for (int i = 0; i < 9; i++) apb_rw_pattern(addr[i], mask[i], rst[i], name[i]);
  for (int i = 0; i < 9; i++) reg_expect(addr[i], rst[i], $sformatf("%s restored", name[i]));

  apb_expect_error(1'b1, 12'h340, 32'hFFFF_FFFF, "write to RO RET_COUNT[0]");
  apb_expect_error(1'b1, 12'h38C, 32'hFFFF_FFFF, "write to RO RET_COUNT[19]");
  reg_expect(12'h340, 32'h0, "RET_COUNT[0] unchanged by a failed write");
  reg_expect(12'h38C, 32'h0, "RET_COUNT[19] unchanged by a failed write");

  holes[0] = 12'h2FC;
  holes[1] = 12'h320;
  holes[2] = 12'h33C;
  holes[3] = 12'h390;
  holes[4] = 12'h3FC;
  for (int i = 0; i < 5; i++) begin
    apb_expect_error(1'b0, holes[i], 32'h0, "unmapped read near the retention registers");
    apb_expect_error(1'b1, holes[i], 32'hFFFF_FFFF, "unmapped write near the retention registers");
  end

  // IRQ_STATUS bit 10 (UNCORR) is W1C and stays clear with retention off
  reg_expect(R_IRQ_STATUS, 32'h0, "IRQ_STATUS clear before the UNCORR write");
  reg_wr(R_IRQ_STATUS, 32'h400);
  reg_expect(R_IRQ_STATUS, 32'h0, "IRQ_STATUS.UNCORR not set by a write of 1");
endtask

// =============================================================================
// W1S, W1C and W1P registers
// =============================================================================
task automatic apb_check_w1();
  logic [31:0] now;
  int          spent;

  // Timer arm bits through TIMER_ARM (W1S) and TIMER_DISARM (W1C); the
  // deadline is far ahead so the timer never fires during the test.
  reg_rd(R_NOW, now);
  reg_wr(R_TIMER_DL + 4 * 7, now + 32'h4000_0000);
  reg_wr(R_TIMER_DL + 4 * 2, now + 32'h4000_0000);
  reg_wr(R_TIMER_ARM, 32'h0000_0080);
  reg_expect(R_TIMER_ARM, 32'h0000_0080, "TIMER_ARM W1S sets bit 7");
  reg_wr(R_TIMER_ARM, 32'h0000_0004);
  reg_expect(R_TIMER_ARM, 32'h0000_0084, "TIMER_ARM W1S sets bit 2, keeps bit 7");
  reg_wr(R_TIMER_ARM, 32'h0000_0000);
  reg_expect(R_TIMER_ARM, 32'h0000_0084, "TIMER_ARM write of 0 has no effect");
  reg_expect(R_TIMER_DISARM, 32'h0000_0084, "TIMER_DISARM reads as TIMER_ARM");
  reg_wr(R_TIMER_DISARM, 32'h0000_0080);
  reg_expect(R_TIMER_ARM, 32'h0000_0004, "TIMER_DISARM W1C clears bit 7 only");
  reg_wr(R_TIMER_DISARM, 32'h0000_FFFF);
  reg_expect(R_TIMER_ARM, 32'h0000_0000, "TIMER_DISARM W1C clears the rest");

  // W1P registers read 0
  reg_wr(R_DOM_RETRY, 32'h0);
  reg_expect(R_DOM_RETRY, 32'h0, "DOM_RETRY reads 0 after a write");
  reg_wr(R_EST_CTRL, 32'h0000_0106);
  reg_expect(R_EST_CTRL, 32'h0000_0006, "EST_CTRL.CLEAR reads 0 after a write of 1");

  // DOM_ON (W1S) powers the NPU up, its RUNNING event sets IRQ_STATUS.LOG,
  // IRQ_STATUS is W1C and DOM_OFF (W1C) releases the NPU again.
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h7FF);
  reg_expect(R_IRQ_STATUS, 32'h0, "IRQ_STATUS clear before the NPU power-up");
  reg_wr(R_IRQ_ENABLE, 32'h1);
  reg_wr(R_DOM_ON, 32'h1 << DOM_NPU);
  reg_expect(R_DOM_ON, 32'h0400_0000 | (32'h1 << DOM_NPU), "DOM_ON W1S sets the NPU bit");
  wait_running_mask(N_DOM'(1) << DOM_NPU, 2000, spent);
  check(spent < 2000, "NPU reaches running after its DOM_ON bit is set");
  wait_cycles(20);
  reg_expect(R_IRQ_STATUS, 32'h1, "IRQ_STATUS.LOG set by the NPU RUNNING event");
  check(o_irq === 1'b1, "o_irq high with IRQ_STATUS.LOG set and enabled");
  reg_wr(R_IRQ_STATUS, 32'h0);
  reg_expect(R_IRQ_STATUS, 32'h1, "IRQ_STATUS write of 0 has no effect");
  reg_wr(R_IRQ_STATUS, 32'h1);
  reg_expect(R_IRQ_STATUS, 32'h0, "IRQ_STATUS W1C clears LOG");
  wait_cycles(2);
  check(o_irq === 1'b0, "o_irq low once IRQ_STATUS is clear");
  reg_wr(R_DOM_OFF, 32'h0);
  reg_expect(R_DOM_ON, 32'h0400_0000 | (32'h1 << DOM_NPU), "DOM_OFF write of 0 has no effect");
  reg_wr(R_DOM_OFF, 32'h1 << DOM_NPU);
  reg_expect(R_DOM_ON, 32'h0400_0000, "DOM_OFF W1C clears the NPU bit");
  wait_off(DOM_NPU, 3000, spent);
  check(spent < 3000, "NPU powers off after its DOM_ON bit is cleared");
  wait_cycles(20);
  reg_wr(R_IRQ_ENABLE, 32'h0);
  reg_wr(R_LOG_CTRL, 32'h1);
  reg_wr(R_IRQ_STATUS, 32'h7FF);
endtask

// =============================================================================
// Back-to-back transfers and wait states
// =============================================================================
task automatic apb_check_back_to_back();
  logic [31:0] d0;
  logic [31:0] d1;
  logic [31:0] d2;
  logic        e0;
  logic        e1;
  logic        e2;
  logic        e3;
  time         t0;
  time         t1;

  // Posted on an edge, four zero-wait transfers back to back end 8 edges
  // later, two per transfer with no idle cycle between them.
  @(posedge i_clk);
  t0 = $time;
  apb_do(1'b1, R_TIMER_DL + 4 * 10, 32'h1111_2222, 4'hF, d0, e0);
  apb_do(1'b1, R_TIMER_DL + 4 * 11, 32'h3333_4444, 4'hF, d0, e1);
  apb_do(1'b0, R_TIMER_DL + 4 * 10, 32'h0, 4'h0, d1, e2);
  apb_do(1'b0, R_TIMER_DL + 4 * 11, 32'h0, 4'h0, d2, e3);
  t1 = $time;
  check(!e0 && !e1 && !e2 && !e3, "back-to-back transfers complete without PSLVERR");
  check_eq("back-to-back read of TIMER_DL[10]", 32'h1111_2222, d1);
  check_eq("back-to-back read of TIMER_DL[11]", 32'h3333_4444, d2);
  measure("apb_b2b_4xfer_edges", int'((t1 - t0) / (2 * CLK_HALF)));
  check_eq("four back-to-back zero-wait transfers end 8 edges after they are posted", 8,
           (t1 - t0) / (2 * CLK_HALF));

  // A register read has no wait state, a LEAK read has one
  apb_do(1'b0, R_BIN_EDGE01, 32'h0, 4'h0, d0, e0);
  check_eq("register read wait states", 0, u_apb.last_wait);
  apb_do(1'b0, R_LEAK + 4 * 9, 32'h0, 4'h0, d0, e0);
  check_eq("LEAK read wait states", 1, u_apb.last_wait);
  apb_do(1'b1, R_LEAK + 4 * 9, 32'h0000_BEEF, 4'hF, d0, e0);
  check_eq("LEAK write wait states", 0, u_apb.last_wait);
  apb_do(1'b0, R_LEAK + 4 * 9, 32'h0, 4'h0, d0, e0);
  check_eq("LEAK[9] read back", 32'h0000_BEEF, d0);
  apb_do(1'b0, R_LOG_DATA, 32'h0, 4'h0, d0, e0);
  check_eq("LOG_DATA read wait states", 1, u_apb.last_wait);
  check_eq("LOG_DATA of an empty log reads VALID 0", 0, d0[31]);
  reg_wr(R_LEAK + 4 * 9, 32'h0);
endtask

// =============================================================================
// PREADY during reset and initialisation
// =============================================================================
// A transfer is started in the first cycle after the reset pin rises. It
// must be held with PREADY low until RAM clearing ends, then complete with
// the reset value.
task automatic apb_access_after_ctl_reset(input string what);
  logic [31:0] data;
  logic        err;
  int          low_in_reset;
  low_in_reset = 1;
  ctl_reset_assert();
  repeat (6) begin
    @(posedge i_clk);
    if (o_pready !== 1'b0) low_in_reset = 0;
  end
  ctl_reset_release();
  apb_do(1'b0, R_POLICY_DELAY, 32'h0, 4'h0, data, err);
  check(low_in_reset == 1, $sformatf("%s: PREADY low while the control reset is asserted", what));
  check(!err, $sformatf("%s: first access after reset completes without PSLVERR", what));
  check_eq($sformatf("%s: first access after reset returns the reset value", what), 32'h0080_0040,
           data);
  check(u_apb.last_wait > 0, $sformatf("%s: PREADY held low during RAM clearing", what));
  measure("apb_init_wait_cycles", u_apb.last_wait);
endtask

// A write started while the control reset is asserted is held with PREADY
// low and carried out on the reset state once initialisation ends
task automatic apb_write_in_reset();
  logic [31:0] data;
  logic        err;
  reg_wr(R_BIN_EDGE6, 32'h0000_0123);
  fork
    ctl_reset(12);
    begin
      wait_cycles(3);
      apb_do(1'b1, R_BIN_EDGE6, 32'h0000_0555, 4'hF, data, err);
    end
  join
  check(!err && u_apb.last_wait > 0, "write started during reset waits and completes, no error");
  reg_expect(R_BIN_EDGE6, 32'h0000_0555, "write started during reset is carried out after it");
endtask

// A write held during initialisation must take effect
task automatic apb_write_during_init();
  logic [31:0] data;
  logic        err;
  ctl_reset(4);
  apb_do(1'b1, R_BIN_EDGE6, 32'h0000_0777, 4'hF, data, err);
  check(!err && u_apb.last_wait > 0,
        "write started in the first cycle after reset waits, no error");
  reg_expect(R_BIN_EDGE6, 32'h0000_0777, "write held through initialisation takes effect");
  reg_wr(R_BIN_EDGE6, 32'h0000_0400);
endtask

// =============================================================================
// Test: apb_regs
// =============================================================================
task automatic t_apb_regs();
  int spent;
  assumption("ID MINOR reads 0x00 and MAJOR 0x01 as typed in the register map");
  assumption("a write of PSTRB 0 completes without error; PPROT[0] = 1 marks privileged");
  apb_access_after_ctl_reset("reset during boot");
  wait_boot("power-on boot");
  apb_check_reset_values();
  apb_check_boot_states();
  apb_check_rw();
  apb_check_strobes();
  apb_check_errors();
  apb_check_w1();
  apb_check_ret_regs();
  apb_check_back_to_back();
  apb_write_during_init();
  wait_boot("boot after the second control reset");
  reg_expect(R_TIMER_DL + 4 * 10, 32'h0, "TIMER_DL[10] back to its reset value after reset");
  apb_write_in_reset();
  wait_boot("boot after the third control reset");
  reg_wr(R_BIN_EDGE6, 32'h0000_0400);
endtask

// =============================================================================
// Test: por_assert
// =============================================================================
// Power-on from an unknown state with the design's assertions enabled from
// time 0, then a boot and a register read.
task automatic t_por_assert();
  assumption("design assertions must hold, or be disabled by reset, from time 0");
  wait_boot("power-on with assertions from time 0");
  reg_expect(R_ID, 32'h504E_0100, "ID after power-on");
endtask
