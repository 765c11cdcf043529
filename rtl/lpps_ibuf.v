// Per-input shared cell buffer
`include "lpps_defs.vh"

module lpps_ibuf #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter IBUF_CELLS  = `LPPS_IBUF_CELLS,
    parameter LMAX        = `LPPS_LMAX,
    parameter PORT_INDEX  = 0,
    parameter IBUF_AW     = $clog2(IBUF_CELLS),
    parameter NUM_VOQS    = NUM_PLANES * NUM_PORTS * NUM_CLASSES
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire                                   s_cell_valid,
    output wire                                   s_cell_ready,
    input  wire [`LPPS_CELL_W-1:0]                s_cell_data,
    input  wire                                   s_cell_first,
    input  wire                                   s_cell_last,
    input  wire [`LPPS_PORT_W-1:0]                s_cell_dest,
    input  wire [`LPPS_CLASS_W-1:0]               s_cell_class,
    input  wire [`LPPS_LEN_W-1:0]                 s_cell_len,
    input  wire [`LPPS_BCNT_W-1:0]                s_cell_bcnt,
    input  wire                                   s_cell_err,

    output wire                                   m_buf_ready,
    output wire                                   m_leave_valid,
    output wire [`LPPS_PORT_W-1:0]                m_leave_dest,
    output wire [`LPPS_CLASS_W-1:0]               m_leave_class,
    output wire                                   m_free_valid,

    output wire                                   m_disp_valid,
    input  wire                                   m_disp_ready,
    output wire [`LPPS_PORT_W-1:0]                m_disp_dest,
    output wire [`LPPS_CLASS_W-1:0]               m_disp_class,
    output wire [`LPPS_LEN_W-1:0]                 m_disp_len,
    output wire [IBUF_AW-1:0]                     m_disp_tag,
    input  wire                                   s_disp_valid,
    input  wire [`LPPS_PORT_W-1:0]                s_disp_dest,
    input  wire [`LPPS_CLASS_W-1:0]               s_disp_class,
    input  wire [`LPPS_PLANE_W-1:0]               s_disp_plane,
    input  wire [`LPPS_SEQ_W-1:0]                 s_disp_seq,
    input  wire [IBUF_AW-1:0]                     s_disp_tag,

    output wire                                   m_req_valid,
    output wire [`LPPS_PORT_W-1:0]                m_req_dest,
    output wire [`LPPS_CLASS_W-1:0]               m_req_class,
    output wire [`LPPS_LEN_W-1:0]                 m_req_len,
    output wire [`LPPS_PLANE_W-1:0]               m_req_plane,
    input  wire [NUM_PORTS*NUM_CLASSES-1:0]       s_grant,

    output wire [NUM_VOQS-1:0]                    m_voq_ready,
    output wire [NUM_VOQS*`LPPS_CNT_W-1:0]        m_voq_cells,
    input  wire [NUM_PLANES-1:0]                  s_sched_valid,
    input  wire [NUM_PLANES*`LPPS_PORT_W-1:0]     s_sched_dest,
    input  wire [NUM_PLANES*`LPPS_CLASS_W-1:0]    s_sched_class,

    output wire [NUM_PLANES-1:0]                  m_plane_valid,
    output wire [NUM_PLANES-1:0]                  m_plane_sop,
    output wire [NUM_PLANES*`LPPS_BEAT_W-1:0]     m_plane_data,
    output wire [NUM_PLANES*`LPPS_HDR_W-1:0]      m_plane_hdr
);

endmodule
