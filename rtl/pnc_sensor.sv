// =============================================================================
// pnc_sensor.sv : thermal sensor staleness and rail temperatures
// =============================================================================

module pnc_sensor
  import pnc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick,

    // Sensors
    input logic [N_SENSOR-1:0][TEMP_W-1:0] i_sensor_temp,
    input logic [N_SENSOR-1:0]             i_sensor_valid,
    input logic [N_SENSOR-1:0][RAIL_W-1:0] i_sensor_map,
    input logic [   DUR_W-1:0]             i_stale_ticks,

    // Rail temperatures and stale flags
    output logic [  N_RAIL-1:0][TEMP_W-1:0] o_rail_temp,
    output logic [  N_RAIL-1:0]             o_rail_temp_valid,
    output logic [  N_RAIL-1:0]             o_rail_lost,
    output logic [N_SENSOR-1:0]             o_sensor_stale
);

  localparam int SCAN_W = $clog2(N_SENSOR);

  // ===========================================================================
  // Per-sensor reading, age and stale flag
  // ===========================================================================
  logic [N_SENSOR-1:0][TEMP_W-1:0] reading_r;
  logic [N_SENSOR-1:0]             seen_r;
  logic [N_SENSOR-1:0]             valid_r;
  logic [N_SENSOR-1:0][ DUR_W-1:0] age_r;
  logic [N_SENSOR-1:0][ DUR_W-1:0] age_nxt;
  logic [N_SENSOR-1:0]             stale_r;

  // The age restarts from the registered strobe, which keeps the strobe pin
  // off the age increment and the stale compare.
  always_comb begin
    for (int s = 0; s < N_SENSOR; s++) begin
      if (valid_r[s]) begin
        age_nxt[s] = '0;
      end else if (i_tick && (age_r[s] != '1)) begin
        age_nxt[s] = age_r[s] + DUR_W'(1);
      end else begin
        age_nxt[s] = age_r[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r <= '0;
      seen_r    <= '0;
      valid_r   <= '0;
      age_r     <= '0;
      stale_r   <= '0;
    end else begin
      valid_r <= i_sensor_valid;
      for (int s = 0; s < N_SENSOR; s++) begin
        if (i_sensor_valid[s]) begin
          reading_r[s] <= i_sensor_temp[s];
          seen_r[s]    <= 1'b1;
        end
        age_r[s]   <= age_nxt[s];
        stale_r[s] <= (i_stale_ticks != '0) && (age_nxt[s] >= i_stale_ticks);
      end
    end
  end

  assign o_sensor_stale = stale_r;

  // ===========================================================================
  // Rail maximum, one sensor per cycle
  // ===========================================================================
  // A full comparator tree per rail would cost 90 comparators. Temperatures
  // move slowly, so one comparator visits the sensors in turn instead.
  logic [SCAN_W-1:0]             scan_r;
  logic [N_RAIL-1:0][TEMP_W-1:0] max_r;
  logic [N_RAIL-1:0]             any_r;
  logic [N_RAIL-1:0][TEMP_W-1:0] rail_temp_r;
  logic [N_RAIL-1:0]             rail_valid_r;
  logic [N_RAIL-1:0]             fresh_r;
  logic [N_RAIL-1:0]             lost_r;
  logic [TEMP_W-1:0]             scan_reading;
  logic [RAIL_W-1:0]             scan_rail;
  logic                          scan_usable;
  logic                          scan_fresh;
  logic                          scan_last;
  logic [N_RAIL-1:0][TEMP_W-1:0] max_nxt;
  logic [N_RAIL-1:0]             any_nxt;
  logic [N_RAIL-1:0]             fresh_nxt;

  assign scan_reading = reading_r[scan_r];
  assign scan_rail    = i_sensor_map[scan_r];
  assign scan_usable  = seen_r[scan_r] && !stale_r[scan_r];
  // A sensor that has not reported yet counts as fresh until it goes stale,
  // which keeps every rail out of the lost state after a reset.
  assign scan_fresh   = !stale_r[scan_r];
  assign scan_last    = scan_r == SCAN_W'(N_SENSOR - 1);

  always_comb begin
    max_nxt   = max_r;
    any_nxt   = any_r;
    fresh_nxt = fresh_r;
    for (int r = 0; r < N_RAIL; r++) begin
      if (scan_fresh && (scan_rail == RAIL_W'(r))) begin
        fresh_nxt[r] = 1'b1;
      end
      if (scan_usable && (scan_rail == RAIL_W'(r))) begin
        any_nxt[r] = 1'b1;
        if (!any_r[r] || (scan_reading > max_r[r])) begin
          max_nxt[r] = scan_reading;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r       <= '0;
      max_r        <= '0;
      any_r        <= '0;
      rail_temp_r  <= '0;
      rail_valid_r <= '0;
      fresh_r      <= '0;
      lost_r       <= '0;
    end else begin
      scan_r <= scan_r + SCAN_W'(1);
      if (scan_last) begin
        max_r        <= '0;
        any_r        <= '0;
        fresh_r      <= '0;
        rail_valid_r <= any_nxt;
        lost_r       <= (i_stale_ticks != '0) ? ~fresh_nxt : '0;
        for (int r = 0; r < N_RAIL; r++) begin
          rail_temp_r[r] <= any_nxt[r] ? max_nxt[r] : '0;
        end
      end else begin
        max_r   <= max_nxt;
        any_r   <= any_nxt;
        fresh_r <= fresh_nxt;
      end
    end
  end

  assign o_rail_temp       = rail_temp_r;
  assign o_rail_temp_valid = rail_valid_r;
  assign o_rail_lost       = lost_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
`ifdef VERILATOR
  logic run_q;

  always_ff @(posedge i_clk) begin
    run_q <= i_rst_n;
  end

  for (genvar s = 0; s < N_SENSOR; s++) begin : g_sva
    a_stale_clears :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[s] |=> !stale_r[s])
    else $error("sensor %0d stale after a valid reading", s);

    a_stale_off :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) run_q && $past(
        i_stale_ticks
    ) == '0 |-> !stale_r[s])
    else $error("sensor %0d stale with staleness disabled", s);
  end

  for (genvar r = 0; r < N_RAIL; r++) begin : g_sva_rail
    a_temp_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !rail_valid_r[r] |-> rail_temp_r[r] == '0)
    else $error("rail %0d temperature without a usable sensor", r);

    a_temp_steady :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) run_q && scan_r != '0 |-> $stable(
        rail_temp_r[r]
    ) && $stable(
        rail_valid_r[r]
    ) && $stable(
        lost_r[r]
    ))
    else $error("rail %0d temperature changed outside a scan end", r);

    a_lost_no_temp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_r[r] |-> !rail_valid_r[r])
    else $error("rail %0d lost with a valid temperature", r);

    a_lost_fresh :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     scan_last && scan_fresh && scan_rail == RAIL_W'(r) |=> !lost_r[r])
    else $error("rail %0d lost with a sensor that is not stale", r);
  end
`endif
`endif

endmodule
