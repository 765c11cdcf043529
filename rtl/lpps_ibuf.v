// Per-input shared cell buffer
//
// Cells are written one per cycle into two single-port banks and chained per
// packet, and each stored packet is offered to the dispatcher once per
// destination. Every dispatched copy is appended to its flow list, which the
// egress credit requester walks in sequence order, and to its VOQ, which the
// plane schedulers read from. The copies of a multicast packet share its cells.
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
    input  wire                     s_cell_mcast,
    input  wire [    NUM_PORTS-1:0] s_cell_dests,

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
    output wire                     m_disp_mcast,
    output wire [    NUM_PORTS-1:0] m_disp_dests,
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
    output wire [                NUM_VOQS-1:0] m_voq_bank,
    input  wire [              NUM_PLANES-1:0] s_sched_valid,
    input  wire [ NUM_PLANES*`LPPS_PORT_W-1:0] s_sched_dest,
    input  wire [NUM_PLANES*`LPPS_CLASS_W-1:0] s_sched_class,
    input  wire [              NUM_PLANES-1:0] s_sched_bank,

    output wire [             NUM_PLANES-1:0] m_plane_valid,
    output wire [             NUM_PLANES-1:0] m_plane_sop,
    output wire [NUM_PLANES*`LPPS_BEAT_W-1:0] m_plane_data,
    output wire [ NUM_PLANES*`LPPS_HDR_W-1:0] m_plane_hdr,

    output wire [       NUM_PLANES-1:0] m_plane_busy,
    output wire [                  1:0] m_ecc_corr,
    output wire [                  1:0] m_ecc_uncorr,
    output wire                         m_ecc_log_valid,
    output wire [ `LPPS_ERR_KIND_W-1:0] m_ecc_log_kind,
    output wire [ `LPPS_ERR_ADDR_W-1:0] m_ecc_log_addr,
    output wire [  `LPPS_ERR_SYN_W-1:0] m_ecc_log_syndrome,
    output wire [`LPPS_ERR_TABLE_W-1:0] m_ecc_log_table
);

  localparam PORT_W = `LPPS_PORT_W;
  localparam PLANE_W = `LPPS_PLANE_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam LEN_W = `LPPS_LEN_W;
  localparam SEQ_W = `LPPS_SEQ_W;
  localparam BCNT_W = `LPPS_BCNT_W;
  localparam CNT_W = `LPPS_CNT_W;
  localparam SYN_W = `LPPS_ERR_SYN_W;
  localparam ADDR_W = `LPPS_ERR_ADDR_W;
  localparam TABLE_W = `LPPS_ERR_TABLE_W;
  localparam NUM_FLOWS = NUM_PORTS * NUM_CLASSES;
  localparam NUM_TABLE_UNITS = 4;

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
  wire [            LEN_W-1:0] append_len_less;
  wire [           BCNT_W-1:0] append_bcnt;
  wire                         append_err;
  wire [           PORT_W-1:0] append_fanout;

  // Decision read
  wire                         read_valid;
  wire                         read_bank;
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
  wire                         read_free;
  wire                         read_err_single;
  wire                         read_err_double;
  wire [          IBUF_AW-1:0] read_err_cell;
  wire [            SYN_W-1:0] read_err_syndrome;
  wire [          IBUF_AW-1:0] read_next;

  // Returns to the pools
  wire [          IBUF_AW-1:0] free_cell;
  wire                         desc_free_valid;
  wire [          IBUF_AW-1:0] desc_free;

  // Flow state
  wire [  NUM_FLOWS*SEQ_W-1:0] frontier;

  // Status and side-table errors, by unit: cell store, write side, flow lists, VOQs
  wire                         pool_ready;
  wire                         desc_ready;
  wire [       NUM_PLANES-1:0] pipe_busy;
  wire [  NUM_TABLE_UNITS-1:0] unit_err_single;
  wire [  NUM_TABLE_UNITS-1:0] unit_err_double;
  wire [          IBUF_AW-1:0] unit_err_addr     [0:NUM_TABLE_UNITS-1];
  wire [            SYN_W-1:0] unit_err_syndrome [0:NUM_TABLE_UNITS-1];
  wire [          TABLE_W-1:0] unit_err_table    [0:NUM_TABLE_UNITS-1];

  reg                          buf_ready_reg;

  // Ingress cells and dispatch offer
  lpps_ibuf_write #(
      .NUM_PORTS (NUM_PORTS),
      .IBUF_CELLS(IBUF_CELLS),
      .IBUF_AW   (IBUF_AW)
  ) u_write (
      .clk               (clk),
      .rst_n             (rst_n),
      .buf_ready         (buf_ready_reg),
      .s_cell_valid      (s_cell_valid),
      .s_cell_ready      (s_cell_ready),
      .s_cell_data       (s_cell_data),
      .s_cell_first      (s_cell_first),
      .s_cell_last       (s_cell_last),
      .s_cell_dest       (s_cell_dest),
      .s_cell_class      (s_cell_class),
      .s_cell_len        (s_cell_len),
      .s_cell_bcnt       (s_cell_bcnt),
      .s_cell_err        (s_cell_err),
      .s_cell_mcast      (s_cell_mcast),
      .s_cell_dests      (s_cell_dests),
      .m_store_valid     (store_valid),
      .m_store_accept    (store_accept),
      .m_store_code      (store_code),
      .m_store_link      (store_link),
      .m_store_link_from (store_link_from),
      .m_store_cell      (store_cell),
      .m_disp_valid      (m_disp_valid),
      .m_disp_ready      (m_disp_ready),
      .m_disp_dest       (m_disp_dest),
      .m_disp_class      (m_disp_class),
      .m_disp_len        (m_disp_len),
      .m_disp_tag        (m_disp_tag),
      .m_disp_mcast      (m_disp_mcast),
      .m_disp_dests      (m_disp_dests),
      .s_disp_valid      (s_disp_valid),
      .s_disp_dest       (s_disp_dest),
      .s_disp_class      (s_disp_class),
      .s_disp_plane      (s_disp_plane),
      .s_disp_seq        (s_disp_seq),
      .s_disp_tag        (s_disp_tag),
      .m_append_valid    (append_valid),
      .m_append_plane    (append_plane),
      .m_append_dest     (append_dest),
      .m_append_class    (append_class),
      .m_append_seq      (append_seq),
      .m_append_desc     (append_desc),
      .m_append_cell     (append_cell),
      .m_append_len      (append_len),
      .m_append_len_less (append_len_less),
      .m_append_bcnt     (append_bcnt),
      .m_append_err      (append_err),
      .m_append_fanout   (append_fanout),
      .s_desc_free_valid (desc_free_valid),
      .s_desc_free       (desc_free),
      .desc_ready        (desc_ready),
      .table_err_single  (unit_err_single[1]),
      .table_err_double  (unit_err_double[1]),
      .table_err_addr    (unit_err_addr[1]),
      .table_err_syndrome(unit_err_syndrome[1]),
      .table_err_table   (unit_err_table[1])
  );

  // Cells, cell links, read counts and bank free pools
  lpps_ibuf_cell_store #(
      .IBUF_CELLS(IBUF_CELLS),
      .IBUF_AW   (IBUF_AW)
  ) u_cell_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_write_valid      (store_valid),
      .s_write_accept     (store_accept),
      .s_write_code       (store_code),
      .s_write_link       (store_link),
      .s_write_link_from  (store_link_from),
      .m_write_cell       (store_cell),
      .s_read_valid       (read_valid),
      .s_read_bank        (read_bank),
      .s_read_cell        (read_cell),
      .s_read_link        (read_link),
      .s_read_fanout      (read_fanout),
      .m_read_data        (read_data),
      .m_read_free        (read_free),
      .m_read_err_single  (read_err_single),
      .m_read_err_double  (read_err_double),
      .m_read_err_cell    (read_err_cell),
      .m_read_err_syndrome(read_err_syndrome),
      .m_read_next        (read_next),
      .s_free_valid       (m_free_valid),
      .s_free_cell        (free_cell),
      .pool_ready         (pool_ready),
      .table_err_single   (unit_err_single[0]),
      .table_err_double   (unit_err_double[0]),
      .table_err_addr     (unit_err_addr[0]),
      .table_err_syndrome (unit_err_syndrome[0]),
      .table_err_table    (unit_err_table[0])
  );

  // Flow lists and credit requests
  lpps_ibuf_request #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .IBUF_CELLS (IBUF_CELLS),
      .IBUF_AW    (IBUF_AW)
  ) u_request (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_result_valid   (s_disp_valid),
      .s_result_dest    (s_disp_dest),
      .s_result_class   (s_disp_class),
      .s_append_valid   (append_valid),
      .s_append_plane   (append_plane),
      .s_append_desc    (append_desc),
      .s_append_len     (append_len),
      .m_req_valid      (m_req_valid),
      .m_req_dest       (m_req_dest),
      .m_req_class      (m_req_class),
      .m_req_len        (m_req_len),
      .m_req_plane      (m_req_plane),
      .s_grant          (s_grant),
      .m_frontier       (frontier),
      .link_err_single  (unit_err_single[2]),
      .link_err_double  (unit_err_double[2]),
      .link_err_addr    (unit_err_addr[2]),
      .link_err_syndrome(unit_err_syndrome[2])
  );

  // VOQ lists and decisions
  lpps_ibuf_voq #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_PLANES (NUM_PLANES),
      .NUM_CLASSES(NUM_CLASSES),
      .IBUF_CELLS (IBUF_CELLS),
      .IBUF_AW    (IBUF_AW)
  ) u_voq (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_result_valid   (s_disp_valid),
      .s_result_plane   (s_disp_plane),
      .s_result_dest    (s_disp_dest),
      .s_result_class   (s_disp_class),
      .s_append_valid   (append_valid),
      .s_append_seq     (append_seq),
      .s_append_desc    (append_desc),
      .s_append_cell    (append_cell),
      .s_append_len     (append_len),
      .s_append_len_less(append_len_less),
      .s_append_bcnt    (append_bcnt),
      .s_append_err     (append_err),
      .s_append_fanout  (append_fanout),
      .s_grant          (s_grant),
      .s_frontier       (frontier),
      .m_voq_ready      (m_voq_ready),
      .m_voq_cells      (m_voq_cells),
      .m_voq_bank       (m_voq_bank),
      .s_sched_valid    (s_sched_valid),
      .s_sched_dest     (s_sched_dest),
      .s_sched_class    (s_sched_class),
      .s_sched_bank     (s_sched_bank),
      .m_read_valid     (read_valid),
      .m_read_bank      (read_bank),
      .m_read_plane     (read_plane),
      .m_read_dest      (read_dest),
      .m_read_class     (read_class),
      .m_read_cell      (read_cell),
      .m_read_link      (read_link),
      .m_read_seq       (read_seq),
      .m_read_len       (read_len),
      .m_read_bcnt      (read_bcnt),
      .m_read_first     (read_first),
      .m_read_last      (read_last),
      .m_read_err       (read_err),
      .m_read_desc      (read_desc),
      .m_read_fanout    (read_fanout),
      .s_read_next      (read_next),
      .s_read_bad       (read_err_double),
      .link_err_single  (unit_err_single[3]),
      .link_err_double  (unit_err_double[3]),
      .link_err_addr    (unit_err_addr[3]),
      .link_err_syndrome(unit_err_syndrome[3])
  );

  // The checkers follow the VOQ counts from these append fields
  wire unused_append_fields;
  assign unused_append_fields = |{append_dest, append_class};

  assign unit_err_table[2] = `LPPS_TABLE_FLOW_LINK;
  assign unit_err_table[3] = `LPPS_TABLE_VOQ_LINK;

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
      .s_data           (read_data),
      .s_data_bad       (read_err_double),
      .s_cell_free      (read_free),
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
      .m_desc_free      (desc_free),
      .m_plane_busy     (pipe_busy)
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

  // Drain status. A copy counts here from the cycle after its dispatch result
  // until the cycle after the last beat of its last cell leaves the serializer.
  // The dispatcher covers the cycles up to and including the result. The status
  // is registered for the other units, so its terms are taken a cycle early,
  // the dispatch result among them.
  reg [NUM_PLANES-1:0] plane_busy_reg;

  genvar plane;
  generate
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_busy
      localparam [PLANE_W-1:0] PLANE_INDEX = plane;

      always @(posedge clk) begin
        if (!rst_n) begin
          plane_busy_reg[plane] <= 1'b0;
        end else begin
          plane_busy_reg[plane] <= (|m_voq_cells[plane*NUM_FLOWS*CNT_W+:NUM_FLOWS*CNT_W]) ||
              (s_disp_valid && (s_disp_plane == PLANE_INDEX)) ||
              (append_valid && (append_plane == PLANE_INDEX)) || pipe_busy[plane];
        end
      end
    end
  endgenerate

  assign m_plane_busy = plane_busy_reg;

  // Memory error reports. The flags come straight out of the decoders, so we
  // register them before they are ranked. The log takes one event per cycle:
  // uncorrectable before corrected, a side table before the cell store.
  reg  [        NUM_TABLE_UNITS-1:0] unit_single_reg;
  reg  [        NUM_TABLE_UNITS-1:0] unit_double_reg;
  reg  [NUM_TABLE_UNITS*IBUF_AW-1:0] unit_addr_reg;
  reg  [  NUM_TABLE_UNITS*SYN_W-1:0] unit_syndrome_reg;
  reg  [NUM_TABLE_UNITS*TABLE_W-1:0] unit_table_reg;
  reg                                cell_single_reg;
  reg                                cell_double_reg;
  reg  [                IBUF_AW-1:0] cell_addr_reg;
  reg  [                  SYN_W-1:0] cell_syndrome_reg;
  wire [                IBUF_AW-1:0] log_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      unit_single_reg <= {NUM_TABLE_UNITS{1'b0}};
      unit_double_reg <= {NUM_TABLE_UNITS{1'b0}};
      cell_single_reg <= 1'b0;
      cell_double_reg <= 1'b0;
    end else begin
      unit_single_reg <= unit_err_single;
      unit_double_reg <= unit_err_double;
      cell_single_reg <= read_err_single;
      cell_double_reg <= read_err_double;
    end
  end

  genvar table_unit;
  generate
    for (table_unit = 0; table_unit < NUM_TABLE_UNITS; table_unit = table_unit + 1) begin : g_report
      always @(posedge clk) begin
        unit_addr_reg[table_unit*IBUF_AW+:IBUF_AW]  <= unit_err_addr[table_unit];
        unit_syndrome_reg[table_unit*SYN_W+:SYN_W]  <= unit_err_syndrome[table_unit];
        unit_table_reg[table_unit*TABLE_W+:TABLE_W] <= unit_err_table[table_unit];
      end
    end
  endgenerate

  always @(posedge clk) begin
    cell_addr_reg     <= read_err_cell;
    cell_syndrome_reg <= read_err_syndrome;
  end

  lpps_errlog_select #(
      .TABLES(NUM_TABLE_UNITS),
      .ADDR_W(IBUF_AW)
  ) u_errlog (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_single       (unit_single_reg),
      .s_double       (unit_double_reg),
      .s_addr         (unit_addr_reg),
      .s_syndrome     (unit_syndrome_reg),
      .s_table        (unit_table_reg),
      .s_cell_single  (cell_single_reg),
      .s_cell_double  (cell_double_reg),
      .s_cell_addr    (cell_addr_reg),
      .s_cell_syndrome(cell_syndrome_reg),
      .m_ecc_corr     (m_ecc_corr),
      .m_ecc_uncorr   (m_ecc_uncorr),
      .m_log_valid    (m_ecc_log_valid),
      .m_log_kind     (m_ecc_log_kind),
      .m_log_addr     (log_addr),
      .m_log_syndrome (m_ecc_log_syndrome),
      .m_log_table    (m_ecc_log_table)
  );

  assign m_ecc_log_addr = {{(ADDR_W - IBUF_AW) {1'b0}}, log_addr};

endmodule
