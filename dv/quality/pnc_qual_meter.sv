// =============================================================================
// pnc_qual_meter.sv : state residency and overhead counts per domain
// =============================================================================

module pnc_qual_meter
  import pnc_pkg::*;
#(
    parameter int N_METER = N_CORE + N_CLUSTER
) (
    input logic i_clk,
    input logic i_en,

    // Domain outputs of the block
    input logic [N_METER-1:0][N_SEG-1:0] i_seg_en,
    input logic [N_METER-1:0]            i_clk_en,
    input logic [N_METER-1:0]            i_ret_req,
    input logic [N_METER-1:0]            i_line_flushed
);

  // ===========================================================================
  // Counters
  // ===========================================================================
  // A domain is unpowered when every used segment enable is low, retained
  // while unpowered with its retention request high and off otherwise. A
  // powered domain runs or is clock gated by its clock enable. A switch-off
  // is counted on the edge at which the last enable falls, as an R entry
  // when the retention request is high then.
  longint cyc_run  [N_METER];
  longint cyc_cg   [N_METER];
  longint cyc_off  [N_METER];
  longint cyc_ret  [N_METER];
  longint n_off    [N_METER];
  longint n_ret    [N_METER];
  longint n_lines  [N_METER];
  logic   powered_q[N_METER];

  function automatic logic [N_SEG-1:0] used_segs(input int d);
    return N_SEG'((1 << dom_segs(d)) - 1);
  endfunction

  initial begin
    for (int d = 0; d < N_METER; d++) begin
      cyc_run[d]   = 0;
      cyc_cg[d]    = 0;
      cyc_off[d]   = 0;
      cyc_ret[d]   = 0;
      n_off[d]     = 0;
      n_ret[d]     = 0;
      n_lines[d]   = 0;
      powered_q[d] = 1'b0;
    end
  end

  always @(posedge i_clk) begin
    logic powered;
    for (int d = 0; d < N_METER; d++) begin
      powered = (i_seg_en[d] & used_segs(d)) != '0;
      if (i_en) begin
        if (!powered && i_ret_req[d]) cyc_ret[d]++;
        else if (!powered) cyc_off[d]++;
        else if (i_clk_en[d]) cyc_run[d]++;
        else cyc_cg[d]++;
        if (powered_q[d] && !powered && i_ret_req[d]) n_ret[d]++;
        else if (powered_q[d] && !powered) n_off[d]++;
        if (i_line_flushed[d]) n_lines[d]++;
      end
      powered_q[d] = powered;
    end
  end

endmodule
