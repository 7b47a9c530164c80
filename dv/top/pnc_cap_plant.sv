// =============================================================================
// pnc_cap_plant.sv : activity that follows each PLL's frequency
// =============================================================================

// While enabled, every clocked domain raises activity at a rate proportional
// to its PLL's current frequency word, so estimated power follows the
// ceilings. A PLL that is not locked stops its domains' activity, which is
// the dip of a relock. In direct mode the activity pins take the test's
// pattern as it is in each cycle. Otherwise the plant passes the core rates
// and the activity of the bench through unchanged. Tests set the controls
// below through the hierarchy.
module pnc_cap_plant
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_por_n,

    // Observed pins and models
    input logic [N_PLL-1:0][FREQ_W-1:0] i_pll_freq,
    input logic [N_PLL-1:0]             i_pll_lock,
    input logic [N_DOM-1:0]             i_dom_clk_en,

    // Bench settings passed through while disabled
    input logic [             7:0] i_core_rate      [N_CORE],
    input logic [N_CORE-1:0][N_CLASS-1:0] i_core_activity,
    input logic [ N_DOM-1:0][N_CLASS-1:0] i_uncore_activity,

    // To the core models and the activity pins
    output logic [           7:0] o_core_rate   [N_CORE],
    output logic [N_DOM-1:0][N_CLASS-1:0] o_dom_activity
);

  // ===========================================================================
  // Controls
  // ===========================================================================
  logic                          enable;
  logic                          direct;
  logic [N_DOM-1:0][N_CLASS-1:0] direct_activity;
  logic [      FREQ_W-1:0]       full_word;
  logic [             7:0]       full_rate        [N_DOM];

  initial begin
    enable          = 1'b0;
    direct          = 1'b0;
    direct_activity = '0;
    full_word = FREQ_W'(12'h400);
    for (int d = 0; d < N_DOM; d++) full_rate[d] = 8'd0;
  end

  // ===========================================================================
  // Rate of each domain
  // ===========================================================================
  function automatic logic [7:0] scaled_rate(input int d);
    int p;
    int r;
    p = dom_pll(d);
    if (p >= N_PLL || full_word == 0) return full_rate[d];
    if (i_pll_lock[p] !== 1'b1) return 8'd0;
    r = (int'(full_rate[d]) * int'(i_pll_freq[p])) / int'(full_word);
    return (r > 255) ? 8'd255 : 8'(r);
  endfunction

  // Registered, so that writes to the controls above are seen in every
  // simulator
  logic [7:0] core_rate_r[N_CORE];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CORE; c++) core_rate_r[c] <= scaled_rate(c);
  end

  always_comb begin
    for (int c = 0; c < N_CORE; c++) o_core_rate[c] = enable ? core_rate_r[c] : i_core_rate[c];
  end

  // ===========================================================================
  // Uncore activity
  // ===========================================================================
  logic [31:0] lfsr_r;
  logic [31:0] lfsr_nxt;

  always_comb begin
    lfsr_nxt = lfsr_r ^ (lfsr_r << 13);
    lfsr_nxt = lfsr_nxt ^ (lfsr_nxt >> 17);
    lfsr_nxt = lfsr_nxt ^ (lfsr_nxt << 5);
  end

  logic [N_DOM-1:0][N_CLASS-1:0] plant_activity;
  logic [N_DOM*N_CLASS-1:0]      activity_nxt;

  // One byte of the generator per class, rotated by domain
  always_comb begin
    activity_nxt = '0;
    for (int d = N_CORE; d < N_DOM; d++) begin
      for (int k = 0; k < N_CLASS; k++) begin
        activity_nxt[d*N_CLASS+k] = enable && i_dom_clk_en[d] &&
            (8'(lfsr_r >> ((8 * k + 3 * d) % 25)) < scaled_rate(d));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      lfsr_r         <= 32'h2545_F491;
      plant_activity <= '0;
    end else begin
      lfsr_r         <= lfsr_nxt;
      plant_activity <= activity_nxt;
    end
  end

  always_comb begin
    o_dom_activity = enable ? plant_activity : i_uncore_activity;
    for (int c = 0; c < N_CORE; c++) o_dom_activity[c] = i_core_activity[c];
    if (direct) o_dom_activity = direct_activity;
  end

endmodule
