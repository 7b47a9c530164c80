// =============================================================================
// pnc_regs.sv : APB4 register file, event log and interrupts
// =============================================================================

module pnc_regs
  import pnc_pkg::*;
  import pnc_regs_pkg::*;
#(
    localparam int N_VID_BUCKET  = 8,
    localparam int N_TEMP_BUCKET = 8,
    localparam int LEAK_DEPTH    = N_KIND * N_VID_BUCKET * N_TEMP_BUCKET,
    localparam int LEAK_ADDR_W   = $clog2(LEAK_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    /* verilator lint_off UNUSEDSIGNAL */  // byte offset and PPROT[2:1] are ignored
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [           2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    input  logic                  i_init_done,
    input  logic                  i_apb_hold,

    // Estimation read port of the leakage table
    input  logic                   i_leak_rd_en,
    input  logic [LEAK_ADDR_W-1:0] i_leak_rd_addr,
    output logic [     LEAK_W-1:0] o_leak_rd_data,

    // Units
    output cfg_t                 o_cfg,
    input  sts_t                 i_sts,
    input  hw_upd_t              i_hw,
    /* verilator lint_off UNUSEDSIGNAL */  // log entries keep the low time bits only
    input  logic    [TICK_W-1:0] i_now,
    /* verilator lint_on UNUSEDSIGNAL */

    // Event log sources and interrupts
    input  logic [N_LOG_SRC-1:0]                 i_evt_valid,
    input  logic [N_LOG_SRC-1:0][EVT_CODE_W-1:0] i_evt_code,
    input  logic [N_LOG_SRC-1:0][ EVT_ARG_W-1:0] i_evt_arg,
    output logic [N_LOG_SRC-1:0]                 o_evt_ack,
    input  logic [    N_IRQ-1:0]                 i_irq_set,
    output logic                                 o_irq,

    // Retention entry and promotion pulses of contexts 0 to 19
    input logic [N_RET-1:0] i_ret_entry,
    input logic [N_RET-1:0] i_promo_start
);

  // Leakage RAM, one 8-bit lane per write strobe
  localparam int N_LEAK_LANE = LEAK_W / 8;

  // ===========================================================================
  // Request register
  // ===========================================================================
  // The address, direction, protection and strobes are registered in every
  // cycle. From the access phase on they hold the values of the setup phase,
  // so no address decode starts at a pin. PWDATA is used at the pins in the
  // access phase, because it only passes the byte mask on its way to a
  // register.
  logic              req_r;
  logic [ADDR_W-1:2] addr_r;
  logic              write_r;
  logic              priv_r;
  logic [       3:0] strb_r;
  logic              pready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r   <= 1'b0;
      addr_r  <= '0;
      write_r <= 1'b0;
      priv_r  <= 1'b0;
      strb_r  <= '0;
    end else begin
      req_r   <= i_psel && !pready;
      addr_r  <= i_paddr[ADDR_W-1:2];
      write_r <= i_pwrite;
      priv_r  <= i_pprot[0];
      strb_r  <= i_pstrb;
    end
  end

  // ===========================================================================
  // Transfer acceptance
  // ===========================================================================
  // A transfer is accepted in its first cycle with the request register set
  // once the slave is ready and not held, normally its access phase. It is
  // answered in that cycle, or one cycle later for a RAM read. An estimation
  // read of the leakage table holds off an access of its window. No transfer
  // is accepted or answered in a cycle with the reset asserted.
  logic              clear_done_r;
  logic              slow_r;
  logic              slow_log_r;
  logic              ready;
  logic              busy;
  logic              accept;
  logic [ADDR_W-1:0] addr;
  logic              hit;
  logic              writable;
  logic              is_log;
  logic              is_leak;
  logic              error;
  logic              wr_en;
  logic              rd_en;
  logic              log_read;
  logic [DATA_W-1:0] rd_word;
  logic [DATA_W-1:0] wmask;
  logic [DATA_W-1:0] wbits;
  logic [DATA_W-1:0] merged;

  assign ready    = i_rst_n && i_init_done && clear_done_r && !i_apb_hold;
  assign busy     = slow_r || (is_leak && i_leak_rd_en);
  assign accept   = req_r && ready && !busy;
  assign addr     = {addr_r, 2'b00};

  assign error    = !priv_r || !hit || (write_r && !writable);
  assign wr_en    = accept && write_r && !error;
  assign rd_en    = accept && !write_r && !error;
  assign log_read = rd_en && is_log;

  always_comb begin
    for (int b = 0; b < DATA_W / 8; b++) begin
      wmask[8*b+:8] = {8{strb_r[b]}};
    end
  end

  assign wbits  = i_pwdata & wmask;
  assign merged = (rd_word & ~wmask) | wbits;

  // ===========================================================================
  // Register state
  // ===========================================================================
  cfg_t                                      cfg_r;
  logic [        N_IRQ-1:0]                  irq_status_r;
  logic [        N_IRQ-1:0]                  irq_status_nxt;
  logic [        N_IRQ-1:0]                  irq_enable_r;
  logic                                      irq_r;
  logic [  LOG_COUNT_W-1:0]                  log_count;
  logic [  LOG_DROPS_W-1:0]                  log_drops;
  logic [  PKG_ENTRY_W-1:0]                  pkg_entries_r;
  logic                                      pkg_sleep_set_r;
  logic [ENERGY_HIGH_W-1:0]                  energy_high_r;
  logic [        N_RET-1:0][RET_COUNT_W-1:0] ret_entries_r;
  logic [        N_RET-1:0][RET_COUNT_W-1:0] ret_promos_r;

  // ===========================================================================
  // Read decode
  // ===========================================================================
  pnc_regs_rd u_rd (
      .i_addr       (addr),
      .i_cfg        (cfg_r),
      .i_sts        (i_sts),
      .i_irq_status (irq_status_r),
      .i_irq_enable (irq_enable_r),
      .i_log_count  (log_count),
      .i_log_drops  (log_drops),
      .i_pkg_entries(pkg_entries_r),
      .i_energy_high(energy_high_r),
      .i_ret_entries(ret_entries_r),
      .i_ret_promos (ret_promos_r),
      .o_rd_word    (rd_word),
      .o_hit        (hit),
      .o_writable   (writable),
      .o_is_log     (is_log),
      .o_is_leak    (is_leak)
  );

  // ===========================================================================
  // Configuration registers
  // ===========================================================================
  logic cfg_wr_en;

  assign cfg_wr_en = wr_en && !is_leak;

  pnc_regs_cfg u_cfg (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_wr_en (cfg_wr_en),
      .i_addr  (addr),
      .i_merged(merged),
      .i_wbits (wbits),
      .i_strb0 (strb_r[0]),
      .i_hw    (i_hw),
      .o_cfg   (cfg_r)
  );

  assign o_cfg = cfg_r;

  // ===========================================================================
  // Package energy snapshot and package sleep entries
  // ===========================================================================
  // A PKG_ENERGY_LO read keeps the upper half of the same value for the next
  // PKG_ENERGY_HI read. An entry is counted on the rising edge of its
  // interrupt cause.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_high_r   <= '0;
      pkg_entries_r   <= '0;
      pkg_sleep_set_r <= 1'b0;
    end else begin
      if (rd_en && (addr == A_PKG_ENERGY_L)) begin
        energy_high_r <= i_sts.pkg_energy[ENERGY_W-1:DATA_W];
      end
      pkg_sleep_set_r <= i_irq_set[IRQ_PKG_SLEEP];
      if (i_irq_set[IRQ_PKG_SLEEP] && !pkg_sleep_set_r) begin
        pkg_entries_r <= pkg_entries_r + PKG_ENTRY_W'(1);
      end
    end
  end

  // ===========================================================================
  // Retention counters
  // ===========================================================================
  for (genvar x = 0; x < N_RET; x++) begin : g_ret_count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ret_entries_r[x] <= '0;
        ret_promos_r[x]  <= '0;
      end else begin
        if (i_ret_entry[x]) begin
          ret_entries_r[x] <= ret_entries_r[x] + RET_COUNT_W'(1);
        end
        if (i_promo_start[x]) begin
          ret_promos_r[x] <= ret_promos_r[x] + RET_COUNT_W'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Event log
  // ===========================================================================
  logic                   log_pop;
  logic                   log_clear;
  logic                   log_entry_valid;
  logic [LOG_ENTRY_W-1:0] log_entry;
  logic                   log_first;
  logic                   log_dropped;
  logic                   log_timeout;
  logic                   log_lost;
  logic                   log_uncorr;
  logic [     DATA_W-1:0] log_word;

  assign log_pop   = rd_en && is_log;
  assign log_clear = wr_en && (addr == A_LOG_CTRL) && wbits[0];

  pnc_regs_log #(
      .N_SRC (N_LOG_SRC),
      .DEPTH (LOG_DEPTH),
      .TIME_W(LOG_TIME_W)
  ) u_log (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_evt_valid  (i_evt_valid),
      .i_evt_code   (i_evt_code),
      .i_evt_arg    (i_evt_arg),
      .o_evt_ack    (o_evt_ack),
      .i_time       (i_now[LOG_TIME_W-1:0]),
      .i_pop        (log_pop),
      .i_clear      (log_clear),
      .o_entry_valid(log_entry_valid),
      .o_entry      (log_entry),
      .o_count      (log_count),
      .o_drops      (log_drops),
      .o_first      (log_first),
      .o_dropped    (log_dropped),
      .o_timeout    (log_timeout),
      .o_lost       (log_lost),
      .o_uncorr     (log_uncorr)
  );

  always_comb begin
    log_word = '0;
    if (log_entry_valid) begin
      log_word[LOG_VALID_BIT]            = 1'b1;
      log_word[LOG_ARG_LSB+:EVT_ARG_W]   = log_entry[LOG_ENTRY_W-1-:EVT_ARG_W];
      log_word[LOG_CODE_LSB+:EVT_CODE_W] = log_entry[LOG_ENTRY_W-1-EVT_ARG_W-:EVT_CODE_W];
      log_word[LOG_SRC_LSB+:LOG_SRC_W]   = log_entry[LOG_TIME_W+:LOG_SRC_W];
      log_word[LOG_TIME_W-1:0]           = log_entry[LOG_TIME_W-1:0];
    end
  end

  // ===========================================================================
  // Leakage table RAM
  // ===========================================================================
  // The RAM contents are unknown at power-up, so every entry is written with
  // zero after each control reset before the first transfer is accepted.
  logic [LEAK_ADDR_W-1:0]      clear_addr_r;
  logic [N_LEAK_LANE-1:0]      leak_en;
  logic                        leak_we;
  logic [LEAK_ADDR_W-1:0]      leak_addr;
  logic [N_LEAK_LANE-1:0][7:0] leak_wdata;
  logic [N_LEAK_LANE-1:0][7:0] leak_rdata;
  logic                        leak_go;
  logic                        leak_read_r;

  assign leak_go = accept && !error && is_leak;
  assign leak_we = !clear_done_r || (leak_go && write_r);

  always_comb begin
    if (!clear_done_r) begin
      leak_addr = clear_addr_r;
    end else if (i_leak_rd_en) begin
      leak_addr = i_leak_rd_addr;
    end else begin
      leak_addr = addr[LEAK_ADDR_W+1:2];
    end
  end

  for (genvar l = 0; l < N_LEAK_LANE; l++) begin : g_leak
    assign leak_en[l] = !clear_done_r || i_leak_rd_en || (leak_go && (!write_r || strb_r[l]));
    assign leak_wdata[l] = clear_done_r ? i_pwdata[8*l+:8] : 8'h00;

    pnc_ram_sp #(
        .DEPTH(LEAK_DEPTH),
        .WIDTH(8)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (leak_en[l]),
        .i_we   (leak_we),
        .i_addr (leak_addr),
        .i_wdata(leak_wdata[l]),
        .o_rdata(leak_rdata[l])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_addr_r <= '0;
      clear_done_r <= 1'b0;
    end else if (!clear_done_r) begin
      clear_addr_r <= clear_addr_r + LEAK_ADDR_W'(1);
      clear_done_r <= clear_addr_r == '1;
    end
  end

  // An estimation read during the clearing returns 0, the value being written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leak_read_r <= 1'b0;
    end else begin
      leak_read_r <= i_leak_rd_en && clear_done_r;
    end
  end

  assign o_leak_rd_data = leak_read_r ? LEAK_W'(leak_rdata) : '0;

  // ===========================================================================
  // APB response
  // ===========================================================================
  // The response is decoded in the accept cycle, so register accesses and
  // error responses have no wait state. A RAM read answers from the RAM or
  // log output one cycle later.
  logic slow_start;
  logic slow_done;

  assign slow_start = log_read || (leak_go && !write_r);
  assign slow_done  = i_rst_n && slow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slow_r     <= 1'b0;
      slow_log_r <= 1'b0;
    end else begin
      slow_r     <= slow_start;
      slow_log_r <= log_read;
    end
  end

  always_comb begin
    if (slow_done) begin
      o_prdata = slow_log_r ? log_word : DATA_W'(leak_rdata);
    end else if (rd_en) begin
      o_prdata = rd_word;
    end else begin
      o_prdata = '0;
    end
  end

  assign pready    = (accept && !slow_start) || slow_done;
  assign o_pready  = pready;
  assign o_pslverr = accept && error;

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  logic [N_IRQ-1:0] irq_set;
  logic [N_IRQ-1:0] irq_clear;

  always_comb begin
    irq_set              = i_irq_set;
    irq_set[IRQ_LOG]     = irq_set[IRQ_LOG] | log_first;
    irq_set[IRQ_LOG_OVF] = irq_set[IRQ_LOG_OVF] | log_dropped;
    irq_set[IRQ_TIMEOUT] = irq_set[IRQ_TIMEOUT] | log_timeout;
    irq_set[IRQ_STALE]   = irq_set[IRQ_STALE] | log_lost;
    irq_set[IRQ_UNCORR]  = irq_set[IRQ_UNCORR] | log_uncorr;
  end

  assign irq_clear      = (wr_en && (addr == A_IRQ_STATUS)) ? wbits[N_IRQ-1:0] : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r        <= (irq_status_r & irq_enable_r) != '0;
      if (wr_en && (addr == A_IRQ_ENABLE)) begin
        irq_enable_r <= merged[N_IRQ-1:0];
      end
    end
  end

  assign o_irq = irq_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  a_pready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);

  a_pready_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  a_pslverr_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  a_pready_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done && !$past(
      i_init_done
  ) |-> !o_pready);

  a_pready_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_done_r |-> !o_pready);

  a_log_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_read |-> !o_pready ##1 o_pready);

  a_leak_read_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    leak_go && !write_r |-> !o_pready ##1 o_pready);

  a_leak_write_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leak_go && write_r |-> o_pready);

  a_leak_priority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_leak_rd_en |-> !leak_go);

  a_leak_est_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_leak_rd_en && clear_done_r |-> !leak_we && leak_en == '1 && leak_addr == i_leak_rd_addr);

  a_leak_deferred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_r && is_leak && i_leak_rd_en |-> !accept);

  a_hold_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_hold |-> !accept);

  a_hold_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_hold && !slow_r |-> !o_pready);

  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == $past(
      (irq_status_r & irq_enable_r) != '0
  ));

  a_retry_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg.retry != '0 |=> o_cfg.retry == '0
    || $past(
      wr_en && addr == A_DOM_RETRY
  ));
`endif
`endif

endmodule
