// Credit-based plane dispatcher
`include "lpps_defs.vh"

module lpps_disp #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter LMAX        = `LPPS_LMAX,
    parameter TAG_W       = 11
) (
    input  wire                       clk,
    input  wire                       rst_n,

    input  wire [NUM_PLANES-1:0]      cfg_plane_enable,

    input  wire                       s_req_valid,
    output wire                       s_req_ready,
    input  wire [`LPPS_PORT_W-1:0]    s_req_dest,
    input  wire [`LPPS_CLASS_W-1:0]   s_req_class,
    input  wire [`LPPS_LEN_W-1:0]     s_req_len,
    input  wire [TAG_W-1:0]           s_req_tag,

    output wire                       m_res_valid,
    output wire [`LPPS_PORT_W-1:0]    m_res_dest,
    output wire [`LPPS_CLASS_W-1:0]   m_res_class,
    output wire [`LPPS_PLANE_W-1:0]   m_res_plane,
    output wire [`LPPS_SEQ_W-1:0]     m_res_seq,
    output wire [TAG_W-1:0]           m_res_tag
);

endmodule
