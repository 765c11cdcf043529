// Resequencer and egress port for one output
`include "lpps_defs.vh"

// Completed packets are kept per (plane, source, class) in arrival order, and
// each flow (source, class) is released strictly in sequence order from the
// heads of its four plane lists. A scheduler picks one ready packet per cycle
// by class DWRR and input round robin, and the readout walks its cell links
// into the AXI4-Stream master, returning pool space as each cell is read.
module lpps_reseq #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter EBUF_CELLS  = `LPPS_EBUF_CELLS,
    parameter PORT_INDEX  = 0,
    parameter EBUF_AW     = $clog2(EBUF_CELLS)
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0] cfg_weight,

    input wire                     s_done_valid,
    input wire [`LPPS_PLANE_W-1:0] s_done_plane,
    input wire [ `LPPS_PORT_W-1:0] s_done_src,
    input wire [`LPPS_CLASS_W-1:0] s_done_class,
    input wire [  `LPPS_SEQ_W-1:0] s_done_seq,
    input wire [      EBUF_AW-1:0] s_done_head,
    input wire [  `LPPS_LEN_W-1:0] s_done_len,
    input wire [ `LPPS_BCNT_W-1:0] s_done_bcnt,
    input wire                     s_done_err,

    output wire                    m_rd_valid,
    input  wire                    m_rd_ready,
    output wire [     EBUF_AW-1:0] m_rd_addr,
    input  wire [     EBUF_AW-1:0] s_rd_next,
    input  wire                    s_rd_data_valid,
    input  wire [`LPPS_CELL_W-1:0] s_rd_data,
    input  wire                    s_rd_data_err,

    output wire                         m_axis_tvalid,
    input  wire                         m_axis_tready,
    output wire [     `LPPS_CELL_W-1:0] m_axis_tdata,
    output wire [     `LPPS_KEEP_W-1:0] m_axis_tkeep,
    output wire                         m_axis_tlast,
    output wire [`LPPS_TUSER_OUT_W-1:0] m_axis_tuser,
    input  wire [      NUM_CLASSES-1:0] s_xoff,

    output wire                     m_ret_valid,
    output wire [`LPPS_CLASS_W-1:0] m_ret_class,
    output wire [`LPPS_PLANE_W-1:0] m_ret_plane
);

  localparam NUM_FLOWS = NUM_PORTS * NUM_CLASSES;

  wire [            NUM_FLOWS-1:0] flow_ready;
  wire [NUM_FLOWS*`LPPS_LEN_W-1:0] flow_len;
  wire                             pick_space;
  wire                             pick_valid;
  wire [            NUM_FLOWS-1:0] pick_flow;
  wire [         `LPPS_PORT_W-1:0] pick_src;
  wire [        `LPPS_CLASS_W-1:0] pick_class;
  wire [        `LPPS_PLANE_W-1:0] pick_plane;
  wire [              EBUF_AW-1:0] pick_head;
  wire [          `LPPS_LEN_W-1:0] pick_len;
  wire [         `LPPS_BCNT_W-1:0] pick_bcnt;
  wire                             pick_err;

  lpps_reseq_lists #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_PLANES (NUM_PLANES),
      .NUM_CLASSES(NUM_CLASSES),
      .EBUF_CELLS (EBUF_CELLS),
      .EBUF_AW    (EBUF_AW)
  ) u_lists (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_done_valid(s_done_valid),
      .s_done_plane(s_done_plane),
      .s_done_src  (s_done_src),
      .s_done_class(s_done_class),
      .s_done_seq  (s_done_seq),
      .s_done_head (s_done_head),
      .s_done_len  (s_done_len),
      .s_done_bcnt (s_done_bcnt),
      .s_done_err  (s_done_err),
      .m_ready     (flow_ready),
      .m_flow_len  (flow_len),
      .s_pick_valid(pick_valid),
      .s_pick_flow (pick_flow),
      .m_pick_plane(pick_plane),
      .m_pick_head (pick_head),
      .m_pick_len  (pick_len),
      .m_pick_bcnt (pick_bcnt),
      .m_pick_err  (pick_err)
  );

  lpps_reseq_sched #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_weight  (cfg_weight),
      .s_xoff      (s_xoff),
      .s_ready     (flow_ready),
      .s_space     (pick_space),
      .m_pick_valid(pick_valid),
      .m_pick_flow (pick_flow),
      .m_pick_src  (pick_src),
      .m_pick_class(pick_class),
      .s_flow_len  (flow_len)
  );

  lpps_reseq_out #(
      .EBUF_AW(EBUF_AW)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_pick_valid   (pick_valid),
      .s_pick_ready   (pick_space),
      .s_pick_head    (pick_head),
      .s_pick_len     (pick_len),
      .s_pick_bcnt    (pick_bcnt),
      .s_pick_err     (pick_err),
      .s_pick_src     (pick_src),
      .s_pick_class   (pick_class),
      .s_pick_plane   (pick_plane),
      .m_rd_valid     (m_rd_valid),
      .m_rd_ready     (m_rd_ready),
      .m_rd_addr      (m_rd_addr),
      .s_rd_next      (s_rd_next),
      .s_rd_data_valid(s_rd_data_valid),
      .s_rd_data      (s_rd_data),
      .s_rd_data_err  (s_rd_data_err),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .m_ret_valid    (m_ret_valid),
      .m_ret_class    (m_ret_class),
      .m_ret_plane    (m_ret_plane)
  );

endmodule
