// Lane pairs of one plane on the port die
//
// One transmit lane per input and one receive lane per output of plane
// PLANE_INDEX, with the glue that lets the port side use the plane: lane state
// and room for the input schedulers, the take counts of each receive lane, and
// the plane's availability, down strobe and drained term. We keep the empty
// bit of every receive lane from the frame that carried its acknowledgement,
// and the plane counts as empty only when all of them agree.
`include "lpps_defs.vh"

module lpps_port_die_plane #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter PLANE_INDEX = 0
) (
    input wire clk,
    input wire rst_n,

    // Plane side of the port side, this plane's inputs and outputs
    input  wire [             NUM_PORTS-1:0] s_pin_valid,
    input  wire [             NUM_PORTS-1:0] s_pin_sop,
    input  wire [NUM_PORTS*`LPPS_BEAT_W-1:0] s_pin_data,
    input  wire [ NUM_PORTS*`LPPS_HDR_W-1:0] s_pin_hdr,
    output wire [             NUM_PORTS-1:0] m_pout_valid,
    output wire [             NUM_PORTS-1:0] m_pout_sop,
    output wire [NUM_PORTS*`LPPS_BEAT_W-1:0] m_pout_data,
    output wire [ NUM_PORTS*`LPPS_HDR_W-1:0] m_pout_hdr,

    // Crosspoint take counts of the rows, index input*NUM_PORTS + output
    output wire [NUM_PORTS*NUM_PORTS*`LPPS_XP_COUNT_W-1:0] m_xp_take,

    output wire [NUM_PORTS-1:0] m_lane_up,
    output wire [NUM_PORTS-1:0] m_lane_room,
    output wire                 m_plane_avail,
    output wire                 m_plane_down,
    output wire                 m_plane_empty,

    // Link events for the registers
    output wire [NUM_PORTS-1:0] m_link_down,
    output wire [NUM_PORTS-1:0] m_link_crc_err,
    output wire [NUM_PORTS-1:0] m_link_nak,
    output wire [NUM_PORTS-1:0] m_link_replay,
    output wire [NUM_PORTS-1:0] m_link_ecc_corr,
    output wire [NUM_PORTS-1:0] m_link_ecc_uncorr,
    output wire [NUM_PORTS-1:0] m_link_ecc_fatal,

    // Lanes toward the plane die
    input  wire [                  NUM_PORTS-1:0] s_tx_phy_up,
    output wire [                  NUM_PORTS-1:0] m_tx_valid,
    output wire [     NUM_PORTS*`LPPS_BEAT_W-1:0] m_tx_data,
    output wire [NUM_PORTS*`LPPS_LINK_SIDE_W-1:0] m_tx_side,
    input  wire [                  NUM_PORTS-1:0] s_rx_phy_up,
    input  wire [                  NUM_PORTS-1:0] s_rx_valid,
    input  wire [     NUM_PORTS*`LPPS_BEAT_W-1:0] s_rx_data,
    input  wire [NUM_PORTS*`LPPS_LINK_SIDE_W-1:0] s_rx_side,

    input wire s_hold
);

  localparam NP = NUM_PORTS;
  localparam COUNT_W = `LPPS_XP_COUNT_W;
  localparam ROW_TAKE_W = NP * COUNT_W;
  localparam TAKE_W = `LPPS_LINK_TAKE_W;
  localparam SEQ_W = `LPPS_LINK_SEQ_W;
  localparam STATE_W = `LPPS_LANE_STATE_W;

  // Frames start one cycle after beat 0 leaves the input buffer, and cells
  // are released where the single-die plane would deliver them
  localparam integer FRAME_INT = PLANE_INDEX % 4;
  localparam integer RELEASE_INT = (PLANE_INDEX + 1) % 4;
  localparam [`LPPS_PHASE_W-1:0] FRAME_PHASE = FRAME_INT[`LPPS_PHASE_W-1:0];
  localparam [`LPPS_PHASE_W-1:0] RELEASE_PHASE = RELEASE_INT[`LPPS_PHASE_W-1:0];

  wire [`LPPS_PHASE_W-1:0] slot_phase;

  // Lane pairs
  wire [   NP*STATE_W-1:0] lane_state;
  wire [     NP*SEQ_W-1:0] rx_expect;
  wire [           NP-1:0] rx_nak;
  wire [           NP-1:0] far_valid;
  wire [     NP*SEQ_W-1:0] far_ack;
  wire [           NP-1:0] far_nak;
  wire [           NP-1:0] rx_empty;
  wire [           NP-1:0] tx_acked;
  wire [           NP-1:0] tx_limit;
  wire [           NP-1:0] live_valid;
  wire [    NP*TAKE_W-1:0] live_take;
  wire [           NP-1:0] live_empty;

  // Plane-wide terms
  wire                     plane_seen;
  wire                     any_down;

  // Per receive lane: the empty bit
  reg  [           NP-1:0] lane_empty_reg;
  reg                      plane_empty_reg;

  // Unit resets
  wire                     phase_rst_n;
  wire                     group_rst_n;
  wire                     empty_rst_n;
  wire [           NP-1:0] tx_rst_n;
  wire [           NP-1:0] rx_rst_n;

  genvar i;

  lpps_reset_reg u_phase_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(phase_rst_n)
  );

  lpps_slot_phase u_slot_phase (
      .clk       (clk),
      .rst_n     (phase_rst_n),
      .slot_phase(slot_phase)
  );

  // Lane states of the plane
  lpps_reset_reg u_group_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(group_rst_n)
  );

  lpps_lane_group #(
      .LANES(NP)
  ) u_group (
      .clk         (clk),
      .rst_n       (group_rst_n),
      .s_lane_state(lane_state),
      .s_down      (m_link_down),
      .m_lane_up   (m_lane_up),
      .m_plane_seen(plane_seen),
      .m_any_down  (any_down),
      .m_plane_up  (m_plane_avail),
      .m_plane_down(m_plane_down)
  );

  generate
    for (i = 0; i < NP; i = i + 1) begin : g_lane
      lpps_reset_reg u_tx_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .unit_rst_n(tx_rst_n[i])
      );

      lpps_link_tx #(
          .FRAME_PHASE(FRAME_PHASE),
          .CARRY_LIVE (0)
      ) u_tx (
          .clk         (clk),
          .rst_n       (tx_rst_n[i]),
          .s_valid     (s_pin_valid[i]),
          .s_sop       (s_pin_sop[i]),
          .s_data      (s_pin_data[i*`LPPS_BEAT_W+:`LPPS_BEAT_W]),
          .s_hdr       (s_pin_hdr[i*`LPPS_HDR_W+:`LPPS_HDR_W]),
          .s_beat_err  (1'b0),
          .m_room      (m_lane_room[i]),
          .s_live_take ({TAKE_W{1'b0}}),
          .s_live_empty(1'b0),
          .s_lane_state(lane_state[i*STATE_W+:STATE_W]),
          .s_hold      (s_hold),
          .s_plane_seen(plane_seen),
          .s_rx_expect (rx_expect[i*SEQ_W+:SEQ_W]),
          .s_rx_nak    (rx_nak[i]),
          .s_far_valid (far_valid[i]),
          .s_far_ack   (far_ack[i*SEQ_W+:SEQ_W]),
          .s_far_nak   (far_nak[i]),
          .m_acked     (tx_acked[i]),
          .m_limit     (tx_limit[i]),
          .m_replay    (m_link_replay[i]),
          .m_nak_sent  (m_link_nak[i]),
          .m_ecc_corr  (m_link_ecc_corr[i]),
          .m_ecc_uncorr(m_link_ecc_uncorr[i]),
          .m_ecc_fatal (m_link_ecc_fatal[i]),
          .s_phy_up    (s_tx_phy_up[i]),
          .m_phy_valid (m_tx_valid[i]),
          .m_phy_data  (m_tx_data[i*`LPPS_BEAT_W+:`LPPS_BEAT_W]),
          .m_phy_side  (m_tx_side[i*`LPPS_LINK_SIDE_W+:`LPPS_LINK_SIDE_W])
      );

      lpps_reset_reg u_rx_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .unit_rst_n(rx_rst_n[i])
      );

      lpps_link_rx #(
          .RELEASE_PHASE(RELEASE_PHASE),
          .CARRY_LIVE   (1)
      ) u_rx (
          .clk         (clk),
          .rst_n       (rx_rst_n[i]),
          .slot_phase  (slot_phase),
          .s_phy_up    (s_rx_phy_up[i]),
          .s_phy_valid (s_rx_valid[i]),
          .s_phy_data  (s_rx_data[i*`LPPS_BEAT_W+:`LPPS_BEAT_W]),
          .s_phy_side  (s_rx_side[i*`LPPS_LINK_SIDE_W+:`LPPS_LINK_SIDE_W]),
          .m_valid     (m_pout_valid[i]),
          .m_sop       (m_pout_sop[i]),
          .m_data      (m_pout_data[i*`LPPS_BEAT_W+:`LPPS_BEAT_W]),
          .m_hdr       (m_pout_hdr[i*`LPPS_HDR_W+:`LPPS_HDR_W]),
          .m_live_valid(live_valid[i]),
          .m_live_take (live_take[i*TAKE_W+:TAKE_W]),
          .m_live_empty(live_empty[i]),
          .m_lane_state(lane_state[i*STATE_W+:STATE_W]),
          .m_rx_expect (rx_expect[i*SEQ_W+:SEQ_W]),
          .m_rx_nak    (rx_nak[i]),
          .m_far_valid (far_valid[i]),
          .m_far_ack   (far_ack[i*SEQ_W+:SEQ_W]),
          .m_far_nak   (far_nak[i]),
          .s_tx_limit  (tx_limit[i]),
          .s_force_down(any_down),
          .s_hold      (s_hold),
          .s_plane_seen(plane_seen),
          .m_down      (m_link_down[i]),
          .m_crc_err   (m_link_crc_err[i]),
          .m_empty     (rx_empty[i])
      );
    end
  endgenerate

  // Empty bits, per receive lane. The take counts of a receive lane come
  // straight from its receiver's register, which holds 0 while the lane is
  // not up and until the first frame of the session.
  lpps_reset_reg u_empty_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(empty_rst_n)
  );

  always @(posedge clk) begin
    if (!empty_rst_n) begin
      lane_empty_reg <= {NP{1'b0}};
    end else begin
      lane_empty_reg <= m_lane_up & ((lane_empty_reg & ~live_valid) | (live_empty & live_valid));
    end
  end

  generate
    for (i = 0; i < NP; i = i + 1) begin : g_take
      wire [TAKE_W-1:0] lane_take;

      assign lane_take = live_take[i*TAKE_W+:TAKE_W];
      assign m_xp_take[i*ROW_TAKE_W+:ROW_TAKE_W] = lane_take[ROW_TAKE_W-1:0];

      // A build with fewer ports has no counts for the upper outputs
      if (ROW_TAKE_W < TAKE_W) begin : g_upper
        wire [TAKE_W-ROW_TAKE_W-1:0] unused_take;
        assign unused_take = lane_take[TAKE_W-1:ROW_TAKE_W];
      end
    end
  endgenerate

  // Drained term of the plane, registered once: every transmit lane
  // acknowledged, every receive lane empty with no beat on its way to a
  // gearbox, and the latest empty bit of every receive lane set
  always @(posedge clk) begin
    if (!empty_rst_n) begin
      plane_empty_reg <= 1'b0;
    end else begin
      plane_empty_reg <= (&tx_acked) && (&rx_empty) && !(|m_pout_valid) && (&lane_empty_reg);
    end
  end

  assign m_plane_empty = plane_empty_reg;

endmodule
