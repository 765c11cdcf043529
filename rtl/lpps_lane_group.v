// Lane state of one plane's lane pairs on a die
//
// Both dies see a plane as one unit: it is seen while no lane pair of it is
// down, available while every pair is up, and any own down of a pair takes
// the others down with it. We decode the lane states of the plane here and
// register the plane-wide terms once.
`include "lpps_defs.vh"

module lpps_lane_group #(
    parameter LANES = `LPPS_NUM_PORTS
) (
    input wire clk,
    input wire rst_n,

    input wire [LANES*`LPPS_LANE_STATE_W-1:0] s_lane_state,
    input wire [                   LANES-1:0] s_down,

    output wire [LANES-1:0] m_lane_up,
    output wire             m_plane_seen,
    output wire             m_any_down,
    output wire             m_plane_up,
    output wire             m_plane_down
);

  wire [LANES-1:0] lane_down_state;
  reg              plane_seen_reg;
  reg              plane_up_reg;
  reg              plane_down_reg;

  genvar i;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_lane
      wire [`LPPS_LANE_STATE_W-1:0] state;
      assign state              = s_lane_state[i*`LPPS_LANE_STATE_W+:`LPPS_LANE_STATE_W];
      assign m_lane_up[i]       = (state == `LPPS_LANE_UP);
      assign lane_down_state[i] = (state == `LPPS_LANE_DOWN);
    end
  endgenerate

  // A pair that has just gone down cannot go up before it is seen again, so
  // the seen term may lag by a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      plane_seen_reg <= 1'b0;
      plane_up_reg   <= 1'b0;
      plane_down_reg <= 1'b0;
    end else begin
      plane_seen_reg <= !(|lane_down_state);
      plane_up_reg   <= &m_lane_up;
      plane_down_reg <= plane_up_reg && !(&m_lane_up);
    end
  end

  assign m_plane_seen = plane_seen_reg;
  assign m_any_down   = |s_down;
  assign m_plane_up   = plane_up_reg;
  assign m_plane_down = plane_down_reg;

endmodule
