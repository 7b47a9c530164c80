// =============================================================================
// pnc_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module pnc_ram_sp #(
    parameter  int DEPTH  = 512,
    parameter  int WIDTH  = 8,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Read data appears the cycle after an enabled read and holds until the
  // next one. A write leaves the read data unchanged. Contents are unknown
  // after power-up, so every user clears what it reads.

  // ===========================================================================
  // Macro selection
  // ===========================================================================
`ifdef PNC_MACROS
  localparam bit USE_512X8 = DEPTH <= 512 && DEPTH > 256 && WIDTH <= 8;
  localparam bit USE_256X32 = DEPTH <= 256 && DEPTH > 64 && WIDTH <= 32 && !USE_512X8;
`else
  localparam bit USE_512X8 = 1'b0;
  localparam bit USE_256X32 = 1'b0;
`endif

  if (USE_512X8) begin : g_512x8
    logic [7:0] wdata;
    logic [7:0] rdata;

    assign wdata = 8'(i_wdata);

    fakeram_512x8 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(9'(i_addr)),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

    assign o_rdata = rdata[WIDTH-1:0];

  end else if (USE_256X32) begin : g_256x32
    logic [31:0] wdata;
    logic [31:0] rdata;

    assign wdata = 32'(i_wdata);

    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(8'(i_addr)),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

    assign o_rdata = rdata[WIDTH-1:0];

  end else begin : g_flops
    logic [WIDTH-1:0] mem     [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
