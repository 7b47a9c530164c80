// =============================================================================
// tb_flush_if.sv : directed tests of the L2 flush interface
// =============================================================================
`timescale 1ns / 1ps

module tb_flush_if;
  import pnc_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                 clk;
  logic                 rst_n;
  logic [TIMEOUT_W-1:0] to_flush;
  logic [  DIRTY_W-1:0] dirty_gray;
  logic [  DIRTY_W-1:0] dirty;
  logic                 go;
  logic                 pause;
  logic                 busy;
  logic                 done;
  logic                 error;
  logic                 flush_req;
  logic                 flush_abort;
  logic                 flush_done;

  pnc_flush_if u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_to_flush       (to_flush),
      .i_dirty_gray_s   (dirty_gray),
      .o_dirty          (dirty),
      .i_go             (go),
      .i_pause          (pause),
      .o_busy           (busy),
      .o_done           (done),
      .o_error          (error),
      .o_l2_flush_req   (flush_req),
      .o_l2_flush_abort (flush_abort),
      .i_l2_flush_done_s(flush_done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Inputs change at the falling edge, so cycle c is the period in which the
  // cycle counter holds c.
  int cycle;
  always @(posedge clk) cycle <= cycle + 1;

  int n_pass;
  int n_fail;

  task automatic check(input string what, input longint exp, input longint seen);
    if (exp == seen) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("FAIL %s: expected %0d seen %0d (cycle %0d)", what, exp, seen, cycle);
    end
  endtask

  // ===========================================================================
  // L2 model
  // ===========================================================================
  // Binary count, presented Gray coded as it would leave the synchronizers
  int unsigned l2_count;
  int          l2_rate;  // cycles per flushed line, 0 = no progress
  int          l2_done_delay;  // cycles from empty to done
  int          l2_abort_delay;  // cycles from abort to done, -1 = never
  int          l2_drop_delay;  // cycles from request low to done low, -1 = never
  int          l2_timer;
  logic        l2_done;

  function automatic logic [DIRTY_W-1:0] gray_of(input int unsigned bin);
    logic [DIRTY_W-1:0] b;
    b = DIRTY_W'(bin);
    return b ^ (b >> 1);
  endfunction

  assign dirty_gray = gray_of(l2_count);
  assign flush_done = l2_done;

  always @(negedge clk) begin
    if (flush_req && !l2_done) begin
      l2_timer++;
      if (flush_abort) begin
        if (l2_abort_delay >= 0 && l2_timer >= l2_abort_delay) begin
          l2_done <= 1'b1;
          l2_timer = 0;
        end
      end else if (l2_count == 0) begin
        if (l2_rate > 0 && l2_timer >= l2_done_delay) begin
          l2_done <= 1'b1;
          l2_timer = 0;
        end
      end else if (l2_rate > 0 && l2_timer >= l2_rate) begin
        l2_count <= l2_count - 1;
        l2_timer = 0;
      end
    end else if (!flush_req && l2_done) begin
      l2_timer++;
      if (l2_drop_delay >= 0 && l2_timer >= l2_drop_delay) begin
        l2_done <= 1'b0;
        l2_timer = 0;
      end
    end else begin
      l2_timer = 0;
    end
  end

  // ===========================================================================
  // Event monitor
  // ===========================================================================
  // The monitor samples at the rising edge, before the DUT's registers move,
  // so it sees the values of the cycle that ends there.
  int req_rise;
  int req_fall;
  int abort_rise;
  int abort_fall;
  int done_seen;
  int done_count;
  int error_count;
  int error_at[8];
  int done_at;
  int busy_fall;
  int req_rises;
  logic req_q;
  logic abort_q;
  logic busy_q;
  int dirty_at_done;

  // Handshake reference: IDLE, request out (FLUSH or ABORT) or DRAIN, as
  // the handshake table of the specification steps them
  localparam int REF_IDLE = 0;
  localparam int REF_REQ = 1;
  localparam int REF_DRAIN = 2;
  int   ref_state;
  logic ref_go_q;
  logic ref_stale_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_state   = REF_IDLE;
      ref_go_q    = 1'b0;
      ref_stale_q = 1'b0;
    end else begin
      check("request follows the handshake reference", int'(ref_state == REF_REQ), int'(flush_req));
      check("busy is request, or done outside IDLE", int'(flush_req || (flush_done
                                                                          && ref_state != REF_IDLE)),
            int'(busy));
      if (ref_state == REF_IDLE) begin
        check("error in IDLE only after done high at the request", int'(ref_stale_q), int'(error));
      end
      ref_stale_q = (ref_state == REF_IDLE) && go && !ref_go_q && flush_done;
      ref_go_q    = go;
      case (ref_state)
        REF_IDLE:  if (go && !flush_done && !error) ref_state = REF_REQ;
        REF_REQ:   if (flush_done) ref_state = REF_DRAIN;
        default:   if (!flush_done && !go) ref_state = REF_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (flush_req && !req_q) begin
        req_rise = cycle;
        req_rises++;
      end
      if (!flush_req && req_q) req_fall = cycle;
      if (flush_abort && !abort_q) abort_rise = cycle;
      if (!flush_abort && abort_q) abort_fall = cycle;
      if (!busy && busy_q) busy_fall = cycle;
      if (flush_done && done_seen < 0 && flush_req) done_seen = cycle;
      if (done) begin
        done_count++;
        done_at = cycle;
        dirty_at_done = int'(dirty);
      end
      if (error) begin
        if (error_count < 8) error_at[error_count] = cycle;
        error_count++;
      end
    end
    req_q   = rst_n && flush_req;
    abort_q = rst_n && flush_abort;
    busy_q  = rst_n && busy;
  end

  task automatic clear_log();
    req_rise      = -1;
    req_fall      = -1;
    abort_rise    = -1;
    abort_fall    = -1;
    done_seen     = -1;
    done_count    = 0;
    error_count   = 0;
    done_at       = -1;
    busy_fall     = -1;
    req_rises     = 0;
    dirty_at_done = -1;
  endtask

  // ===========================================================================
  // Test steps
  // ===========================================================================
  task automatic step(input int n);
    repeat (n) @(negedge clk);
  endtask

  // The L2 model runs at the falling edge, so the testbench changes the
  // model's state half a cycle later to avoid racing it.
  task automatic settle();
    #0.5;
  endtask

  localparam int SIG_DONE = 0;
  localparam int SIG_ERROR = 1;
  localparam int SIG_BUSY = 2;
  localparam int SIG_REQ = 3;

  function automatic logic sig_value(input int sel);
    case (sel)
      SIG_DONE:  return done;
      SIG_ERROR: return error;
      SIG_BUSY:  return busy;
      default:   return flush_req;
    endcase
  endfunction

  task automatic wait_for(input string what, input int sel, input logic level, input int limit);
    int start;
    start = cycle;
    while (sig_value(sel) !== level && cycle - start < limit) @(negedge clk);
    if (sig_value(sel) !== level) begin
      n_fail++;
      $display("FAIL %s: not seen within %0d cycles (cycle %0d)", what, limit, cycle);
    end
  endtask

  task automatic reset_dut(input int unsigned count);
    @(negedge clk);
    settle();
    rst_n          = 1'b0;
    go             = 1'b0;
    pause          = 1'b0;
    l2_count       = count;
    l2_done        = 1'b0;
    l2_timer       = 0;
    l2_rate        = 2;
    l2_done_delay  = 3;
    l2_abort_delay = 4;
    l2_drop_delay  = 3;
    step(3);
    rst_n = 1'b1;
    clear_log();
    step(2);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_decode();
    int unsigned value;
    int unsigned seed;
    reset_dut(0);
    check("dirty count after reset", 0, int'(dirty));
    seed = 32'h1234_5678;
    for (int i = 0; i < 300; i++) begin
      seed  = seed ^ (seed << 13);
      seed  = seed ^ (seed >> 17);
      seed  = seed ^ (seed << 5);
      value = (i < 17) ? (32'd1 << i) : (i < 34) ? ((32'd1 << (i - 17)) - 1) : (seed % 131072);
      @(negedge clk);
      l2_count = value;
      @(negedge clk);
      check($sformatf("decode of %0d", value), value, int'(dirty));
    end
    // A count that moves every cycle is seen one cycle later
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      l2_count = 1000 - i;
      @(posedge clk);
      #0.1;
      check($sformatf("decode latency at %0d", 1000 - i), 1000 - i, int'(dirty));
    end
  endtask

  task automatic test_normal();
    int g;
    reset_dut(40);
    to_flush = 16'd4;
    @(negedge clk);
    go = 1'b1;
    g  = cycle;
    wait_for("normal flush done", SIG_DONE, 1'b1, 400);
    step(6);
    // go held high well after completion must not start a second flush
    check("normal flush request rises", g + 1, req_rise);
    check("normal flush request falls", done_seen + 1, req_fall);
    check("normal flush done pulse", done_seen + 2, done_at);
    check("normal flush done count", 1, done_count);
    check("normal flush no abort", -1, abort_rise);
    check("normal flush no error", 0, error_count);
    check("normal flush count zero at done", 0, dirty_at_done);
    check("normal flush busy falls with done", req_fall + l2_drop_delay - 1, busy_fall);
    check("normal flush one request with go held", 1, req_rises);
    go = 1'b0;
    step(4);
    check("normal flush one request after go drops", 1, req_rises);
    // a second flush after go returns low
    clear_log();
    settle();
    l2_count = 5;
    @(negedge clk);
    go = 1'b1;
    g  = cycle;
    wait_for("second flush done", SIG_DONE, 1'b1, 200);
    go = 1'b0;
    step(8);
    check("second flush request rises", g + 1, req_rise);
    check("second flush done count", 1, done_count);
  endtask

  task automatic test_abort();
    int a;
    reset_dut(1000);
    to_flush = 16'd8;
    @(negedge clk);
    go = 1'b1;
    step(20);
    go = 1'b0;
    a  = cycle;
    step(1);
    check("abort raised with request", 1, int'(flush_abort && flush_req));
    wait_for("abort drains", SIG_BUSY, 1'b0, 100);
    step(4);
    check("abort rises after go falls", a + 1, abort_rise);
    check("abort and request fall together", abort_fall, req_fall);
    check("abort falls after done", done_seen + 1, req_fall);
    check("abort gives no done pulse", 0, done_count);
    check("abort gives no error", 0, error_count);
    check("abort leaves lines dirty", 1, int'(dirty > 0));
  endtask

  task automatic test_watchdog_stuck();
    reset_dut(500);
    l2_rate  = 0;
    to_flush = 16'd3;
    @(negedge clk);
    go = 1'b1;
    wait_for("stuck flush error", SIG_ERROR, 1'b1, 200);
    step(30);
    check("watchdog abort at 16 x limit", req_rise + 48, abort_rise);
    check("watchdog error with abort", abort_rise, error_at[0]);
    check("watchdog error count", 1, error_count);
    check("watchdog gives no done", 0, done_count);
    go = 1'b0;
    step(10);
  endtask

  task automatic test_watchdog_progress();
    // a line every 15 cycles keeps a 16-cycle watchdog quiet
    reset_dut(12);
    l2_rate  = 15;
    to_flush = 16'd1;
    @(negedge clk);
    go = 1'b1;
    wait_for("slow flush done", SIG_DONE, 1'b1, 400);
    go = 1'b0;
    step(8);
    check("progress every 15 cycles no error", 0, error_count);
    check("progress every 15 cycles done", 1, done_count);
    // a line every 17 cycles does not: the first line comes 17 cycles after
    // the request, after 16 counted cycles
    reset_dut(12);
    l2_rate  = 17;
    to_flush = 16'd1;
    @(negedge clk);
    go = 1'b1;
    wait_for("slow flush error", SIG_ERROR, 1'b1, 400);
    step(2);
    check("progress every 17 cycles error", req_rise + 16, error_at[0]);
    check("progress every 17 cycles abort", req_rise + 16, abort_rise);
    go = 1'b0;
    wait_for("slow flush drains", SIG_BUSY, 1'b0, 100);
    step(2);
  endtask

  task automatic test_watchdog_pause();
    reset_dut(500);
    l2_rate  = 0;
    to_flush = 16'd1;
    @(negedge clk);
    go = 1'b1;
    step(6);
    pause = 1'b1;
    step(10);
    pause = 1'b0;
    wait_for("paused flush error", SIG_ERROR, 1'b1, 100);
    step(1);
    check("pause holds the watchdog for ten cycles", req_rise + 16 + 10, error_at[0]);
    go = 1'b0;
    step(20);
  endtask

  task automatic test_watchdog_disabled();
    int enabled;
    reset_dut(500);
    l2_rate  = 0;
    to_flush = 16'd0;
    @(negedge clk);
    go = 1'b1;
    step(1500);
    check("disabled watchdog no error", 0, error_count);
    check("disabled watchdog no abort", -1, abort_rise);
    // enabling the limit starts the count from zero in that cycle
    to_flush = 16'd2;
    enabled  = cycle;
    step(40);
    check("enabled watchdog error", 1, error_count);
    check("enabled watchdog error cycle", enabled + 32, error_at[0]);
    go = 1'b0;
    step(20);
  endtask

  task automatic test_abort_ignored();
    // an L2 that never answers the abort reports an error each period
    reset_dut(500);
    l2_rate = 0;
    l2_abort_delay = -1;
    to_flush = 16'd1;
    @(negedge clk);
    go = 1'b1;
    step(60);
    check("ignored abort first error", req_rise + 16, error_at[0]);
    check("ignored abort second error", req_rise + 32, error_at[1]);
    check("ignored abort third error", req_rise + 48, error_at[2]);
    check("ignored abort request held", 1, int'(flush_req && flush_abort));
    go = 1'b0;
    settle();
    l2_abort_delay = 1;
    wait_for("late abort answer drains", SIG_BUSY, 1'b0, 50);
  endtask

  // go rises with done already high: a protocol error at once, after which a
  // go kept high starts the flush once done falls
  task automatic test_stale_done();
    int d;
    int r;
    reset_dut(3);
    l2_drop_delay = -1;
    @(negedge clk);
    settle();
    l2_done = 1'b1;
    go      = 1'b1;
    r       = cycle;
    step(10);
    check("stale done error in the cycle after go rose", r + 1, error_at[0]);
    check("stale done one error", 1, error_count);
    check("stale done holds the request low", -1, req_rise);
    check("stale done leaves busy low", 0, int'(busy));
    check("stale done no done pulse", 0, done_count);
    settle();
    l2_done = 1'b0;
    d = cycle;
    l2_drop_delay = 3;
    wait_for("flush after stale done", SIG_DONE, 1'b1, 200);
    go = 1'b0;
    step(8);
    check("request rises after done falls", d + 1, req_rise);
    check("flush after stale done completes", 1, done_count);
    check("flush after stale done no further error", 1, error_count);
  endtask

  // Done against the cycle r in which go rises: high in r is the protocol
  // error, whether it rose before r or in r, and high from r + 1 on is the
  // normal completion of a request that rose in r + 1
  task automatic test_done_at_request();
    int r;
    for (int lead = 0; lead <= 2; lead++) begin
      reset_dut(0);
      l2_rate       = 0;
      l2_drop_delay = -1;
      to_flush      = 16'd2;
      @(negedge clk);
      settle();
      if (lead == 2) l2_done = 1'b1;
      step(1);
      settle();
      if (lead == 1) l2_done = 1'b1;
      go = 1'b1;
      r  = cycle;
      step(1);
      settle();
      l2_done = 1'b1;
      // as the sequencer does, go drops at the end of the error cycle r + 1
      step(1);
      go = 1'b0;
      step(8);
      if (lead > 0) begin
        check($sformatf("done %0d cycles before go: error at r+1", lead - 1), r + 1, error_at[0]);
        check($sformatf("done %0d cycles before go: one error", lead - 1), 1, error_count);
        check($sformatf("done %0d cycles before go: no request", lead - 1), 0, req_rises);
        check($sformatf("done %0d cycles before go: no done pulse", lead - 1), 0, done_count);
        check($sformatf("done %0d cycles before go: no abort", lead - 1), -1, abort_rise);
      end else begin
        check("done a cycle after go: request at r+1", r + 1, req_rise);
        check("done a cycle after go: seen in FLUSH at r+1", r + 1, done_seen);
        check("done a cycle after go: request falls at r+2", r + 2, req_fall);
        check("done a cycle after go: done pulse at r+3", r + 3, done_at);
        check("done a cycle after go: no error", 0, error_count);
      end
      go = 1'b0;
      settle();
      l2_done = 1'b0;
      step(4);
    end

    // Done falls in the error cycle while go is still high: no flush starts
    // there, and a go that stays high starts it one cycle later
    for (int keep = 0; keep <= 1; keep++) begin
      reset_dut(0);
      l2_rate       = 1;
      l2_drop_delay = -1;
      to_flush      = '0;
      @(negedge clk);
      settle();
      l2_done = 1'b1;
      go      = 1'b1;
      r       = cycle;
      step(1);
      settle();
      l2_done = 1'b0;
      check("error cycle holds off the request: error", 1, int'(error));
      step(1);
      if (keep == 0) go = 1'b0;
      step(2);
      if (keep == 0) begin
        step(10);
        check("go dropped at the error: no request", 0, req_rises);
      end else begin
        check("go kept after the error: request at r+3", r + 3, req_rise);
        wait_for("kept go completes", SIG_DONE, 1'b1, 50);
        go = 1'b0;
        step(4);
        check("kept go completes once", 1, done_count);
      end
      check("error cycle holds off the request: one error", 1, error_count);
    end
  endtask

  task automatic test_done_never_drops();
    int s;
    // done held after a normal completion: busy stays high and the
    // watchdog repeats from the cycle the request fell
    reset_dut(0);
    l2_rate       = 1;
    l2_drop_delay = -1;
    to_flush      = 16'd2;
    @(negedge clk);
    go = 1'b1;
    wait_for("held done completes", SIG_DONE, 1'b1, 50);
    step(1);
    go = 1'b0;
    step(100);
    check("held done one done pulse", 1, done_count);
    check("held done first error", done_seen + 33, error_at[0]);
    check("held done second error", done_seen + 65, error_at[1]);
    check("held done third error", done_seen + 97, error_at[2]);
    check("held done no abort", -1, abort_rise);
    check("held done busy", 1, int'(busy));
    go = 1'b1;
    step(20);
    check("held done no second request", 1, req_rises);
    go = 1'b0;

    // done high before any request is not counted in IDLE, and the first go
    // rise reports it at once
    reset_dut(0);
    l2_drop_delay = -1;
    to_flush      = 16'd2;
    @(negedge clk);
    settle();
    l2_done = 1'b1;
    step(100);
    check("early done no watchdog error in IDLE", 0, error_count);
    check("early done not busy in IDLE", 0, int'(busy));
    go = 1'b1;
    s  = cycle;
    step(1);
    go = 1'b0;
    step(100);
    check("early done error at the go rise", s + 1, error_at[0]);
    check("early done one error", 1, error_count);
    check("early done no request", 0, req_rises);
    settle();
    l2_done = 1'b0;
    step(4);
    check("early done at rest", 0, int'(busy));
  endtask

  task automatic test_race_done_go();
    // go falls in the cycle done is first seen: normal completion wins
    reset_dut(0);
    l2_rate = 1;
    l2_done_delay = 5;
    @(negedge clk);
    go = 1'b1;
    wait_for("request", SIG_REQ, 1'b1, 10);
    // the model raises done in the fifth cycle of the request
    step(4);
    go = 1'b0;
    step(10);
    check("race done and go: done seen", cycle - 10, done_seen);
    check("race done and go: no abort", -1, abort_rise);
    check("race done and go: done pulse", 1, done_count);
  endtask

  task automatic test_race_expiry_go();
    // go falls in the expiry cycle: abort, and the error still pulses
    reset_dut(100);
    l2_rate  = 0;
    to_flush = 16'd1;
    @(negedge clk);
    go = 1'b1;
    wait_for("request", SIG_REQ, 1'b1, 10);
    step(15);
    go = 1'b0;
    step(20);
    check("race expiry and go: abort", req_rise + 16, abort_rise);
    check("race expiry and go: error", req_rise + 16, error_at[0]);
    check("race expiry and go: one error", 1, error_count);
  endtask

  task automatic test_reset_mid_flush();
    int low;
    int limit_base;
    limit_base = cycle;
    reset_dut(400);
    to_flush = 16'd4;
    @(negedge clk);
    go = 1'b1;
    step(30);
    l2_abort_delay = 2;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    check("reset drops the request", 0, int'(flush_req));
    check("reset drops the abort", 0, int'(flush_abort));
    check("reset clears the count", 0, int'(dirty));
    rst_n = 1'b1;
    clear_log();
    // the L2 still has the old request latched and answers it late
    settle();
    l2_done = 1'b1;
    l2_drop_delay = 12;
    step(1);
    check("count decoded in the first cycle after reset", l2_count, int'(dirty));
    check("no busy on a stale done in IDLE after reset", 0, int'(busy));
    step(5);
    check("no request on a stale done after reset", -1, req_rise);
    check("go high after reset with done high is one protocol error", 1, error_count);
    // sampled at the rising edge, where the counter still names the cycle
    // that ends there
    while (flush_done && cycle < 4000 + limit_base) @(posedge clk);
    low = cycle;
    wait_for("request after the stale done fell", SIG_REQ, 1'b1, 10);
    step(1);
    check("request rises after the stale done fell", low + 1, req_rise);
    go = 1'b0;
    wait_for("abort after reset drains", SIG_BUSY, 1'b0, 50);
    step(4);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int limit;
    limit = 40000;
    fork
      begin
        wait (cycle > limit);
        $display("FAIL cycle watchdog expired at cycle %0d", cycle);
        $display("RESULT tb_flush_if: %0d passed, %0d failed", n_pass, n_fail + 1);
        $finish;
      end
    join_none
  end

  initial begin
    cycle    = 0;
    n_pass   = 0;
    n_fail   = 0;
    rst_n    = 1'b0;
    go       = 1'b0;
    pause    = 1'b0;
    to_flush = '0;
    l2_count = 0;
    l2_done  = 1'b0;
    req_q    = 1'b0;
    abort_q  = 1'b0;
    busy_q   = 1'b0;
    clear_log();

    test_decode();
    test_normal();
    test_abort();
    test_watchdog_stuck();
    test_watchdog_progress();
    test_watchdog_pause();
    test_watchdog_disabled();
    test_abort_ignored();
    test_stale_done();
    test_done_at_request();
    test_done_never_drops();
    test_race_done_go();
    test_race_expiry_go();
    test_reset_mid_flush();

    $display("RESULT tb_flush_if: %0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
