// Input scheduler for one input and one plane
`include "lpps_defs.vh"

module lpps_isch #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter PLANE_INDEX = 0
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire [`LPPS_PHASE_W-1:0]                slot_phase,

    input  wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0]   cfg_weight,

    input  wire [NUM_PORTS*NUM_CLASSES-1:0]        s_voq_ready,
    input  wire [NUM_PORTS*NUM_CLASSES*`LPPS_CNT_W-1:0] s_voq_cells,
    input  wire [NUM_PORTS-1:0]                    s_credit,

    output wire                                    m_sched_valid,
    output wire [`LPPS_PORT_W-1:0]                 m_sched_dest,
    output wire [`LPPS_CLASS_W-1:0]                m_sched_class
);

endmodule
