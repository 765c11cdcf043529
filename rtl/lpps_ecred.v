// Egress credit arbiter for one output
`include "lpps_defs.vh"

module lpps_ecred #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter EBUF_CELLS  = `LPPS_EBUF_CELLS,
    parameter LMAX        = `LPPS_LMAX
) (
    input  wire                                    clk,
    input  wire                                    rst_n,

    input  wire [NUM_CLASSES*`LPPS_CNT_W-1:0]      cfg_pool_size,
    input  wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0]   cfg_weight,

    input  wire [NUM_PORTS-1:0]                    s_req_valid,
    input  wire [NUM_PORTS*`LPPS_CLASS_W-1:0]      s_req_class,
    input  wire [NUM_PORTS*`LPPS_LEN_W-1:0]        s_req_len,
    input  wire [NUM_PORTS*`LPPS_PLANE_W-1:0]      s_req_plane,

    output wire [NUM_CLASSES-1:0]                  m_grant_valid,
    output wire [NUM_CLASSES*`LPPS_PORT_W-1:0]     m_grant_input,

    input  wire                                    s_ret_valid,
    input  wire [`LPPS_CLASS_W-1:0]                s_ret_class,
    input  wire [`LPPS_PLANE_W-1:0]                s_ret_plane
);

endmodule
