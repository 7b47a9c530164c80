// =============================================================================
// tb_gls_reset.sv : netlist leaves reset with known control outputs
// =============================================================================

// Every flop and RAM word of the netlist starts at X, as Icarus leaves them.
// The inputs are held quiet and known, and from CHECK_FROM control cycles
// into the reset until CHECK_CYCLES after its release every control output
// below must be 0 or 1 at each rising edge of the control clock. APB read
// data is left out because it only has to be valid with o_pready on a read.
module tb_gls_reset;
  import pnc_pkg::*;

  localparam int CLK_HALF = 1042;
  localparam int REF_HALF = 20833;
  localparam int RESET_CYCLES = 64;
  localparam int CHECK_FROM = 32;
  localparam int CHECK_CYCLES = 2000;

  // ===========================================================================
  // Clocks and pins
  // ===========================================================================
  logic i_clk = 1'b0;
  logic i_ref_clk = 1'b0;
  logic i_rst_n;
  logic i_ref_rst_n;

  always #(CLK_HALF) i_clk = ~i_clk;
  always #(REF_HALF) i_ref_clk = ~i_ref_clk;

  logic [APB_DATA_W-1:0]              o_prdata;
  logic                               o_pready;
  logic                               o_pslverr;
  logic                               o_irq;
  logic [    N_CORE-1:0]              o_core_quiesce_req;
  logic [ N_CLUSTER-1:0]              o_l2_flush_req;
  logic [ N_CLUSTER-1:0]              o_l2_flush_abort;
  logic [     N_DOM-1:0]              o_dom_clk_en;
  logic [     N_DOM-1:0]              o_dom_iso;
  logic [     N_DOM-1:0]              o_dom_rst_n;
  logic [     N_DOM-1:0]              o_dom_save_req;
  logic [     N_DOM-1:0]              o_dom_restore_req;
  logic [     N_DOM-1:0][  N_SEG-1:0] o_dom_seg_en;
  logic [    N_RAIL-1:0][  VID_W-1:0] o_rail_vid;
  logic [    N_RAIL-1:0]              o_rail_req;
  logic [     N_PLL-1:0][ FREQ_W-1:0] o_pll_freq;
  logic [     N_PLL-1:0]              o_pll_update;
  logic [     N_PLL-1:0]              o_pll_en;
  logic                               o_thermal_trip;
  logic [ N_CLUSTER-1:0]              o_cluster_throttle;
  logic                               o_clk_req;

  // ===========================================================================
  // Netlist
  // ===========================================================================
  pnc_top u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ref_clk         (i_ref_clk),
      .i_ref_rst_n       (i_ref_rst_n),
      .i_psel            (1'b0),
      .i_penable         (1'b0),
      .i_pwrite          (1'b0),
      .i_paddr           ('0),
      .i_pwdata          ('0),
      .i_pstrb           ('0),
      .i_pprot           ('0),
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .o_irq             (o_irq),
      .i_core_idle       ('0),
      .o_core_quiesce_req(o_core_quiesce_req),
      .i_core_quiesce_ack('0),
      .i_dom_activity    ('0),
      .i_l2_dirty_gray   ('0),
      .o_l2_flush_req    (o_l2_flush_req),
      .o_l2_flush_abort  (o_l2_flush_abort),
      .i_l2_flush_done   ('0),
      .o_dom_clk_en      (o_dom_clk_en),
      .o_dom_iso         (o_dom_iso),
      .o_dom_rst_n       (o_dom_rst_n),
      .o_dom_save_req    (o_dom_save_req),
      .i_dom_save_ack    ('0),
      .o_dom_restore_req (o_dom_restore_req),
      .i_dom_restore_ack ('0),
      .o_dom_seg_en      (o_dom_seg_en),
      .i_dom_seg_ack     ('0),
      .o_rail_vid        (o_rail_vid),
      .o_rail_req        (o_rail_req),
      .i_rail_ack        ('0),
      .o_pll_freq        (o_pll_freq),
      .o_pll_update      (o_pll_update),
      .o_pll_en          (o_pll_en),
      .i_pll_lock        ('0),
      .i_sensor_temp     ('0),
      .i_sensor_valid    ('0),
      .i_core_irq        ('0),
      .i_dev_wake        ('0),
      .i_ext_wake        (1'b0),
      .o_thermal_trip    (o_thermal_trip),
      .o_cluster_throttle(o_cluster_throttle),
      .o_clk_req         (o_clk_req),
      .i_clk_ready       (1'b1)
  );

  // ===========================================================================
  // Checked outputs
  // ===========================================================================
  int n_checks;
  int n_fail;

  // A narrower output is zero-extended, so only its own bits can be X or Z
  task automatic known(input string name, input logic [255:0] value);
    n_checks++;
    if ($isunknown(value)) begin
      n_fail++;
      if (n_fail <= 20) $display("%0t FAIL %s has X or Z bits: %h", $time, name, value);
    end
  endtask

  task automatic check_outputs();
    known("o_dom_clk_en", 256'(o_dom_clk_en));
    known("o_dom_iso", 256'(o_dom_iso));
    known("o_dom_rst_n", 256'(o_dom_rst_n));
    known("o_dom_seg_en", 256'(o_dom_seg_en));
    known("o_dom_save_req", 256'(o_dom_save_req));
    known("o_dom_restore_req", 256'(o_dom_restore_req));
    known("o_core_quiesce_req", 256'(o_core_quiesce_req));
    known("o_l2_flush_req", 256'(o_l2_flush_req));
    known("o_l2_flush_abort", 256'(o_l2_flush_abort));
    known("o_rail_req", 256'(o_rail_req));
    known("o_rail_vid", 256'(o_rail_vid));
    known("o_pll_en", 256'(o_pll_en));
    known("o_pll_update", 256'(o_pll_update));
    known("o_pll_freq", 256'(o_pll_freq));
    known("o_irq", 256'(o_irq));
    known("o_pready", 256'(o_pready));
    known("o_pslverr", 256'(o_pslverr));
    known("o_thermal_trip", 256'(o_thermal_trip));
    known("o_cluster_throttle", 256'(o_cluster_throttle));
    known("o_clk_req", 256'(o_clk_req));
  endtask

  // ===========================================================================
  // Reset and checks
  // ===========================================================================
  initial begin
    n_checks    = 0;
    n_fail      = 0;
    i_rst_n     = 1'b0;
    i_ref_rst_n = 1'b0;

    repeat (4) @(posedge i_ref_clk);
    #(REF_HALF / 2);
    i_ref_rst_n = 1'b1;
    repeat (CHECK_FROM) @(posedge i_clk);
    repeat (RESET_CYCLES - CHECK_FROM) begin
      @(posedge i_clk);
      #1;
      check_outputs();
    end

    #(CLK_HALF / 2);
    i_rst_n = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(posedge i_clk);
      #1;
      check_outputs();
    end

    $display("RESULT gls_reset: %0d passed, %0d failed", n_checks - n_fail, n_fail);
    $finish;
  end

endmodule
