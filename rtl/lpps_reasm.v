// Egress reassembly buffer for one output
`include "lpps_defs.vh"

module lpps_reasm #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter EBUF_CELLS  = `LPPS_EBUF_CELLS,
    parameter PORT_INDEX  = 0,
    parameter EBUF_AW     = $clog2(EBUF_CELLS)
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [`LPPS_PHASE_W-1:0]              slot_phase,

    input  wire [NUM_PLANES-1:0]                 s_valid,
    input  wire [NUM_PLANES-1:0]                 s_sop,
    input  wire [NUM_PLANES*`LPPS_BEAT_W-1:0]    s_data,
    input  wire [NUM_PLANES*`LPPS_HDR_W-1:0]     s_hdr,

    output wire                                  m_done_valid,
    output wire [`LPPS_PLANE_W-1:0]              m_done_plane,
    output wire [`LPPS_PORT_W-1:0]               m_done_src,
    output wire [`LPPS_CLASS_W-1:0]              m_done_class,
    output wire [`LPPS_SEQ_W-1:0]                m_done_seq,
    output wire [EBUF_AW-1:0]                    m_done_head,
    output wire [`LPPS_LEN_W-1:0]                m_done_len,
    output wire [`LPPS_BCNT_W-1:0]               m_done_bcnt,
    output wire                                  m_done_err,

    input  wire                                  s_rd_valid,
    output wire                                  s_rd_ready,
    input  wire [EBUF_AW-1:0]                    s_rd_addr,
    output wire [EBUF_AW-1:0]                    m_rd_next,
    output wire                                  m_rd_data_valid,
    output wire [`LPPS_CELL_W-1:0]               m_rd_data,
    output wire                                  m_rd_data_err
);

endmodule
