// =============================================================================
// pnc_rf_1r1w.sv : one-read one-write register file wrapper
// =============================================================================

module pnc_rf_1r1w #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 16,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata
);

  // Behavioural model. Read data appears the cycle after a read and holds
  // until the next one. A read and a write of one address in the same cycle
  // return the old data, so users that need the new value bypass it.
  logic [WIDTH-1:0] mem [DEPTH];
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

endmodule
