// Checkers for the lane glue of the port die
`include "lpps_defs.vh"

// Bound into each plane's lane group. A cell may meet a lane that is not up
// only in the few cycles after the lane left up, between the scheduler's
// decision and beat 0 reaching the transmitter. That is the down of a plane
// in use, which the registers report as fatal.
module lpps_port_die_plane_chk #(
    parameter int NUM_PORTS   = 16,
    parameter int PLANE_INDEX = 0,
    parameter int COUNT_W     = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [                  NUM_PORTS-1:0] s_pin_valid,
    input logic [                  NUM_PORTS-1:0] s_pin_sop,
    input logic [NUM_PORTS*NUM_PORTS*COUNT_W-1:0] m_xp_take,
    input logic [                  NUM_PORTS-1:0] m_lane_up,
    input logic [                  NUM_PORTS-1:0] m_lane_room,
    input logic                                   m_plane_avail,
    input logic                                   m_plane_down,
    input logic                                   m_plane_empty,
    input logic [                  NUM_PORTS-1:0] m_link_down,
    input logic [                  NUM_PORTS-1:0] tx_acked
);

  // Cycles since each lane last left up, saturating
  localparam int DECIDE_TO_BEAT = 4;
  int since_down[NUM_PORTS];
  logic [NUM_PORTS-1:0] lane_up_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_up_before <= '0;
      for (int lane = 0; lane < NUM_PORTS; lane++) since_down[lane] <= DECIDE_TO_BEAT + 1;
    end else begin
      lane_up_before <= m_lane_up;
      for (int lane = 0; lane < NUM_PORTS; lane++) begin
        if (lane_up_before[lane] && !m_lane_up[lane]) since_down[lane] <= 0;
        else if (since_down[lane] <= DECIDE_TO_BEAT) since_down[lane] <= since_down[lane] + 1;
      end
    end
  end

  logic [NUM_PORTS-1:0] cell_ok;
  logic [NUM_PORTS-1:0] take_ok;

  always_comb begin
    for (int lane = 0; lane < NUM_PORTS; lane++) begin
      cell_ok[lane] = !(s_pin_valid[lane] && s_pin_sop[lane]) || m_lane_up[lane] ||
          since_down[lane] < DECIDE_TO_BEAT || (lane_up_before[lane] && !m_lane_up[lane]);
      take_ok[lane] = m_lane_up[lane] ||
          (m_xp_take[lane*NUM_PORTS*COUNT_W+:NUM_PORTS*COUNT_W] == '0);
    end
  end

  a_cell_lane_up :
  assert property (@(posedge clk) disable iff (!rst_n) &cell_ok)
  else
    $error("lpps_port_die plane %0d: cell for a lane that is not up (%b)", PLANE_INDEX, ~cell_ok);

  a_take_down :
  assert property (@(posedge clk) disable iff (!rst_n) &take_ok)
  else
    $error(
        "lpps_port_die plane %0d: take counts of a lane that is not up (%b)", PLANE_INDEX, ~take_ok
    );

  a_room_up :
  assert property (@(posedge clk) disable iff (!rst_n) (m_lane_room & ~$past(m_lane_up)) == '0)
  else $error("lpps_port_die plane %0d: lane room while the lane was not up", PLANE_INDEX);

  a_avail_up :
  assert property (@(posedge clk) disable iff (!rst_n) m_plane_avail |-> $past(&m_lane_up))
  else $error("lpps_port_die plane %0d: available while a lane was not up", PLANE_INDEX);

  a_empty_acked :
  assert property (@(posedge clk) disable iff (!rst_n) m_plane_empty |-> $past(&tx_acked))
  else
    $error("lpps_port_die plane %0d: empty while a transmit lane was unacknowledged", PLANE_INDEX);

  a_empty_up :
  assert property (@(posedge clk) disable iff (!rst_n) m_plane_empty |-> $past(&m_lane_up, 2))
  else $error("lpps_port_die plane %0d: empty while a lane was not up", PLANE_INDEX);

  // An own down of one lane takes the plane's other lanes down in the next cycle
  a_plane_unit :
  assert property (@(posedge clk) disable iff (!rst_n) (|m_link_down) |=> !(|m_lane_up))
  else $error("lpps_port_die plane %0d: a lane stayed up after another went down", PLANE_INDEX);

  a_down_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_plane_down |=> !m_plane_down)
  else $error("lpps_port_die plane %0d: plane down strobe held", PLANE_INDEX);

  a_down_was_avail :
  assert property (@(posedge clk) disable iff (!rst_n) m_plane_down |-> $past(m_plane_avail))
  else
    $error("lpps_port_die plane %0d: plane down strobe without a plane that was up", PLANE_INDEX);

endmodule

// Bound into the port die: the lane groups count their slot phase in step
// with the port side
module lpps_port_die_chk #(
    parameter int NUM_PLANES = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [           `LPPS_PHASE_W-1:0] slot_phase,
    input logic [NUM_PLANES*`LPPS_PHASE_W-1:0] lane_phase
);

  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_plane
    a_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_phase[k*`LPPS_PHASE_W+:`LPPS_PHASE_W] == slot_phase)
    else
      $error(
          "lpps_port_die: lanes of plane %0d at slot phase %0d, port side at %0d",
          k,
          lane_phase[k*`LPPS_PHASE_W+:`LPPS_PHASE_W],
          slot_phase
      );
  end

endmodule

bind lpps_port_die_plane lpps_port_die_plane_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .PLANE_INDEX(PLANE_INDEX),
    .COUNT_W    (`LPPS_XP_COUNT_W)
) u_port_die_plane_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_pin_valid  (s_pin_valid),
    .s_pin_sop    (s_pin_sop),
    .m_xp_take    (m_xp_take),
    .m_lane_up    (m_lane_up),
    .m_lane_room  (m_lane_room),
    .m_plane_avail(m_plane_avail),
    .m_plane_down (m_plane_down),
    .m_plane_empty(m_plane_empty),
    .m_link_down  (m_link_down),
    .tx_acked     (tx_acked)
);

bind lpps_port_die lpps_port_die_chk #(
    .NUM_PLANES(NUM_PLANES)
) u_port_die_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_phase(u_port_side.g_in[0].slot_phase),
    .lane_phase({
      g_plane[3].u_lanes.slot_phase,
      g_plane[2].u_lanes.slot_phase,
      g_plane[1].u_lanes.slot_phase,
      g_plane[0].u_lanes.slot_phase
    })
);
