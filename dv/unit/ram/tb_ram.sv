// =============================================================================
// tb_ram.sv : RAM wrappers mapped onto macro models
// =============================================================================

module tb_ram;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  int   passed = 0;
  int   failed = 0;

  always #1 clk = ~clk;

  // ===========================================================================
  // One-read one-write files: packed 640x16 and small 32x32
  // ===========================================================================
  logic        rf_re;
  logic        rf_we;
  logic [ 9:0] rf_raddr;
  logic [ 9:0] rf_waddr;
  logic [15:0] rf_wdata;
  logic [15:0] rf_rdata;
  logic [15:0] rf_model  [640];
  logic [15:0] rf_expect;
  logic        rf_check;

  pnc_rf_1r1w #(
      .DEPTH(640),
      .WIDTH(16)
  ) u_rf_deep (
      .i_clk  (clk),
      .i_re   (rf_re),
      .i_raddr(rf_raddr),
      .o_rdata(rf_rdata),
      .i_we   (rf_we),
      .i_waddr(rf_waddr),
      .i_wdata(rf_wdata)
  );

  logic        sm_re;
  logic        sm_we;
  logic [ 4:0] sm_raddr;
  logic [ 4:0] sm_waddr;
  logic [31:0] sm_wdata;
  logic [31:0] sm_rdata;
  logic [31:0] sm_model  [32];
  logic [31:0] sm_expect;
  logic        sm_check;

  pnc_rf_1r1w #(
      .DEPTH(32),
      .WIDTH(32)
  ) u_rf_small (
      .i_clk  (clk),
      .i_re   (sm_re),
      .i_raddr(sm_raddr),
      .o_rdata(sm_rdata),
      .i_we   (sm_we),
      .i_waddr(sm_waddr),
      .i_wdata(sm_wdata)
  );

  // ===========================================================================
  // Single-port RAMs: 512x5 and 256x16
  // ===========================================================================
  logic       pa_en;
  logic       pa_we;
  logic [8:0] pa_addr;
  logic [4:0] pa_wdata;
  logic [4:0] pa_rdata;
  logic [4:0] pa_model  [512];
  logic [4:0] pa_expect;
  logic       pa_check;

  pnc_ram_sp #(
      .DEPTH(512),
      .WIDTH(5)
  ) u_sp_table (
      .i_clk  (clk),
      .i_en   (pa_en),
      .i_we   (pa_we),
      .i_addr (pa_addr),
      .i_wdata(pa_wdata),
      .o_rdata(pa_rdata)
  );

  logic        lk_en;
  logic        lk_we;
  logic [ 7:0] lk_addr;
  logic [15:0] lk_wdata;
  logic [15:0] lk_rdata;
  logic [15:0] lk_model  [256];
  logic [15:0] lk_expect;
  logic        lk_check;

  pnc_ram_sp #(
      .DEPTH(256),
      .WIDTH(16)
  ) u_sp_leak (
      .i_clk  (clk),
      .i_en   (lk_en),
      .i_we   (lk_we),
      .i_addr (lk_addr),
      .i_wdata(lk_wdata),
      .o_rdata(lk_rdata)
  );

  // ===========================================================================
  // Compare
  // ===========================================================================
  task automatic check(input string name, input logic [31:0] seen, input logic [31:0] expected,
                       input int cycle);
    if (seen === expected) begin
      passed++;
    end else begin
      failed++;
      if (failed < 10) begin
        $display("FAIL %s cycle %0d: expected %h, seen %h", name, cycle, expected, seen);
      end
    end
  endtask

  // ===========================================================================
  // Random traffic: fill first, then mixed reads and writes
  // ===========================================================================
  initial begin
    int seed;
    seed     = 7;
    rf_re    = 0;
    rf_we    = 0;
    sm_re    = 0;
    sm_we    = 0;
    pa_en    = 0;
    pa_we    = 0;
    lk_en    = 0;
    lk_we    = 0;
    rf_check = 0;
    sm_check = 0;
    pa_check = 0;
    lk_check = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic fill;
      fill = cycle < 640;
      @(negedge clk);

      // Results of the previous cycle's reads
      if (rf_check) check("rf 640x16", 32'(rf_rdata), 32'(rf_expect), cycle);
      if (sm_check) check("rf 32x32", sm_rdata, sm_expect, cycle);
      if (pa_check) check("sp 512x5", 32'(pa_rdata), 32'(pa_expect), cycle);
      if (lk_check) check("sp 256x16", 32'(lk_rdata), 32'(lk_expect), cycle);

      rf_we    = fill || ($random(seed) & 1);
      rf_re    = !fill && ($random(seed) & 1);
      rf_waddr = fill ? 10'(cycle) : 10'($unsigned($random(seed)) % 640);
      rf_raddr = 10'($unsigned($random(seed)) % 640);
      rf_wdata = 16'($random(seed));
      rf_check = rf_re;
      rf_expect = rf_model[rf_raddr];
      if (rf_we) rf_model[rf_waddr] = rf_wdata;

      sm_we    = fill || ($random(seed) & 1);
      sm_re    = !fill && ($random(seed) & 1);
      sm_waddr = 5'(cycle);
      if (!fill) sm_waddr = 5'($random(seed));
      sm_raddr  = 5'($random(seed));
      sm_wdata  = $random(seed);
      sm_check  = sm_re;
      sm_expect = sm_model[sm_raddr];
      if (sm_we) sm_model[sm_waddr] = sm_wdata;

      pa_en    = fill || ($random(seed) & 1);
      pa_we    = fill || ($random(seed) & 1);
      pa_addr  = fill ? 9'(cycle) : 9'($random(seed));
      pa_wdata = 5'($random(seed));
      pa_check = pa_en && !pa_we;
      pa_expect = pa_model[pa_addr];
      if (pa_en && pa_we) pa_model[pa_addr] = pa_wdata;

      lk_en    = fill || ($random(seed) & 1);
      lk_we    = fill || ($random(seed) & 1);
      lk_addr  = fill ? 8'(cycle) : 8'($random(seed));
      lk_wdata = 16'($random(seed));
      lk_check = lk_en && !lk_we;
      lk_expect = lk_model[lk_addr];
      if (lk_en && lk_we) lk_model[lk_addr] = lk_wdata;
    end

    $display("RESULT tb_ram: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
