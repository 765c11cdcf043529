// Resequencer and egress port for one output
`include "lpps_defs.vh"

// Completed packets are kept per (plane, source, class) in arrival order, and
// each flow (source, class) is released strictly in sequence order from the
// heads of its four plane lists. A scheduler picks one ready packet per cycle
// by class DWRR and input round robin, and the readout walks its cell links
// into the AXI4-Stream master, returning pool space as each cell is read.
// Packets and bytes leaving are counted per flow for the register block.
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
    input  wire [             1:0] m_rd_ready,
    output wire                    m_rd_first,
    output wire [     EBUF_AW-1:0] m_rd_addr,
    input  wire                    s_rd_next_bank,
    input  wire                    s_rd_data_valid,
    input  wire [`LPPS_CELL_W-1:0] s_rd_data,
    input  wire                    s_rd_data_err,
    input  wire                    s_rd_link_err,
    input  wire                    s_stop,

    output wire                         m_axis_tvalid,
    input  wire                         m_axis_tready,
    output wire [     `LPPS_CELL_W-1:0] m_axis_tdata,
    output wire [     `LPPS_KEEP_W-1:0] m_axis_tkeep,
    output wire                         m_axis_tlast,
    output wire [`LPPS_TUSER_OUT_W-1:0] m_axis_tuser,
    input  wire [      NUM_CLASSES-1:0] s_xoff,

    output wire                     m_ret_valid,
    output wire [`LPPS_CLASS_W-1:0] m_ret_class,
    output wire [`LPPS_PLANE_W-1:0] m_ret_plane,

    input  wire [      `LPPS_PORT_W-1:0] s_stat_input,
    input  wire [     `LPPS_CLASS_W-1:0] s_stat_class,
    output wire [ `LPPS_STAT_PKTS_W-1:0] m_stat_pkts,
    output wire [`LPPS_STAT_BYTES_W-1:0] m_stat_bytes,

    output wire                        m_ecc_corr,
    output wire                        m_ecc_uncorr,
    output wire                        m_ecc_log_valid,
    output wire [`LPPS_ERR_ADDR_W-1:0] m_ecc_log_addr,
    output wire [ `LPPS_ERR_SYN_W-1:0] m_ecc_log_syndrome
);

  localparam NUM_FLOWS = NUM_PORTS * NUM_CLASSES;
  localparam DESC_W = EBUF_AW + `LPPS_SEQ_W + `LPPS_LEN_W + `LPPS_BCNT_W + 1;

  // The done strobe is registered on entry. The done head comes from the
  // output buffer and goes into the packet link write through its SECDED
  // encoder, which does not fit in the cycle together with the wire.
  reg                     done_valid_reg;
  reg [`LPPS_PLANE_W-1:0] done_plane_reg;
  reg [ `LPPS_PORT_W-1:0] done_src_reg;
  reg [`LPPS_CLASS_W-1:0] done_class_reg;
  reg [  `LPPS_SEQ_W-1:0] done_seq_reg;
  reg [      EBUF_AW-1:0] done_head_reg;
  reg [  `LPPS_LEN_W-1:0] done_len_reg;
  reg [ `LPPS_BCNT_W-1:0] done_bcnt_reg;
  reg                     done_err_reg;
  reg                     stop_reg;

  // Second copy of the descriptor for the packet link write only. The first
  // copy loads every list head, and with that load in front of the encoder
  // the macro write data misses the clock. The attribute keeps synthesis from
  // joining the two copies.
  (* keep *)
  reg [       DESC_W-1:0] link_desc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      stop_reg       <= 1'b0;
    end else begin
      done_valid_reg <= s_done_valid;
      stop_reg       <= s_stop;
    end
  end

  always @(posedge clk) begin
    if (s_done_valid) begin
      done_plane_reg <= s_done_plane;
      done_src_reg   <= s_done_src;
      done_class_reg <= s_done_class;
      done_seq_reg   <= s_done_seq;
      done_head_reg  <= s_done_head;
      done_len_reg   <= s_done_len;
      done_bcnt_reg  <= s_done_bcnt;
      done_err_reg   <= s_done_err;
      link_desc_reg  <= {s_done_head, s_done_seq, s_done_len, s_done_bcnt, s_done_err};
    end
  end

  wire [            NUM_FLOWS-1:0] flow_ready;
  wire [          NUM_CLASSES-1:0] class_ready;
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
      .clk               (clk),
      .rst_n             (rst_n),
      .s_done_valid      (done_valid_reg),
      .s_done_plane      (done_plane_reg),
      .s_done_src        (done_src_reg),
      .s_done_class      (done_class_reg),
      .s_done_seq        (done_seq_reg),
      .s_done_head       (done_head_reg),
      .s_done_len        (done_len_reg),
      .s_done_bcnt       (done_bcnt_reg),
      .s_done_err        (done_err_reg),
      .s_stop            (stop_reg),
      .s_link_desc       (link_desc_reg),
      .m_ready           (flow_ready),
      .m_class_ready     (class_ready),
      .m_flow_len        (flow_len),
      .s_pick_valid      (pick_valid),
      .s_pick_flow       (pick_flow),
      .m_pick_plane      (pick_plane),
      .m_pick_head       (pick_head),
      .m_pick_len        (pick_len),
      .m_pick_bcnt       (pick_bcnt),
      .m_pick_err        (pick_err),
      .m_ecc_corr        (m_ecc_corr),
      .m_ecc_uncorr      (m_ecc_uncorr),
      .m_ecc_log_valid   (m_ecc_log_valid),
      .m_ecc_log_addr    (m_ecc_log_addr),
      .m_ecc_log_syndrome(m_ecc_log_syndrome)
  );

  lpps_reseq_sched #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_weight   (cfg_weight),
      .s_xoff       (s_xoff),
      .s_ready      (flow_ready),
      .s_class_ready(class_ready),
      .s_space      (pick_space),
      .m_pick_valid (pick_valid),
      .m_pick_flow  (pick_flow),
      .m_pick_src   (pick_src),
      .m_pick_class (pick_class),
      .s_flow_len   (flow_len)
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
      .m_rd_first     (m_rd_first),
      .m_rd_addr      (m_rd_addr),
      .s_rd_next_bank (s_rd_next_bank),
      .s_rd_data_valid(s_rd_data_valid),
      .s_rd_data      (s_rd_data),
      .s_rd_data_err  (s_rd_data_err),
      .s_rd_link_err  (s_rd_link_err),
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

`ifdef LPPS_NO_FLOWSTATS
  wire unused_stat_select;

  assign m_stat_pkts        = {`LPPS_STAT_PKTS_W{1'b0}};
  assign m_stat_bytes       = {`LPPS_STAT_BYTES_W{1'b0}};
  assign unused_stat_select = |{s_stat_input, s_stat_class};
`else
  // Flow statistics, counted as the TLAST beat is taken. One adder is shared
  // by every flow because at most one packet ends per cycle.
  localparam PKTS_W = `LPPS_STAT_PKTS_W;
  localparam BYTES_W = `LPPS_STAT_BYTES_W;
  localparam LEN_W = `LPPS_LEN_W;
  localparam BCNT_W = `LPPS_BCNT_W;
  localparam KEEP_W = `LPPS_KEEP_W;
  localparam SRC_W = $clog2(NUM_PORTS);
  localparam FLOW_W = SRC_W + `LPPS_CLASS_W;
  localparam PACKET_BYTES_W = LEN_W + BCNT_W + 1;

  reg     [         LEN_W-1:0] beats_reg;
  wire                         beat_take;
  wire                         packet_end;
  wire    [        KEEP_W-1:0] keep_edge;
  reg     [        BCNT_W-1:0] last_bcnt;
  wire    [PACKET_BYTES_W-1:0] packet_bytes;
  wire    [  `LPPS_PORT_W-1:0] end_src;
  wire    [        FLOW_W-1:0] end_flow;
  integer                      byte_index;

  assign beat_take  = m_axis_tvalid && m_axis_tready;
  assign packet_end = beat_take && m_axis_tlast;

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_reg <= {LEN_W{1'b0}};
    end else if (beat_take) begin
      beats_reg <= m_axis_tlast ? {LEN_W{1'b0}} : beats_reg + 1'b1;
    end
  end

  // TKEEP of a last beat runs from byte 0 to the byte count, so its top edge
  // gives the count without an adder
  assign keep_edge = m_axis_tkeep & ~{1'b0, m_axis_tkeep[KEEP_W-1:1]};

  always @(*) begin
    last_bcnt = {BCNT_W{1'b0}};
    for (byte_index = 0; byte_index < KEEP_W; byte_index = byte_index + 1) begin
      if (keep_edge[byte_index]) begin
        last_bcnt = last_bcnt | byte_index[BCNT_W-1:0];
      end
    end
  end

  assign packet_bytes = {1'b0, beats_reg, last_bcnt} + 1'b1;
  assign end_src = m_axis_tuser[`LPPS_TUO_SRC];
  assign end_flow = {m_axis_tuser[`LPPS_TUO_CLASS], end_src[SRC_W-1:0]};

  generate
    if (SRC_W < `LPPS_PORT_W) begin : g_narrow
      wire [`LPPS_PORT_W-SRC_W-1:0] unused_end_src;
      assign unused_end_src = end_src[`LPPS_PORT_W-1:SRC_W];
    end
  endgenerate

  // The packet end is registered before the counters, which keeps the output
  // FIFO's read mux off the shared adder. Two ends of one flow in a row still
  // add up, because the second reads the counter that the first has written.
  reg                      count_valid_reg;
  reg [        FLOW_W-1:0] count_flow_reg;
  reg [PACKET_BYTES_W-1:0] count_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_valid_reg <= 1'b0;
    end else begin
      count_valid_reg <= packet_end;
    end
  end

  always @(posedge clk) begin
    if (packet_end) begin
      count_flow_reg  <= end_flow;
      count_bytes_reg <= packet_bytes;
    end
  end

  // Counters, flattened by flow = class * NUM_PORTS + input
  wire [ NUM_FLOWS*PKTS_W-1:0] flow_pkts;
  wire [NUM_FLOWS*BYTES_W-1:0] flow_bytes;
  wire [             PKTS_W:0] pkts_sum;
  wire [            BYTES_W:0] bytes_sum;
  wire [           PKTS_W-1:0] pkts_next;
  wire [          BYTES_W-1:0] bytes_next;
  genvar f;

  // The counters of the flow at the port are read in every cycle and used
  // only after a packet end, so the 64-way select stays out of the adder
  // stage and TREADY stays off the load. A packet of the same flow that ended
  // in the cycle before takes the sum still being written.
  reg  [ PKTS_W-1:0] pkts_base_reg;
  reg  [BYTES_W-1:0] bytes_base_reg;
  wire               same_flow;

  assign same_flow = count_valid_reg && (count_flow_reg == end_flow);

  always @(posedge clk) begin
    pkts_base_reg  <= same_flow ? pkts_next : flow_pkts[end_flow*PKTS_W+:PKTS_W];
    bytes_base_reg <= same_flow ? bytes_next : flow_bytes[end_flow*BYTES_W+:BYTES_W];
  end

  assign pkts_sum = {1'b0, pkts_base_reg} + 1'b1;
  assign bytes_sum = {1'b0, bytes_base_reg} +
      {{(BYTES_W + 1 - PACKET_BYTES_W) {1'b0}}, count_bytes_reg};
  assign pkts_next = pkts_sum[PKTS_W] ? {PKTS_W{1'b1}} : pkts_sum[PKTS_W-1:0];
  assign bytes_next = bytes_sum[BYTES_W] ? {BYTES_W{1'b1}} : bytes_sum[BYTES_W-1:0];

  generate
    for (f = 0; f < NUM_FLOWS; f = f + 1) begin : g_stat
      reg [ PKTS_W-1:0] pkts_reg;
      reg [BYTES_W-1:0] bytes_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          pkts_reg  <= {PKTS_W{1'b0}};
          bytes_reg <= {BYTES_W{1'b0}};
        end else if (count_valid_reg && (count_flow_reg == f)) begin
          pkts_reg  <= pkts_next;
          bytes_reg <= bytes_next;
        end
      end

      assign flow_pkts[f*PKTS_W+:PKTS_W]    = pkts_reg;
      assign flow_bytes[f*BYTES_W+:BYTES_W] = bytes_reg;
    end
  endgenerate

  // Selected flow, registered; a select past the last input reads zero
  reg  [ PKTS_W-1:0] stat_pkts_reg;
  reg  [BYTES_W-1:0] stat_bytes_reg;
  wire               stat_in_build;
  wire [ FLOW_W-1:0] stat_flow;

  assign stat_in_build = ({28'd0, s_stat_input} < NUM_PORTS);
  assign stat_flow = {s_stat_class, s_stat_input[SRC_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_pkts_reg  <= {PKTS_W{1'b0}};
      stat_bytes_reg <= {BYTES_W{1'b0}};
    end else begin
      stat_pkts_reg  <= stat_in_build ? flow_pkts[stat_flow*PKTS_W+:PKTS_W] : {PKTS_W{1'b0}};
      stat_bytes_reg <= stat_in_build ? flow_bytes[stat_flow*BYTES_W+:BYTES_W] : {BYTES_W{1'b0}};
    end
  end

  assign m_stat_pkts  = stat_pkts_reg;
  assign m_stat_bytes = stat_bytes_reg;
`endif

endmodule
