// Egress readout and AXI4-Stream master of one output
`include "lpps_defs.vh"

// Picked packets wait in a two-entry queue, the head being the packet under
// readout. We read one cell per cycle, the first from the packet's head
// address and the others by following the link of the previous read, which
// the output buffer does itself. Reads are only issued while the output FIFO
// has room for every cell still on its way, so m_axis_tready backpressure
// never drops or repeats a beat.
module lpps_reseq_out #(
    parameter EBUF_AW = 11
) (
    input wire clk,
    input wire rst_n,

    input  wire                     s_pick_valid,
    output wire                     s_pick_ready,
    input  wire [      EBUF_AW-1:0] s_pick_head,
    input  wire [  `LPPS_LEN_W-1:0] s_pick_len,
    input  wire [ `LPPS_BCNT_W-1:0] s_pick_bcnt,
    input  wire                     s_pick_err,
    input  wire [ `LPPS_PORT_W-1:0] s_pick_src,
    input  wire [`LPPS_CLASS_W-1:0] s_pick_class,
    input  wire [`LPPS_PLANE_W-1:0] s_pick_plane,

    output wire                    m_rd_valid,
    input  wire [             1:0] m_rd_ready,
    output wire                    m_rd_first,
    output wire [     EBUF_AW-1:0] m_rd_addr,
    input  wire                    s_rd_next_bank,
    input  wire                    s_rd_data_valid,
    input  wire [`LPPS_CELL_W-1:0] s_rd_data,
    input  wire                    s_rd_data_err,
    input  wire                    s_rd_link_err,

    output wire                         m_axis_tvalid,
    input  wire                         m_axis_tready,
    output wire [     `LPPS_CELL_W-1:0] m_axis_tdata,
    output wire [     `LPPS_KEEP_W-1:0] m_axis_tkeep,
    output wire                         m_axis_tlast,
    output wire [`LPPS_TUSER_OUT_W-1:0] m_axis_tuser,

    output wire                     m_ret_valid,
    output wire [`LPPS_CLASS_W-1:0] m_ret_class,
    output wire [`LPPS_PLANE_W-1:0] m_ret_plane
);

  localparam LEN_W = `LPPS_LEN_W;
  localparam BCNT_W = `LPPS_BCNT_W;
  localparam PORT_W = `LPPS_PORT_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam PLANE_W = `LPPS_PLANE_W;
  localparam CELL_W = `LPPS_CELL_W;
  localparam KEEP_W = `LPPS_KEEP_W;
  localparam TUSER_W = `LPPS_TUSER_OUT_W;
  localparam ERR_BIT = `LPPS_TUO_ERR;

  localparam PICK_DEPTH = 2;
  localparam PICK_W = EBUF_AW + LEN_W + BCNT_W + 1 + PORT_W + CLASS_W + PLANE_W;

  // Cells between the read and the output port: three in flight, the rest
  // queued
  localparam OUT_DEPTH = 5;
  localparam OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam OUT_W = TUSER_W + 1 + KEEP_W + CELL_W;
  localparam [OUT_CW-1:0] OUT_LIMIT = OUT_DEPTH;

  // Beat metadata carried alongside the read
  localparam META_W = 1 + BCNT_W + 1 + PORT_W + CLASS_W;

  genvar byte_index;

  // Pick queue. The packet under readout always sits in the same register
  // and the second entry moves up behind it, so the head address goes to the
  // read port with no select in between. A full queue refuses a pick even in
  // a cycle where the head leaves.
  localparam [1:0] PICK_FULL = PICK_DEPTH;

  wire               pkt_valid;
  wire               pkt_done;
  wire [EBUF_AW-1:0] pkt_head;
  wire [  LEN_W-1:0] pkt_len;
  wire [ BCNT_W-1:0] pkt_bcnt;
  wire               pkt_err;
  wire [ PORT_W-1:0] pkt_src;
  wire [CLASS_W-1:0] pkt_class;
  wire [PLANE_W-1:0] pkt_plane;
  wire [ PICK_W-1:0] pick_entry;
  reg  [        1:0] pick_count_reg;
  reg  [ PICK_W-1:0] pick_head_reg;
  reg  [ PICK_W-1:0] pick_next_reg;
  wire               pick_push;
  wire               pick_pop;

  assign pick_entry = {
    s_pick_head, s_pick_len, s_pick_bcnt, s_pick_err, s_pick_src, s_pick_class, s_pick_plane
  };

  assign s_pick_ready = (pick_count_reg != PICK_FULL);
  assign pkt_valid = (pick_count_reg != 2'd0);
  assign pick_push = s_pick_valid && s_pick_ready;
  assign pick_pop = pkt_valid && pkt_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_count_reg <= 2'd0;
    end else begin
      pick_count_reg <= pick_count_reg + {1'b0, pick_push} - {1'b0, pick_pop};
    end
  end

  always @(posedge clk) begin
    if (pick_pop && (pick_count_reg == PICK_FULL)) begin
      pick_head_reg <= pick_next_reg;
    end else if (pick_push && ((pick_count_reg == 2'd0) || pick_pop)) begin
      pick_head_reg <= pick_entry;
    end
    if (pick_push && (pick_count_reg == 2'd1) && !pick_pop) begin
      pick_next_reg <= pick_entry;
    end
  end

  assign {pkt_head, pkt_len, pkt_bcnt, pkt_err, pkt_src, pkt_class, pkt_plane} = pick_head_reg;

  // Cell reads. The cells read and not yet out of the output FIFO are
  // counted in a register, so the read strobe leaves through a few gates.
  reg  [ LEN_W-1:0] cells_read_reg;
  reg  [OUT_CW-1:0] committed_reg;
  reg  [META_W-1:0] meta_d1_reg;
  reg  [META_W-1:0] meta_d2_reg;
  reg  [META_W-1:0] meta_d3_reg;
  wire [OUT_CW-1:0] unused_out_count;
  reg               first_read_reg;
  wire              first_read;
  wire              last_read;
  wire              read_bank;
  wire              read_take;
  wire              out_push;
  wire              out_pop;
  wire              out_drop;

  assign last_read = (cells_read_reg + 1'b1 == pkt_len);

  // Halted after a failed cell link, until reset
  reg  halted_reg;
  reg  cut_reg;
  reg  drop_reg;
  wire cut;

  // The output buffer is ready per bank, and a read that follows a link is
  // on the bank of the link it has just read
  assign first_read = first_read_reg;
  assign read_bank  = first_read ? pkt_head[EBUF_AW-1] : s_rd_next_bank;
  assign m_rd_valid = pkt_valid && (committed_reg < OUT_LIMIT) && !halted_reg;
  assign m_rd_first = first_read;
  assign m_rd_addr  = pkt_head;
  assign read_take  = m_rd_valid && m_rd_ready[read_bank];
  assign pkt_done   = read_take && last_read;

  assign out_push   = s_rd_data_valid && !drop_reg;
  assign out_drop   = s_rd_data_valid && drop_reg;
  assign out_pop    = m_axis_tvalid && m_axis_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      cells_read_reg <= {LEN_W{1'b0}};
      first_read_reg <= 1'b1;
      committed_reg  <= {OUT_CW{1'b0}};
    end else begin
      if (read_take) begin
        cells_read_reg <= last_read ? {LEN_W{1'b0}} : cells_read_reg + 1'b1;
        first_read_reg <= last_read;
      end
      committed_reg <= committed_reg + {{(OUT_CW - 1) {1'b0}}, read_take} -
          {{(OUT_CW - 1) {1'b0}}, out_pop} - {{(OUT_CW - 1) {1'b0}}, out_drop};
    end
  end

  always @(posedge clk) begin
    meta_d1_reg <= {last_read, pkt_bcnt, pkt_err, pkt_src, pkt_class};
    meta_d2_reg <= meta_d1_reg;
    meta_d3_reg <= meta_d2_reg;
  end

  // Beat assembly
  wire               meta_last;
  wire               link_meta_last;
  wire [ BCNT_W-1:0] meta_bcnt;
  wire               meta_err;
  wire [ PORT_W-1:0] meta_src;
  wire [CLASS_W-1:0] meta_class;
  reg                err_run_reg;
  wire               beat_last;
  wire               beat_err;
  wire [ KEEP_W-1:0] last_keep;
  wire [ KEEP_W-1:0] beat_keep;
  wire [TUSER_W-1:0] beat_user;
  wire [  OUT_W-1:0] out_entry;
  wire [  OUT_W-1:0] out_head;
  wire               unused_out_ready;

  assign {meta_last, meta_bcnt, meta_err, meta_src, meta_class} = meta_d3_reg;
  assign link_meta_last = meta_d2_reg[META_W-1];

  // An uncorrectable cell anywhere in the packet marks its last beat
  always @(posedge clk) begin
    if (!rst_n) begin
      err_run_reg <= 1'b0;
    end else if (s_rd_data_valid) begin
      err_run_reg <= !meta_last && (err_run_reg || s_rd_data_err);
    end
  end

  // A cell whose link failed is sent as the last beat of its packet,
  // errored, and nothing after it leaves. Its link flag comes a cycle ahead
  // of the cell and is registered, so the reads stop from the cycle the cell
  // arrives. The two reads issued after it followed the bad link, so their
  // cells are dropped.
  assign cut = s_rd_link_err && !link_meta_last && !halted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      halted_reg <= 1'b0;
      cut_reg    <= 1'b0;
      drop_reg   <= 1'b0;
    end else begin
      halted_reg <= halted_reg || cut;
      cut_reg    <= cut;
      drop_reg   <= halted_reg;
    end
  end

  assign beat_last = meta_last || cut_reg;
  assign beat_err  = cut_reg || (meta_last && (meta_err || err_run_reg || s_rd_data_err));

  generate
    for (byte_index = 1; byte_index < KEEP_W; byte_index = byte_index + 1) begin : g_keep
      localparam [BCNT_W-1:0] BYTE = byte_index;
      assign last_keep[byte_index] = (BYTE <= meta_bcnt);
    end
  endgenerate

  assign last_keep[0] = 1'b1;
  assign beat_keep = meta_last ? last_keep : {KEEP_W{1'b1}};

  assign beat_user[`LPPS_TUO_SRC] = meta_src;
  assign beat_user[`LPPS_TUO_CLASS] = meta_class;
  assign beat_user[`LPPS_TUO_ERR] = beat_err;

  // The 16-port layout leaves the top bit spare
  generate
    if (ERR_BIT < TUSER_W - 1) begin : g_spare
      assign beat_user[TUSER_W-1:ERR_BIT+1] = {(TUSER_W - 1 - ERR_BIT) {1'b0}};
    end
  endgenerate

  assign out_entry = {beat_user, beat_last, beat_keep, s_rd_data};

  // Output FIFO; a read only goes out with room reserved for its cell
  lpps_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(out_push),
      .s_ready(unused_out_ready),
      .s_data (out_entry),
      .m_valid(m_axis_tvalid),
      .m_ready(m_axis_tready),
      .m_data (out_head),
      .count  (unused_out_count)
  );

  assign {m_axis_tuser, m_axis_tlast, m_axis_tkeep, m_axis_tdata} = out_head;

  // Pool return, one per cell read
  reg               ret_valid_reg;
  reg [CLASS_W-1:0] ret_class_reg;
  reg [PLANE_W-1:0] ret_plane_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_reg <= 1'b0;
    end else begin
      ret_valid_reg <= read_take;
    end
  end

  always @(posedge clk) begin
    if (read_take) begin
      ret_class_reg <= pkt_class;
      ret_plane_reg <= pkt_plane;
    end
  end

  assign m_ret_valid = ret_valid_reg;
  assign m_ret_class = ret_class_reg;
  assign m_ret_plane = ret_plane_reg;

endmodule
