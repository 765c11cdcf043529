// APB4 register block
`include "lpps_defs.vh"

module lpps_csr #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter EBUF_CELLS  = `LPPS_EBUF_CELLS,
    parameter LMAX        = `LPPS_LMAX
) (
    input  wire                                    clk,
    input  wire                                    rst_n,

    input  wire                                    s_apb_psel,
    input  wire                                    s_apb_penable,
    input  wire                                    s_apb_pwrite,
    input  wire [11:0]                             s_apb_paddr,
    input  wire [31:0]                             s_apb_pwdata,
    input  wire [3:0]                              s_apb_pstrb,
    input  wire [2:0]                              s_apb_pprot,
    output wire [31:0]                             s_apb_prdata,
    output wire                                    s_apb_pready,
    output wire                                    s_apb_pslverr,

    output wire [NUM_PLANES-1:0]                   cfg_plane_enable,
    output wire [NUM_CLASSES*`LPPS_CNT_W-1:0]      cfg_pool_size,
    output wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0]   cfg_isch_weight,
    output wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0]   cfg_reseq_weight,
    output wire [NUM_CLASSES-1:0]                  cfg_lossless,
    output wire [NUM_CLASSES*`LPPS_ALPHA_W-1:0]    cfg_alpha,
    output wire [NUM_CLASSES*`LPPS_CNT_W-1:0]      cfg_headroom,

    input  wire [NUM_PLANES-1:0]                   s_plane_empty,
    input  wire [NUM_PORTS-1:0]                    s_drop_valid,
    input  wire [NUM_PORTS*`LPPS_CLASS_W-1:0]      s_drop_class,
    input  wire [NUM_PORTS-1:0]                    s_malformed_valid,
    input  wire [NUM_PORTS-1:0]                    s_lenerr_valid,

    output wire                                    irq
);

endmodule
