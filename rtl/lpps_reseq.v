// Resequencer and egress port for one output
`include "lpps_defs.vh"

module lpps_reseq #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter EBUF_CELLS  = `LPPS_EBUF_CELLS,
    parameter PORT_INDEX  = 0,
    parameter EBUF_AW     = $clog2(EBUF_CELLS)
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0]  cfg_weight,

    input  wire                                   s_done_valid,
    input  wire [`LPPS_PLANE_W-1:0]               s_done_plane,
    input  wire [`LPPS_PORT_W-1:0]                s_done_src,
    input  wire [`LPPS_CLASS_W-1:0]               s_done_class,
    input  wire [`LPPS_SEQ_W-1:0]                 s_done_seq,
    input  wire [EBUF_AW-1:0]                     s_done_head,
    input  wire [`LPPS_LEN_W-1:0]                 s_done_len,
    input  wire [`LPPS_BCNT_W-1:0]                s_done_bcnt,
    input  wire                                   s_done_err,

    output wire                                   m_rd_valid,
    input  wire                                   m_rd_ready,
    output wire [EBUF_AW-1:0]                     m_rd_addr,
    input  wire [EBUF_AW-1:0]                     s_rd_next,
    input  wire                                   s_rd_data_valid,
    input  wire [`LPPS_CELL_W-1:0]                s_rd_data,
    input  wire                                   s_rd_data_err,

    output wire                                   m_axis_tvalid,
    input  wire                                   m_axis_tready,
    output wire [`LPPS_CELL_W-1:0]                m_axis_tdata,
    output wire [`LPPS_KEEP_W-1:0]                m_axis_tkeep,
    output wire                                   m_axis_tlast,
    output wire [`LPPS_TUSER_OUT_W-1:0]           m_axis_tuser,
    input  wire [NUM_CLASSES-1:0]                 s_xoff,

    output wire                                   m_ret_valid,
    output wire [`LPPS_CLASS_W-1:0]               m_ret_class,
    output wire [`LPPS_PLANE_W-1:0]               m_ret_plane
);

endmodule
