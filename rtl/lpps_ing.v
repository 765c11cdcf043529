// Ingress port
`include "lpps_defs.vh"

module lpps_ing #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter IBUF_CELLS  = `LPPS_IBUF_CELLS,
    parameter LMAX        = `LPPS_LMAX,
    parameter PORT_INDEX  = 0
) (
    input  wire                                  clk,
    input  wire                                  rst_n,

    input  wire                                  s_axis_tvalid,
    output wire                                  s_axis_tready,
    input  wire [`LPPS_CELL_W-1:0]               s_axis_tdata,
    input  wire [`LPPS_KEEP_W-1:0]               s_axis_tkeep,
    input  wire                                  s_axis_tlast,
    input  wire [`LPPS_TUSER_IN_W-1:0]           s_axis_tuser,
    output wire [NUM_CLASSES-1:0]                s_pause,

    output wire                                  m_cell_valid,
    input  wire                                  m_cell_ready,
    output wire [`LPPS_CELL_W-1:0]               m_cell_data,
    output wire                                  m_cell_first,
    output wire                                  m_cell_last,
    output wire [`LPPS_PORT_W-1:0]               m_cell_dest,
    output wire [`LPPS_CLASS_W-1:0]              m_cell_class,
    output wire [`LPPS_LEN_W-1:0]                m_cell_len,
    output wire [`LPPS_BCNT_W-1:0]               m_cell_bcnt,
    output wire                                  m_cell_err,

    input  wire                                  s_buf_ready,
    input  wire                                  s_leave_valid,
    input  wire [`LPPS_PORT_W-1:0]               s_leave_dest,
    input  wire [`LPPS_CLASS_W-1:0]              s_leave_class,
    input  wire                                  s_free_valid,

    input  wire [NUM_CLASSES-1:0]                cfg_lossless,
    input  wire [NUM_CLASSES*`LPPS_ALPHA_W-1:0]  cfg_alpha,
    input  wire [NUM_CLASSES*`LPPS_CNT_W-1:0]    cfg_headroom,

    output wire                                  m_drop_valid,
    output wire [`LPPS_CLASS_W-1:0]              m_drop_class,
    output wire                                  m_malformed_valid,
    output wire                                  m_lenerr_valid
);

endmodule
