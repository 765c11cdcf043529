// Buffered-crosspoint switching plane
`include "lpps_defs.vh"

module lpps_plane #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter PLANE_INDEX = 0
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [`LPPS_PHASE_W-1:0]             slot_phase,

    input  wire [NUM_PORTS-1:0]                 s_valid,
    input  wire [NUM_PORTS-1:0]                 s_sop,
    input  wire [NUM_PORTS*`LPPS_BEAT_W-1:0]    s_data,
    input  wire [NUM_PORTS*`LPPS_HDR_W-1:0]     s_hdr,

    output wire [NUM_PORTS*NUM_PORTS-1:0]       m_credit,

    output wire [NUM_PORTS-1:0]                 m_valid,
    output wire [NUM_PORTS-1:0]                 m_sop,
    output wire [NUM_PORTS*`LPPS_BEAT_W-1:0]    m_data,
    output wire [NUM_PORTS*`LPPS_HDR_W-1:0]     m_hdr,

    output wire                                 m_empty
);

endmodule
