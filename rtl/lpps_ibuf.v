// Per-input shared cell buffer
//
// Cells are written one per cycle into two single-port banks and chained per
// packet, and each stored packet is offered to the dispatcher. The dispatched
// copy is appended to its flow list, which the egress credit requester walks
// in sequence order, and to its VOQ, which the plane schedulers read from.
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
    input wire clk,
    input wire rst_n,

    input  wire                     s_cell_valid,
    output wire                     s_cell_ready,
    input  wire [ `LPPS_CELL_W-1:0] s_cell_data,
    input  wire                     s_cell_first,
    input  wire                     s_cell_last,
    input  wire [ `LPPS_PORT_W-1:0] s_cell_dest,
    input  wire [`LPPS_CLASS_W-1:0] s_cell_class,
    input  wire [  `LPPS_LEN_W-1:0] s_cell_len,
    input  wire [ `LPPS_BCNT_W-1:0] s_cell_bcnt,
    input  wire                     s_cell_err,

    output wire                     m_buf_ready,
    output wire                     m_leave_valid,
    output wire [ `LPPS_PORT_W-1:0] m_leave_dest,
    output wire [`LPPS_CLASS_W-1:0] m_leave_class,
    output wire                     m_free_valid,

    output wire                     m_disp_valid,
    input  wire                     m_disp_ready,
    output wire [ `LPPS_PORT_W-1:0] m_disp_dest,
    output wire [`LPPS_CLASS_W-1:0] m_disp_class,
    output wire [  `LPPS_LEN_W-1:0] m_disp_len,
    output wire [      IBUF_AW-1:0] m_disp_tag,
    input  wire                     s_disp_valid,
    input  wire [ `LPPS_PORT_W-1:0] s_disp_dest,
    input  wire [`LPPS_CLASS_W-1:0] s_disp_class,
    input  wire [`LPPS_PLANE_W-1:0] s_disp_plane,
    input  wire [  `LPPS_SEQ_W-1:0] s_disp_seq,
    input  wire [      IBUF_AW-1:0] s_disp_tag,

    output wire                             m_req_valid,
    output wire [         `LPPS_PORT_W-1:0] m_req_dest,
    output wire [        `LPPS_CLASS_W-1:0] m_req_class,
    output wire [          `LPPS_LEN_W-1:0] m_req_len,
    output wire [        `LPPS_PLANE_W-1:0] m_req_plane,
    input  wire [NUM_PORTS*NUM_CLASSES-1:0] s_grant,

    output wire [                NUM_VOQS-1:0] m_voq_ready,
    output wire [    NUM_VOQS*`LPPS_CNT_W-1:0] m_voq_cells,
    input  wire [              NUM_PLANES-1:0] s_sched_valid,
    input  wire [ NUM_PLANES*`LPPS_PORT_W-1:0] s_sched_dest,
    input  wire [NUM_PLANES*`LPPS_CLASS_W-1:0] s_sched_class,

    output wire [             NUM_PLANES-1:0] m_plane_valid,
    output wire [             NUM_PLANES-1:0] m_plane_sop,
    output wire [NUM_PLANES*`LPPS_BEAT_W-1:0] m_plane_data,
    output wire [ NUM_PLANES*`LPPS_HDR_W-1:0] m_plane_hdr
);

  localparam PORT_W = `LPPS_PORT_W;
  localparam PLANE_W = `LPPS_PLANE_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam LEN_W = `LPPS_LEN_W;
  localparam SEQ_W = `LPPS_SEQ_W;
  localparam BCNT_W = `LPPS_BCNT_W;
  localparam NUM_FLOWS = NUM_PORTS * NUM_CLASSES;
  localparam ERR_CNT_W = 16;

  // Write side to cell store
  wire                         store_valid;
  wire                         store_accept;
  wire [`LPPS_CELL_CODE_W-1:0] store_code;
  wire                         store_link;
  wire [          IBUF_AW-1:0] store_link_from;
  wire [          IBUF_AW-1:0] store_cell;

  // Dispatch result, appended to the lists
  wire                         append_valid;
  wire [          PLANE_W-1:0] append_plane;
  wire [           PORT_W-1:0] append_dest;
  wire [          CLASS_W-1:0] append_class;
  wire [            SEQ_W-1:0] append_seq;
  wire [          IBUF_AW-1:0] append_desc;
  wire [          IBUF_AW-1:0] append_cell;
  wire [            LEN_W-1:0] append_len;
  wire [           BCNT_W-1:0] append_bcnt;
  wire                         append_err;
  wire [           PORT_W-1:0] append_fanout;

  // Decision read
  wire                         read_valid;
  wire [          PLANE_W-1:0] read_plane;
  wire [           PORT_W-1:0] read_dest;
  wire [          CLASS_W-1:0] read_class;
  wire [          IBUF_AW-1:0] read_cell;
  wire                         read_link;
  wire [            SEQ_W-1:0] read_seq;
  wire [            LEN_W-1:0] read_len;
  wire [           BCNT_W-1:0] read_bcnt;
  wire                         read_first;
  wire                         read_last;
  wire                         read_err;
  wire [          IBUF_AW-1:0] read_desc;
  wire [           PORT_W-1:0] read_fanout;
  wire [     `LPPS_CELL_W-1:0] read_data;
  wire                         read_err_single;
  wire                         read_err_double;
  wire [          IBUF_AW-1:0] read_next;

  // Returns to the pools
  wire [          IBUF_AW-1:0] free_cell;
  wire                         desc_free_valid;
  wire [          IBUF_AW-1:0] desc_free;

  // Flow state
  wire [  NUM_FLOWS*SEQ_W-1:0] frontier;

  // Status and errors
  wire                         pool_ready;
  wire                         desc_ready;
  wire                         store_err_single;
  wire                         store_err_double;
  wire                         desc_err_single;
  wire                         desc_err_double;
  wire                         flow_err_single;
  wire                         flow_err_double;
  wire                         voq_err_single;
  wire                         voq_err_double;
  wire                         table_err_single;
  wire                         table_err_double;

  reg                          buf_ready_reg;
  reg  [        ERR_CNT_W-1:0] cell_corrected_reg;
  reg  [        ERR_CNT_W-1:0] cell_uncorrected_reg;
  reg  [        ERR_CNT_W-1:0] table_corrected_reg;
  reg  [        ERR_CNT_W-1:0] table_uncorrected_reg;

  // Ingress cells and dispatch offer
  lpps_ibuf_write #(
      .IBUF_CELLS(IBUF_CELLS),
      .IBUF_AW   (IBUF_AW)
  ) u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .buf_ready        (buf_ready_reg),
      .s_cell_valid     (s_cell_valid),
      .s_cell_ready     (s_cell_ready),
      .s_cell_data      (s_cell_data),
      .s_cell_first     (s_cell_first),
      .s_cell_last      (s_cell_last),
      .s_cell_dest      (s_cell_dest),
      .s_cell_class     (s_cell_class),
      .s_cell_len       (s_cell_len),
      .s_cell_bcnt      (s_cell_bcnt),
      .s_cell_err       (s_cell_err),
      .m_store_valid    (store_valid),
      .m_store_accept   (store_accept),
      .m_store_code     (store_code),
      .m_store_link     (store_link),
      .m_store_link_from(store_link_from),
      .m_store_cell     (store_cell),
      .m_disp_valid     (m_disp_valid),
      .m_disp_ready     (m_disp_ready),
      .m_disp_dest      (m_disp_dest),
      .m_disp_class     (m_disp_class),
      .m_disp_len       (m_disp_len),
      .m_disp_tag       (m_disp_tag),
      .s_disp_valid     (s_disp_valid),
      .s_disp_dest      (s_disp_dest),
      .s_disp_class     (s_disp_class),
      .s_disp_plane     (s_disp_plane),
      .s_disp_seq       (s_disp_seq),
      .s_disp_tag       (s_disp_tag),
      .m_append_valid   (append_valid),
      .m_append_plane   (append_plane),
      .m_append_dest    (append_dest),
      .m_append_class   (append_class),
      .m_append_seq     (append_seq),
      .m_append_desc    (append_desc),
      .m_append_cell    (append_cell),
      .m_append_len     (append_len),
      .m_append_bcnt    (append_bcnt),
      .m_append_err     (append_err),
      .m_append_fanout  (append_fanout),
      .s_desc_free_valid(desc_free_valid),
      .s_desc_free      (desc_free),
      .desc_ready       (desc_ready),
      .desc_err_single  (desc_err_single),
      .desc_err_double  (desc_err_double)
  );

  // Cells, cell links and bank free pools
  lpps_ibuf_cell_store #(
      .IBUF_CELLS(IBUF_CELLS),
      .IBUF_AW   (IBUF_AW)
  ) u_cell_store (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_write_valid    (store_valid),
      .s_write_accept   (store_accept),
      .s_write_code     (store_code),
      .s_write_link     (store_link),
      .s_write_link_from(store_link_from),
      .m_write_cell     (store_cell),
      .s_read_valid     (read_valid),
      .s_read_cell      (read_cell),
      .s_read_link      (read_link),
      .m_read_data      (read_data),
      .m_read_err_single(read_err_single),
      .m_read_err_double(read_err_double),
      .m_read_next      (read_next),
      .s_free_valid     (m_free_valid),
      .s_free_cell      (free_cell),
      .pool_ready       (pool_ready),
      .table_err_single (store_err_single),
      .table_err_double (store_err_double)
  );

  // Flow lists and credit requests
  lpps_ibuf_request #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .IBUF_CELLS (IBUF_CELLS),
      .IBUF_AW    (IBUF_AW)
  ) u_request (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_append_valid (append_valid),
      .s_append_dest  (append_dest),
      .s_append_class (append_class),
      .s_append_plane (append_plane),
      .s_append_desc  (append_desc),
      .s_append_len   (append_len),
      .m_req_valid    (m_req_valid),
      .m_req_dest     (m_req_dest),
      .m_req_class    (m_req_class),
      .m_req_len      (m_req_len),
      .m_req_plane    (m_req_plane),
      .s_grant        (s_grant),
      .m_frontier     (frontier),
      .link_err_single(flow_err_single),
      .link_err_double(flow_err_double)
  );

  // VOQ lists and decisions
  lpps_ibuf_voq #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_PLANES (NUM_PLANES),
      .NUM_CLASSES(NUM_CLASSES),
      .IBUF_CELLS (IBUF_CELLS),
      .IBUF_AW    (IBUF_AW)
  ) u_voq (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_append_valid (append_valid),
      .s_append_plane (append_plane),
      .s_append_dest  (append_dest),
      .s_append_class (append_class),
      .s_append_seq   (append_seq),
      .s_append_desc  (append_desc),
      .s_append_cell  (append_cell),
      .s_append_len   (append_len),
      .s_append_bcnt  (append_bcnt),
      .s_append_err   (append_err),
      .s_append_fanout(append_fanout),
      .s_grant        (s_grant),
      .s_frontier     (frontier),
      .m_voq_ready    (m_voq_ready),
      .m_voq_cells    (m_voq_cells),
      .s_sched_valid  (s_sched_valid),
      .s_sched_dest   (s_sched_dest),
      .s_sched_class  (s_sched_class),
      .m_read_valid   (read_valid),
      .m_read_plane   (read_plane),
      .m_read_dest    (read_dest),
      .m_read_class   (read_class),
      .m_read_cell    (read_cell),
      .m_read_link    (read_link),
      .m_read_seq     (read_seq),
      .m_read_len     (read_len),
      .m_read_bcnt    (read_bcnt),
      .m_read_first   (read_first),
      .m_read_last    (read_last),
      .m_read_err     (read_err),
      .m_read_desc    (read_desc),
      .m_read_fanout  (read_fanout),
      .s_read_next    (read_next),
      .s_read_bad     (read_err_double),
      .link_err_single(voq_err_single),
      .link_err_double(voq_err_double)
  );

  // Read pipeline and plane ports
  lpps_ibuf_read #(
      .NUM_PLANES(NUM_PLANES),
      .IBUF_CELLS(IBUF_CELLS),
      .IBUF_AW   (IBUF_AW),
      .PORT_INDEX(PORT_INDEX)
  ) u_read (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_read_valid     (read_valid),
      .s_read_plane     (read_plane),
      .s_read_dest      (read_dest),
      .s_read_class     (read_class),
      .s_read_cell      (read_cell),
      .s_read_seq       (read_seq),
      .s_read_len       (read_len),
      .s_read_bcnt      (read_bcnt),
      .s_read_first     (read_first),
      .s_read_last      (read_last),
      .s_read_err       (read_err),
      .s_read_desc      (read_desc),
      .s_read_fanout    (read_fanout),
      .s_data           (read_data),
      .s_data_bad       (read_err_double),
      .m_plane_valid    (m_plane_valid),
      .m_plane_sop      (m_plane_sop),
      .m_plane_data     (m_plane_data),
      .m_plane_hdr      (m_plane_hdr),
      .m_leave_valid    (m_leave_valid),
      .m_leave_dest     (m_leave_dest),
      .m_leave_class    (m_leave_class),
      .m_free_valid     (m_free_valid),
      .m_free_cell      (free_cell),
      .m_desc_free_valid(desc_free_valid),
      .m_desc_free      (desc_free)
  );

  // Ready once every free pool holds an index
  always @(posedge clk) begin
    if (!rst_n) begin
      buf_ready_reg <= 1'b0;
    end else if (pool_ready && desc_ready) begin
      buf_ready_reg <= 1'b1;
    end
  end

  assign m_buf_ready = buf_ready_reg;

  // Memory error counts, kept for the register block
  assign table_err_single = store_err_single || desc_err_single || flow_err_single ||
      voq_err_single;
  assign table_err_double = store_err_double || desc_err_double || flow_err_double ||
      voq_err_double;

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_corrected_reg <= {ERR_CNT_W{1'b0}};
      cell_uncorrected_reg <= {ERR_CNT_W{1'b0}};
      table_corrected_reg <= {ERR_CNT_W{1'b0}};
      table_uncorrected_reg <= {ERR_CNT_W{1'b0}};
    end else begin
      if (read_err_single && !(&cell_corrected_reg)) begin
        cell_corrected_reg <= cell_corrected_reg + 1'b1;
      end
      if (read_err_double && !(&cell_uncorrected_reg)) begin
        cell_uncorrected_reg <= cell_uncorrected_reg + 1'b1;
      end
      if (table_err_single && !(&table_corrected_reg)) begin
        table_corrected_reg <= table_corrected_reg + 1'b1;
      end
      if (table_err_double && !(&table_uncorrected_reg)) begin
        table_uncorrected_reg <= table_uncorrected_reg + 1'b1;
      end
    end
  end

endmodule
