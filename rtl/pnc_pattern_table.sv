// =============================================================================
// pnc_pattern_table.sv : per-cluster history-pattern tables and training
// =============================================================================

module pnc_pattern_table
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Idle event stream
    input logic              i_evt_valid,
    input logic [ CTX_W-1:0] i_evt_ctx,
    input logic              i_evt_entry,
    input logic [ BIN_W-1:0] i_evt_bin,
    input logic [HIST_W-1:0] i_evt_hist,

    // Entry read, one cycle after the entry
    output logic [ BIN_W-1:0] o_bin,
    output logic [CONF_W-1:0] o_conf,

    output logic o_init_done
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int DEPTH = 1 << HIST_W;
  localparam int ENTRY_W = BIN_W + CONF_W;

  localparam logic [CONF_W-1:0] CONF_MAX = '1;

  typedef struct packed {
    logic [BIN_W-1:0]  bin;
    logic [CONF_W-1:0] conf;
  } entry_t;

  function automatic logic [1:0] cluster_of(input logic [CTX_W-1:0] ctx);
    return ctx[CTX_W-1] ? ctx[1:0] : ctx[3:2];
  endfunction

  // Confidence counter with bin replacement at zero
  function automatic entry_t train(input entry_t rec, input logic [BIN_W-1:0] actual);
    entry_t upd;
    upd = rec;
    if (actual == rec.bin) begin
      if (rec.conf != CONF_MAX) upd.conf = rec.conf + 1'b1;
    end else if (rec.conf != '0) begin
      upd.conf = rec.conf - 1'b1;
    end else begin
      upd.bin = actual;
    end
    return upd;
  endfunction

  // ===========================================================================
  // Clearing after reset
  // ===========================================================================
  logic              clear_r;
  logic [HIST_W-1:0] clear_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r      <= 1'b1;
      clear_addr_r <= '0;
    end else if (clear_r) begin
      clear_addr_r <= clear_addr_r + 1'b1;
      if (clear_addr_r == HIST_W'(DEPTH - 1)) begin
        clear_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !clear_r;

  // ===========================================================================
  // Records of the entries read
  // ===========================================================================
  entry_t             rec_r        [    N_CTX];
  logic   [N_CTX-1:0] rec_valid_r;

  // Entry of the previous cycle, whose read data is on the RAM outputs now
  logic               rd_entry_r;
  logic               rd_done_r;
  logic   [CTX_W-1:0] rd_ctx_r;
  logic   [      1:0] rd_cluster_r;
  entry_t             ram_rdata    [N_CLUSTER];
  entry_t             rd_value;

  assign rd_value = rd_done_r ? ram_rdata[rd_cluster_r] : '0;
  assign o_bin    = rd_value.bin;
  assign o_conf   = rd_value.conf;

  // An exit right behind its own entry takes the record from the RAM output
  logic   evt_exit;
  logic   forward;
  entry_t rec_sel;
  logic   rec_valid_sel;
  logic   do_train;
  entry_t trained;

  assign evt_exit      = i_evt_valid && !i_evt_entry;
  assign forward       = rd_entry_r && rd_ctx_r == i_evt_ctx;
  assign rec_sel       = forward ? rd_value : rec_r[i_evt_ctx];
  assign rec_valid_sel = forward ? rd_done_r : rec_valid_r[i_evt_ctx];
  assign do_train      = evt_exit && rec_valid_sel && !clear_r;
  assign trained       = train(rec_sel, i_evt_bin);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_entry_r   <= 1'b0;
      rd_done_r    <= 1'b0;
      rd_ctx_r     <= '0;
      rd_cluster_r <= '0;
    end else begin
      rd_entry_r   <= i_evt_valid && i_evt_entry;
      rd_done_r    <= i_evt_valid && i_evt_entry && !clear_r;
      rd_ctx_r     <= i_evt_ctx;
      rd_cluster_r <= cluster_of(i_evt_ctx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= '0;
      for (int c = 0; c < N_CTX; c++) begin
        rec_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < N_CTX; c++) begin
        if (evt_exit && i_evt_ctx == CTX_W'(c)) begin
          rec_valid_r[c] <= 1'b0;
        end else if (rd_entry_r && rd_ctx_r == CTX_W'(c)) begin
          rec_r[c]       <= rd_value;
          rec_valid_r[c] <= rd_done_r;
        end
      end
    end
  end

  // ===========================================================================
  // Table RAMs
  // ===========================================================================
  logic   [N_CLUSTER-1:0] ram_en;
  logic                   ram_we;
  logic   [   HIST_W-1:0] ram_addr;
  entry_t                 ram_wdata;

  always_comb begin
    ram_en = '0;
    if (clear_r) begin
      ram_en = '1;
    end else if (i_evt_valid && (i_evt_entry || do_train)) begin
      ram_en[cluster_of(i_evt_ctx)] = 1'b1;
    end
  end

  assign ram_we    = clear_r || do_train;
  assign ram_addr  = clear_r ? clear_addr_r : i_evt_hist;
  assign ram_wdata = clear_r ? '0 : trained;

  for (genvar k = 0; k < N_CLUSTER; k++) begin : g_ram
    pnc_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[k]),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata),
        .o_rdata(ram_rdata[k])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  // Outside clearing, one event touches one table at most
  a_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_r |-> $onehot0(ram_en));

  a_no_event_access_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_r |-> !do_train && !rd_done_r);

  a_ctx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_evt_valid |-> i_evt_ctx < CTX_W'(N_CTX));
`endif
`endif

endmodule
