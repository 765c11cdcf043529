// Port die of the die build
//
// The port side of the switch core with one lane pair per (port, plane)
// toward the plane dies. The lanes of each plane and their glue sit in one
// lpps_port_die_plane, and the port side sees a plane only through its lane
// state, room, take counts and drained term.
`include "lpps_defs.vh"

module lpps_port_die #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter IBUF_CELLS  = `LPPS_IBUF_CELLS,
    parameter EBUF_CELLS  = `LPPS_EBUF_CELLS,
    parameter LMAX        = `LPPS_LMAX
) (
    input wire clk,
    input wire rst_n,

    // Ingress ports
    input  wire [                 NUM_PORTS-1:0] s_axis_tvalid,
    output wire [                 NUM_PORTS-1:0] s_axis_tready,
    input  wire [    NUM_PORTS*`LPPS_CELL_W-1:0] s_axis_tdata,
    input  wire [    NUM_PORTS*`LPPS_KEEP_W-1:0] s_axis_tkeep,
    input  wire [                 NUM_PORTS-1:0] s_axis_tlast,
    input  wire [NUM_PORTS*`LPPS_TUSER_IN_W-1:0] s_axis_tuser,
    output wire [     NUM_PORTS*NUM_CLASSES-1:0] s_pause,

    // Egress ports
    output wire [                  NUM_PORTS-1:0] m_axis_tvalid,
    input  wire [                  NUM_PORTS-1:0] m_axis_tready,
    output wire [     NUM_PORTS*`LPPS_CELL_W-1:0] m_axis_tdata,
    output wire [     NUM_PORTS*`LPPS_KEEP_W-1:0] m_axis_tkeep,
    output wire [                  NUM_PORTS-1:0] m_axis_tlast,
    output wire [NUM_PORTS*`LPPS_TUSER_OUT_W-1:0] m_axis_tuser,
    input  wire [      NUM_PORTS*NUM_CLASSES-1:0] m_xoff,

    // Register access
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    output wire irq,

    // Lanes, index plane*NUM_PORTS + port
    output wire [                  NUM_PLANES*NUM_PORTS-1:0] m_tx_valid,
    output wire [     NUM_PLANES*NUM_PORTS*`LPPS_BEAT_W-1:0] m_tx_data,
    output wire [NUM_PLANES*NUM_PORTS*`LPPS_LINK_SIDE_W-1:0] m_tx_side,
    input  wire [                  NUM_PLANES*NUM_PORTS-1:0] s_tx_phy_up,
    input  wire [                  NUM_PLANES*NUM_PORTS-1:0] s_rx_phy_up,
    input  wire [                  NUM_PLANES*NUM_PORTS-1:0] s_rx_valid,
    input  wire [     NUM_PLANES*NUM_PORTS*`LPPS_BEAT_W-1:0] s_rx_data,
    input  wire [NUM_PLANES*NUM_PORTS*`LPPS_LINK_SIDE_W-1:0] s_rx_side
);

  localparam NP = NUM_PORTS;
  localparam NK = NUM_PLANES;
  localparam COUNT_W = `LPPS_XP_COUNT_W;
  localparam ROW_W = NP * NP * COUNT_W;

  // Plane inputs and outputs, index plane*NP + port
  wire [             NK*NP-1:0] pin_valid;
  wire [             NK*NP-1:0] pin_sop;
  wire [NK*NP*`LPPS_BEAT_W-1:0] pin_data;
  wire [ NK*NP*`LPPS_HDR_W-1:0] pin_hdr;
  wire [             NK*NP-1:0] pout_valid;
  wire [             NK*NP-1:0] pout_sop;
  wire [NK*NP*`LPPS_BEAT_W-1:0] pout_data;
  wire [ NK*NP*`LPPS_HDR_W-1:0] pout_hdr;

  // Lane and plane state
  wire [  NK*NP*NP*COUNT_W-1:0] xp_take;
  wire [             NK*NP-1:0] lane_up;
  wire [             NK*NP-1:0] lane_room;
  wire [                NK-1:0] plane_avail;
  wire [                NK-1:0] plane_down;
  wire [                NK-1:0] plane_empty;
  wire [                NK-1:0] plane_hold;

  // Link events
  wire [             NK*NP-1:0] link_down;
  wire [             NK*NP-1:0] link_crc_err;
  wire [             NK*NP-1:0] link_nak;
  wire [             NK*NP-1:0] link_replay;
  wire [             NK*NP-1:0] link_ecc_corr;
  wire [             NK*NP-1:0] link_ecc_uncorr;
  wire [             NK*NP-1:0] link_ecc_fatal;

  wire [             NK*NP-1:0] tx_valid;

  genvar k;

  // Slices and registers
  lpps_port_side #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_PLANES (NUM_PLANES),
      .NUM_CLASSES(NUM_CLASSES),
      .IBUF_CELLS (IBUF_CELLS),
      .EBUF_CELLS (EBUF_CELLS),
      .LMAX       (LMAX),
      .DIE_BUILD  (1)
  ) u_port_side (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tuser     (s_axis_tuser),
      .s_pause          (s_pause),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tuser     (m_axis_tuser),
      .m_xoff           (m_xoff),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .m_pin_valid      (pin_valid),
      .m_pin_sop        (pin_sop),
      .m_pin_data       (pin_data),
      .m_pin_hdr        (pin_hdr),
      .s_pout_valid     (pout_valid),
      .s_pout_sop       (pout_sop),
      .s_pout_data      (pout_data),
      .s_pout_hdr       (pout_hdr),
      .s_xp_credit      ({(NK * NP * NP) {1'b0}}),
      .s_xp_take        (xp_take),
      .s_lane_up        (lane_up),
      .s_lane_room      (lane_room),
      .s_plane_avail    (plane_avail),
      .s_plane_down     (plane_down),
      .s_plane_empty    (plane_empty),
      .s_link_down      (link_down),
      .s_link_crc_err   (link_crc_err),
      .s_link_nak       (link_nak),
      .s_link_replay    (link_replay),
      .s_link_ecc_corr  (link_ecc_corr),
      .s_link_ecc_uncorr(link_ecc_uncorr),
      .s_link_ecc_fatal (link_ecc_fatal),
      .m_plane_hold     (plane_hold)
  );

  // The transmitters leave reset a cycle after the pin, so we mask their valid
  // with the pin itself to keep every lane quiet from the first reset cycle
  assign m_tx_valid = tx_valid & {(NK * NP) {rst_n}};

  // Lane pairs, one group per plane
  generate
    for (k = 0; k < NK; k = k + 1) begin : g_plane
      lpps_port_die_plane #(
          .NUM_PORTS  (NP),
          .PLANE_INDEX(k)
      ) u_lanes (
          .clk              (clk),
          .rst_n            (rst_n),
          .s_pin_valid      (pin_valid[k*NP+:NP]),
          .s_pin_sop        (pin_sop[k*NP+:NP]),
          .s_pin_data       (pin_data[k*NP*`LPPS_BEAT_W+:NP*`LPPS_BEAT_W]),
          .s_pin_hdr        (pin_hdr[k*NP*`LPPS_HDR_W+:NP*`LPPS_HDR_W]),
          .m_pout_valid     (pout_valid[k*NP+:NP]),
          .m_pout_sop       (pout_sop[k*NP+:NP]),
          .m_pout_data      (pout_data[k*NP*`LPPS_BEAT_W+:NP*`LPPS_BEAT_W]),
          .m_pout_hdr       (pout_hdr[k*NP*`LPPS_HDR_W+:NP*`LPPS_HDR_W]),
          .m_xp_take        (xp_take[k*ROW_W+:ROW_W]),
          .m_lane_up        (lane_up[k*NP+:NP]),
          .m_lane_room      (lane_room[k*NP+:NP]),
          .m_plane_avail    (plane_avail[k]),
          .m_plane_down     (plane_down[k]),
          .m_plane_empty    (plane_empty[k]),
          .m_link_down      (link_down[k*NP+:NP]),
          .m_link_crc_err   (link_crc_err[k*NP+:NP]),
          .m_link_nak       (link_nak[k*NP+:NP]),
          .m_link_replay    (link_replay[k*NP+:NP]),
          .m_link_ecc_corr  (link_ecc_corr[k*NP+:NP]),
          .m_link_ecc_uncorr(link_ecc_uncorr[k*NP+:NP]),
          .m_link_ecc_fatal (link_ecc_fatal[k*NP+:NP]),
          .s_tx_phy_up      (s_tx_phy_up[k*NP+:NP]),
          .m_tx_valid       (tx_valid[k*NP+:NP]),
          .m_tx_data        (m_tx_data[k*NP*`LPPS_BEAT_W+:NP*`LPPS_BEAT_W]),
          .m_tx_side        (m_tx_side[k*NP*`LPPS_LINK_SIDE_W+:NP*`LPPS_LINK_SIDE_W]),
          .s_rx_phy_up      (s_rx_phy_up[k*NP+:NP]),
          .s_rx_valid       (s_rx_valid[k*NP+:NP]),
          .s_rx_data        (s_rx_data[k*NP*`LPPS_BEAT_W+:NP*`LPPS_BEAT_W]),
          .s_rx_side        (s_rx_side[k*NP*`LPPS_LINK_SIDE_W+:NP*`LPPS_LINK_SIDE_W]),
          .s_hold           (plane_hold[k])
      );
    end
  endgenerate

endmodule
