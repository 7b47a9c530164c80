// =============================================================================
// pnc_rf_1r1w.sv : one-read one-write register file wrapper
// =============================================================================

module pnc_rf_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 16,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  // Read data appears the cycle after a read and holds until the next one.
  // A read and a write of one address in the same cycle return the old data,
  // so users that need the new value bypass it.

  // ===========================================================================
  // Macro selection
  // ===========================================================================
  // Deep files are packed several words to a 64-bit macro row and written
  // through the macro's bit mask.
  localparam int LANES = WIDTH > 32 ? 1 : WIDTH > 16 ? 2 : WIDTH > 8 ? 4 : 8;
  localparam int LANE_W = LANES > 1 ? $clog2(LANES) : 1;
  localparam int ROWS = (DEPTH + LANES - 1) / LANES;
  localparam int BANKS = (ROWS + 127) / 128;
  localparam int BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;

`ifdef PNC_MACROS
  localparam bit USE_32X46 = DEPTH <= 32 && DEPTH > 8 && WIDTH <= 46;
  localparam bit USE_128X64 = !USE_32X46 && DEPTH * WIDTH > 2048 && WIDTH <= 64;
`else
  localparam bit USE_32X46 = 1'b0;
  localparam bit USE_128X64 = 1'b0;
`endif

  if (USE_32X46) begin : g_32x46
    logic [45:0] wdata;
    logic [45:0] rdata;

    assign wdata = 46'(i_wdata);

    fakeregfile_32x46 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_re),
        .raddr_in (5'(i_raddr)),
        .rdata_out(rdata),
        .wclk     (i_clk),
        .wen_in   (i_we),
        .waddr_in (5'(i_waddr)),
        .wdata_in (wdata),
        .wmask_in ('1)
    );

    assign o_rdata = rdata[WIDTH-1:0];

  end else if (USE_128X64) begin : g_128x64
    localparam int ROW_W = $clog2(ROWS > 1 ? ROWS : 2);

    logic [ ROW_W-1:0]       read_row;
    logic [ ROW_W-1:0]       write_row;
    logic [LANE_W-1:0]       read_lane;
    logic [LANE_W-1:0]       write_lane;
    logic [LANE_W-1:0]       read_lane_r;
    logic [BANK_W-1:0]       read_bank_r;
    logic [      63:0]       wdata;
    logic [      63:0]       wmask;
    logic [ BANKS-1:0][63:0] rdata;
    logic [      63:0]       row_data;

    // Address split
    if (LANES > 1) begin : g_lanes
      assign read_row   = ROW_W'(i_raddr >> LANE_W);
      assign write_row  = ROW_W'(i_waddr >> LANE_W);
      assign read_lane  = i_raddr[LANE_W-1:0];
      assign write_lane = i_waddr[LANE_W-1:0];
    end else begin : g_no_lanes
      assign read_row   = ROW_W'(i_raddr);
      assign write_row  = ROW_W'(i_waddr);
      assign read_lane  = '0;
      assign write_lane = '0;
    end

    always_comb begin
      wdata = '0;
      wmask = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        wdata[lane*(64/LANES)+:WIDTH] = i_wdata;
        if (LANE_W'(lane) == write_lane) begin
          wmask[lane*(64/LANES)+:WIDTH] = '1;
        end
      end
    end

    // Banks of 128 rows
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic read_hit;
      logic write_hit;

      if (BANKS > 1) begin : g_sel
        assign read_hit  = (read_row >> 7) == ROW_W'(bank);
        assign write_hit = (write_row >> 7) == ROW_W'(bank);
      end else begin : g_one
        assign read_hit  = 1'b1;
        assign write_hit = 1'b1;
      end

      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_re && read_hit),
          .raddr_in (7'(read_row)),
          .rdata_out(rdata[bank]),
          .wclk     (i_clk),
          .wen_in   (i_we && write_hit),
          .waddr_in (7'(write_row)),
          .wdata_in (wdata),
          .wmask_in (wmask)
      );
    end

    // Read select follows the registered address
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_lane_r <= read_lane;
        read_bank_r <= BANK_W'(read_row >> 7);
      end
    end

    assign row_data = rdata[read_bank_r];
    assign o_rdata  = row_data[read_lane_r*(64/LANES)+:WIDTH];

  end else begin : g_flops
    logic [WIDTH-1:0] mem     [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
