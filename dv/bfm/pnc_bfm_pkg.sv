// =============================================================================
// pnc_bfm_pkg.sv : random draws shared by the port models
// =============================================================================

package pnc_bfm_pkg;

  // ===========================================================================
  // L2 flush done modes
  // ===========================================================================
  typedef enum logic [1:0] {
    DONE_NORMAL     = 2'd0,
    DONE_HOLD_AFTER = 2'd1,
    DONE_HOLD_NOW   = 2'd2,
    DONE_EARLY      = 2'd3
  } done_mode_e;

  // Each model keeps its own xorshift state, seeded from +SEED and its
  // instance, so its draws do not depend on the order in which processes run
  // and are the same in both simulators.
  function automatic logic [31:0] rng_seed(input logic [31:0] seed, input int kind, input int id);
    logic [31:0] s;
    s = seed ^ (32'h9E37_79B9 * 32'(kind + 1)) ^ (32'h85EB_CA6B * 32'(id + 1));
    return (s == '0) ? 32'h1 : s;
  endfunction

  function automatic logic [31:0] rng_next(input logic [31:0] s);
    logic [31:0] x;
    x = s ^ (s << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  // Uniform draw in lo..hi, hi below lo gives lo
  function automatic logic [15:0] rng_pick(input logic [31:0] s, input int lo, input int hi);
    if (hi <= lo) return 16'(lo);
    return 16'(lo + int'(s[31:8] % 24'(hi - lo + 1)));
  endfunction

endpackage
