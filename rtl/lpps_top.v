// Lifford-PPS switch core top level, single die
`include "lpps_defs.vh"

module lpps_top #(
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

    output wire irq
);

  localparam NP = NUM_PORTS;
  localparam NK = NUM_PLANES;
  localparam COUNT_W = `LPPS_XP_COUNT_W;

  // Plane inputs, index plane*NP + input
  wire [             NK*NP-1:0] pin_valid;
  wire [             NK*NP-1:0] pin_sop;
  wire [NK*NP*`LPPS_BEAT_W-1:0] pin_data;
  wire [ NK*NP*`LPPS_HDR_W-1:0] pin_hdr;

  // Plane outputs, index plane*NP + output
  wire [             NK*NP-1:0] pout_valid;
  wire [             NK*NP-1:0] pout_sop;
  wire [NK*NP*`LPPS_BEAT_W-1:0] pout_data;
  wire [ NK*NP*`LPPS_HDR_W-1:0] pout_hdr;

  // Crosspoint credits, index plane*NP*NP + input*NP + output
  wire [          NK*NP*NP-1:0] xp_credit;
  wire [                NK-1:0] plane_empty;

  // Only the die build holds a plane
  wire [                NK-1:0] unused_plane_hold;

  genvar k;

  // Slices and registers
  lpps_port_side #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_PLANES (NUM_PLANES),
      .NUM_CLASSES(NUM_CLASSES),
      .IBUF_CELLS (IBUF_CELLS),
      .EBUF_CELLS (EBUF_CELLS),
      .LMAX       (LMAX),
      .DIE_BUILD  (0)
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
      .s_xp_credit      (xp_credit),
      .s_xp_take        ({(NK * NP) {{(NP * COUNT_W) {1'b0}}}}),
      .s_lane_up        ({(NK * NP) {1'b1}}),
      .s_lane_room      ({(NK * NP) {1'b1}}),
      .s_plane_avail    ({NK{1'b1}}),
      .s_plane_down     ({NK{1'b0}}),
      .s_plane_empty    (plane_empty),
      .s_link_down      ({(NK * NP) {1'b0}}),
      .s_link_crc_err   ({(NK * NP) {1'b0}}),
      .s_link_nak       ({(NK * NP) {1'b0}}),
      .s_link_replay    ({(NK * NP) {1'b0}}),
      .s_link_ecc_corr  ({(NK * NP) {1'b0}}),
      .s_link_ecc_uncorr({(NK * NP) {1'b0}}),
      .s_link_ecc_fatal ({(NK * NP) {1'b0}}),
      .m_plane_hold     (unused_plane_hold)
  );

  // Switching planes
  generate
    for (k = 0; k < NK; k = k + 1) begin : g_plane
      // The single-die planes have two-cell crosspoints, no flush and no
      // lane room, and their take counts and error strobes stay open.
      wire [NP*NP*`LPPS_XP_COUNT_W-1:0] unused_take;
      wire [                  3*NP-1:0] unused_ecc;

      wire                              plane_rst_n;

      lpps_reset_reg u_plane_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .unit_rst_n(plane_rst_n)
      );

      lpps_plane #(
          .NUM_PORTS  (NP),
          .PLANE_INDEX(k),
          .XP_CELLS   (`LPPS_XP_CELLS_SINGLE)
      ) u_plane (
          .clk         (clk),
          .rst_n       (plane_rst_n),
          .s_flush     (1'b0),
          .s_valid     (pin_valid[k*NP+:NP]),
          .s_sop       (pin_sop[k*NP+:NP]),
          .s_data      (pin_data[k*NP*`LPPS_BEAT_W+:NP*`LPPS_BEAT_W]),
          .s_hdr       (pin_hdr[k*NP*`LPPS_HDR_W+:NP*`LPPS_HDR_W]),
          .m_credit    (xp_credit[k*NP*NP+:NP*NP]),
          .m_take      (unused_take),
          .s_out_room  ({NP{1'b1}}),
          .m_valid     (pout_valid[k*NP+:NP]),
          .m_sop       (pout_sop[k*NP+:NP]),
          .m_data      (pout_data[k*NP*`LPPS_BEAT_W+:NP*`LPPS_BEAT_W]),
          .m_hdr       (pout_hdr[k*NP*`LPPS_HDR_W+:NP*`LPPS_HDR_W]),
          .m_empty     (plane_empty[k]),
          .m_ecc_corr  (unused_ecc[0+:NP]),
          .m_ecc_uncorr(unused_ecc[NP+:NP]),
          .m_ecc_fatal (unused_ecc[2*NP+:NP])
      );
    end
  endgenerate

endmodule
