// =============================================================================
// pnc_apb_bfm.sv : APB4 master with read and write tasks
// =============================================================================

module pnc_apb_bfm
  import pnc_pkg::*;
(
    input logic i_clk,

    // APB4 master port
    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic [APB_DATA_W-1:0] o_pwdata,
    output logic [           3:0] o_pstrb,
    output logic [           2:0] o_pprot,
    input  logic [APB_DATA_W-1:0] i_prdata,
    input  logic                  i_pready,
    input  logic                  i_pslverr
);

  // ===========================================================================
  // Settings, mailbox and counters
  // ===========================================================================
  // A task posts one request and waits for it. The pins are driven on the
  // falling edge only and PREADY is sampled on the rising edge, so a request
  // posted in the cycle in which the previous one completed follows it with
  // no idle cycle, and no two processes ever write a pin.
  typedef enum logic [1:0] {
    A_IDLE   = 2'd0,
    A_SETUP  = 2'd1,
    A_ACCESS = 2'd2
  } apb_state_e;

  logic       [           2:0] prot;
  logic                        idle_between;
  int                          timeout_cycles;
  int                          n_xfer;
  int                          n_timeout;
  int                          last_wait;
  int                          req_n;
  int                          started_n;
  int                          done_n;
  int                          waits;
  apb_state_e                  st;
  logic                        q_wr;
  logic       [APB_ADDR_W-1:0] q_addr;
  logic       [APB_DATA_W-1:0] q_wdata;
  logic       [           3:0] q_strb;
  logic       [APB_DATA_W-1:0] rsp_rdata;
  logic                        rsp_err;

  initial begin
    prot           = 3'b001;
    idle_between   = 1'b0;
    timeout_cycles = 4000;
    n_xfer         = 0;
    n_timeout      = 0;
    last_wait      = 0;
    req_n          = 0;
    started_n      = 0;
    done_n         = 0;
    waits          = 0;
    st             = A_IDLE;
    o_psel         = 1'b0;
    o_penable      = 1'b0;
    o_pwrite       = 1'b0;
    o_paddr        = '0;
    o_pwdata       = '0;
    o_pstrb        = '0;
    o_pprot        = '0;
  end

  // ===========================================================================
  // Pin driver (falling edge)
  // ===========================================================================
  always @(negedge i_clk) begin
    logic start;
    start = 1'b0;
    case (st)
      A_SETUP: begin
        o_penable <= 1'b1;
        st = A_ACCESS;
      end
      A_ACCESS: begin
        if (done_n == started_n) start = 1'b1;
      end
      default: start = 1'b1;
    endcase
    if (start) begin
      if (req_n != started_n && !(idle_between && st == A_ACCESS)) begin
        o_psel    <= 1'b1;
        o_penable <= 1'b0;
        o_pwrite  <= q_wr;
        o_paddr   <= q_addr;
        o_pwdata  <= q_wr ? q_wdata : 32'hA5A5_5A5A;
        o_pstrb   <= q_wr ? q_strb : 4'h0;
        o_pprot   <= prot;
        started_n = started_n + 1;
        st        = A_SETUP;
      end else begin
        o_psel    <= 1'b0;
        o_penable <= 1'b0;
        st = A_IDLE;
      end
    end
  end

  // ===========================================================================
  // Completion (rising edge)
  // ===========================================================================
  always @(posedge i_clk) begin
    if (st == A_SETUP) begin
      waits = 0;
    end else if (st == A_ACCESS && done_n != started_n) begin
      if (i_pready === 1'b1) begin
        rsp_rdata = i_prdata;
        rsp_err   = i_pslverr;
        last_wait = waits;
        n_xfer    = n_xfer + 1;
        done_n    = done_n + 1;
      end else begin
        waits = waits + 1;
        if (waits >= timeout_cycles) begin
          $display("%0t APB ERROR: no PREADY in %0d cycles, %s 0x%03x", $time, waits,
                   q_wr ? "write" : "read", q_addr);
          rsp_rdata = '0;
          rsp_err   = 1'b1;
          last_wait = waits;
          n_timeout = n_timeout + 1;
          done_n    = done_n + 1;
        end
      end
    end
  end

  // ===========================================================================
  // Transfer tasks
  // ===========================================================================
  // last_wait holds the access cycles spent with PREADY low.
  task automatic xfer(input logic wr, input logic [APB_ADDR_W-1:0] addr,
                      input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                      output logic [APB_DATA_W-1:0] rdata, output logic err);
    int my;
    q_wr    = wr;
    q_addr  = addr;
    q_wdata = wdata;
    q_strb  = strb;
    my      = req_n + 1;
    req_n   = my;
    wait (done_n == my);
    rdata = rsp_rdata;
    err   = rsp_err;
  endtask

endmodule
