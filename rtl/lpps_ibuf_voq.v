// Virtual output queues of the input buffer
//
// Each VOQ (plane, output, class) is a list of descriptors in sequence order.
// The head descriptor's fields, the tail, the cell count and a credited flag
// sit in flops, and the VOQ link RAM holds, for each descriptor, the fields of
// its successor. A scheduler decision reads the head in the cycle it arrives
// and starts the RAM reads for the next cell and, at the last cell, for the
// next descriptor, which are written back one cycle later. The head is
// credited once the flow's frontier has passed its sequence number.
`include "lpps_defs.vh"

module lpps_ibuf_voq #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter IBUF_CELLS  = `LPPS_IBUF_CELLS,
    parameter IBUF_AW     = $clog2(IBUF_CELLS),
    parameter NUM_FLOWS   = NUM_PORTS * NUM_CLASSES,
    parameter NUM_VOQS    = NUM_PLANES * NUM_FLOWS
) (
    input wire clk,
    input wire rst_n,

    input wire                     s_result_valid,
    input wire [`LPPS_PLANE_W-1:0] s_result_plane,
    input wire [ `LPPS_PORT_W-1:0] s_result_dest,
    input wire [`LPPS_CLASS_W-1:0] s_result_class,

    input wire                    s_append_valid,
    input wire [ `LPPS_SEQ_W-1:0] s_append_seq,
    input wire [     IBUF_AW-1:0] s_append_desc,
    input wire [     IBUF_AW-1:0] s_append_cell,
    input wire [ `LPPS_LEN_W-1:0] s_append_len,
    input wire [ `LPPS_LEN_W-1:0] s_append_len_less,
    input wire [`LPPS_BCNT_W-1:0] s_append_bcnt,
    input wire                    s_append_err,
    input wire [`LPPS_PORT_W-1:0] s_append_fanout,

    input wire [            NUM_FLOWS-1:0] s_grant,
    input wire [NUM_FLOWS*`LPPS_SEQ_W-1:0] s_frontier,

    output wire [                NUM_VOQS-1:0] m_voq_ready,
    output wire [    NUM_VOQS*`LPPS_CNT_W-1:0] m_voq_cells,
    output wire [                NUM_VOQS-1:0] m_voq_bank,
    input  wire [              NUM_PLANES-1:0] s_sched_valid,
    input  wire [ NUM_PLANES*`LPPS_PORT_W-1:0] s_sched_dest,
    input  wire [NUM_PLANES*`LPPS_CLASS_W-1:0] s_sched_class,
    input  wire [              NUM_PLANES-1:0] s_sched_bank,

    output wire                     m_read_valid,
    output wire                     m_read_bank,
    output wire [`LPPS_PLANE_W-1:0] m_read_plane,
    output wire [ `LPPS_PORT_W-1:0] m_read_dest,
    output wire [`LPPS_CLASS_W-1:0] m_read_class,
    output wire [      IBUF_AW-1:0] m_read_cell,
    output wire                     m_read_link,
    output wire [  `LPPS_SEQ_W-1:0] m_read_seq,
    output wire [  `LPPS_LEN_W-1:0] m_read_len,
    output wire [ `LPPS_BCNT_W-1:0] m_read_bcnt,
    output wire                     m_read_first,
    output wire                     m_read_last,
    output wire                     m_read_err,
    output wire [      IBUF_AW-1:0] m_read_desc,
    output wire [ `LPPS_PORT_W-1:0] m_read_fanout,

    input wire [IBUF_AW-1:0] s_read_next,
    input wire               s_read_bad,

    output wire                       link_err_single,
    output wire                       link_err_double,
    output wire [        IBUF_AW-1:0] link_err_addr,
    output wire [`LPPS_ERR_SYN_W-1:0] link_err_syndrome
);

  localparam PORT_W = `LPPS_PORT_W;
  localparam PLANE_W = `LPPS_PLANE_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam LEN_W = `LPPS_LEN_W;
  localparam SEQ_W = `LPPS_SEQ_W;
  localparam BCNT_W = `LPPS_BCNT_W;
  localparam CNT_W = `LPPS_CNT_W;
  localparam FANOUT_W = `LPPS_PORT_W;
  localparam FLOW_W = $clog2(NUM_FLOWS);
  localparam DEST_W = FLOW_W - CLASS_W;
  localparam [LEN_W-1:0] ONE_CELL = 1;
  localparam [CNT_W-1:0] ONE_COUNT = 1;

  // Link entry: the successor's {desc, first cell, len, seq, bcnt, err} and,
  // with multicast, its fan-out
`ifdef LPPS_NO_MCAST
  localparam LINK_W = 2 * IBUF_AW + LEN_W + SEQ_W + BCNT_W + 1;
`else
  localparam LINK_W = 2 * IBUF_AW + LEN_W + SEQ_W + BCNT_W + 1 + FANOUT_W;
`endif

  // (G - s) mod 2^SEQ_W in [1, 2^(SEQ_W-1)]
  function credited;
    input [SEQ_W-1:0] frontier;
    input [SEQ_W-1:0] seq;
    reg [SEQ_W-1:0] distance;
    begin
      distance = frontier - seq;
      credited = (distance != {SEQ_W{1'b0}}) &&
          (!distance[SEQ_W-1] || (distance[SEQ_W-2:0] == {(SEQ_W - 1) {1'b0}}));
    end
  endfunction

  wire                                 dec_valid;
  reg     [               PLANE_W-1:0] dec_plane;
  reg     [                PORT_W-1:0] dec_dest;
  reg     [               CLASS_W-1:0] dec_class;
  wire    [                FLOW_W-1:0] dec_flow;
  reg     [                 CNT_W-1:0] dec_cells;
  reg     [                 LEN_W-1:0] dec_left;
  reg     [                 LEN_W-1:0] dec_len;
  reg     [               IBUF_AW-1:0] dec_cell;
  reg     [                 SEQ_W-1:0] dec_seq;
  reg     [                BCNT_W-1:0] dec_bcnt;
  reg                                  dec_err;
  reg     [               IBUF_AW-1:0] dec_desc;
  reg     [              FANOUT_W-1:0] dec_fanout;
  wire    [              NUM_VOQS-1:0] dec_hit_flat;
  integer                              read_voq;
  wire                                 dec_pop;
  wire                                 dec_more;

  wire    [               IBUF_AW-1:0] app_tail;
  wire                                 app_direct;
  wire    [              NUM_VOQS-1:0] app_hit_flat;
  wire    [              NUM_VOQS-1:0] app_direct_flat;
  wire    [             NUM_FLOWS-1:0] flow_credited;
  reg     [               IBUF_AW-1:0] app_tail_any;
  integer                              tail_voq;
  wire    [NUM_PLANES*(1<<DEST_W)-1:0] dec_dest_hit;
  wire    [NUM_PLANES*NUM_CLASSES-1:0] dec_class_hit;

  reg                                  load_valid_reg;
  reg                                  step_valid_reg;
  reg     [             NUM_FLOWS-1:0] stage_flow_reg;
  reg     [                 SEQ_W-1:0] stage_frontier_reg;
  reg     [                 SEQ_W-1:0] stage_frontier_more_reg;
  reg     [                 SEQ_W-1:0] dec_frontier;
  wire    [             NUM_FLOWS-1:0] dec_flow_hit;
  wire    [                 SEQ_W-1:0] dec_frontier_next;
  wire                                 stage_grant;
  wire                                 load_credited;

  wire    [                LINK_W-1:0] link_rd_data;
  wire    [                LINK_W-1:0] link_wr_data;
  wire    [               IBUF_AW-1:0] link_desc;
  wire    [               IBUF_AW-1:0] link_cell;
  wire    [                 LEN_W-1:0] link_len;
  wire    [                 SEQ_W-1:0] link_seq;
  wire    [                BCNT_W-1:0] link_bcnt;
  wire                                 link_err;
  wire    [              FANOUT_W-1:0] link_fanout;

  wire    [        NUM_VOQS*CNT_W-1:0] cells_flat;
  wire    [      NUM_VOQS*IBUF_AW-1:0] tail_flat;
  wire    [      NUM_VOQS*IBUF_AW-1:0] desc_flat;
  wire    [      NUM_VOQS*IBUF_AW-1:0] cell_flat;
  wire    [        NUM_VOQS*LEN_W-1:0] left_flat;
  wire    [        NUM_VOQS*LEN_W-1:0] len_flat;
  wire    [        NUM_VOQS*SEQ_W-1:0] seq_flat;
  wire    [       NUM_VOQS*BCNT_W-1:0] bcnt_flat;
  wire    [              NUM_VOQS-1:0] err_flat;
  wire    [              NUM_VOQS-1:0] bad_flat;
  wire    [     NUM_VOQS*FANOUT_W-1:0] fanout_flat;

  // Decision of the plane whose slot it is
  integer                              plane;
  always @(*) begin
    dec_plane = {PLANE_W{1'b0}};
    dec_dest  = {PORT_W{1'b0}};
    dec_class = {CLASS_W{1'b0}};
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin
      if (s_sched_valid[plane]) begin
        dec_plane = dec_plane | plane[PLANE_W-1:0];
        dec_dest  = dec_dest | s_sched_dest[plane*PORT_W+:PORT_W];
        dec_class = dec_class | s_sched_class[plane*CLASS_W+:CLASS_W];
      end
    end
  end

  assign dec_valid = |s_sched_valid;
  assign dec_flow  = {dec_dest[DEST_W-1:0], dec_class};

  // Head of the decided VOQ, an AND-OR over the one-hot VOQ hits. The hits
  // are decoded per plane straight from the scheduler ports, which keeps the
  // plane merge off the path into the cell store and the link tables.
  always @(*) begin
    dec_cells  = {CNT_W{1'b0}};
    dec_left   = {LEN_W{1'b0}};
    dec_len    = {LEN_W{1'b0}};
    dec_cell   = {IBUF_AW{1'b0}};
    dec_seq    = {SEQ_W{1'b0}};
    dec_bcnt   = {BCNT_W{1'b0}};
    dec_err    = 1'b0;
    dec_desc   = {IBUF_AW{1'b0}};
    dec_fanout = {FANOUT_W{1'b0}};
    for (read_voq = 0; read_voq < NUM_VOQS; read_voq = read_voq + 1) begin
      dec_cells = dec_cells | (cells_flat[read_voq*CNT_W+:CNT_W] & {CNT_W{dec_hit_flat[read_voq]}});
      dec_left = dec_left | (left_flat[read_voq*LEN_W+:LEN_W] & {LEN_W{dec_hit_flat[read_voq]}});
      dec_len = dec_len | (len_flat[read_voq*LEN_W+:LEN_W] & {LEN_W{dec_hit_flat[read_voq]}});
      dec_cell = dec_cell |
          (cell_flat[read_voq*IBUF_AW+:IBUF_AW] & {IBUF_AW{dec_hit_flat[read_voq]}});
      dec_seq = dec_seq | (seq_flat[read_voq*SEQ_W+:SEQ_W] & {SEQ_W{dec_hit_flat[read_voq]}});
      dec_bcnt = dec_bcnt | (bcnt_flat[read_voq*BCNT_W+:BCNT_W] & {BCNT_W{dec_hit_flat[read_voq]}});
      dec_err = dec_err | ((err_flat[read_voq] || bad_flat[read_voq]) && dec_hit_flat[read_voq]);
      dec_desc = dec_desc |
          (desc_flat[read_voq*IBUF_AW+:IBUF_AW] & {IBUF_AW{dec_hit_flat[read_voq]}});
      dec_fanout = dec_fanout |
          (fanout_flat[read_voq*FANOUT_W+:FANOUT_W] & {FANOUT_W{dec_hit_flat[read_voq]}});
    end
  end

  assign dec_pop = (dec_left == ONE_CELL);
  assign dec_more = (dec_cells != {{(CNT_W - LEN_W) {1'b0}}, dec_left});

  assign m_read_valid = dec_valid;
  assign m_read_bank = |(s_sched_valid & s_sched_bank);
  assign m_read_plane = dec_plane;
  assign m_read_dest = dec_dest;
  assign m_read_class = dec_class;
  assign m_read_cell = dec_cell;
  assign m_read_link = !dec_pop;
  assign m_read_seq = dec_seq;
  assign m_read_len = dec_len;
  assign m_read_bcnt = dec_bcnt;
  assign m_read_first = (dec_left == dec_len);
  assign m_read_last = dec_pop;
  assign m_read_err = dec_err;
  assign m_read_desc = dec_desc;
  assign m_read_fanout = dec_fanout;

  // Decision selects, decoded per plane. The output is decoded in two halves
  // and the halves are joined, so that each scheduler port drives a few
  // gates rather than one per output. In the core these ports come straight
  // from the scheduler's registers, and their load counts on that path.
  localparam LOW_W = DEST_W / 2;
  localparam HIGH_W = DEST_W - LOW_W;

  genvar select;
  genvar sched_plane;
  generate
    for (sched_plane = 0; sched_plane < NUM_PLANES; sched_plane = sched_plane + 1) begin : g_decode
      wire [(1<<LOW_W)-1:0] low_hit;
      wire [(1<<HIGH_W)-1:0] high_hit;
      wire [DEST_W-1:0] dest;

      assign dest = s_sched_dest[sched_plane*PORT_W+:DEST_W];

      for (select = 0; select < (1 << LOW_W); select = select + 1) begin : g_low
        localparam [LOW_W-1:0] INDEX = select;
        assign low_hit[select] = s_sched_valid[sched_plane] && (dest[LOW_W-1:0] == INDEX);
      end
      for (select = 0; select < (1 << HIGH_W); select = select + 1) begin : g_high
        localparam [HIGH_W-1:0] INDEX = select;
        assign high_hit[select] = (dest[DEST_W-1:LOW_W] == INDEX);
      end
      for (select = 0; select < (1 << DEST_W); select = select + 1) begin : g_dest_hit
        assign dec_dest_hit[sched_plane*(1<<DEST_W)+select] =
            low_hit[select%(1<<LOW_W)] && high_hit[select/(1<<LOW_W)];
      end
      for (select = 0; select < NUM_CLASSES; select = select + 1) begin : g_class_hit
        localparam [CLASS_W-1:0] INDEX = select;
        assign dec_class_hit[sched_plane*NUM_CLASSES+select] =
            (s_sched_class[sched_plane*CLASS_W+:CLASS_W] == INDEX);
      end
    end
  endgenerate

  // An empty VOQ, or one whose last cell is read now, takes the copy as its
  // head. Otherwise the copy is linked behind the tail.
  assign app_direct = |(app_hit_flat & app_direct_flat);

  always @(*) begin
    app_tail_any = {IBUF_AW{1'b0}};
    for (tail_voq = 0; tail_voq < NUM_VOQS; tail_voq = tail_voq + 1) begin
      app_tail_any = app_tail_any |
          (tail_flat[tail_voq*IBUF_AW+:IBUF_AW] & {IBUF_AW{app_hit_flat[tail_voq]}});
    end
  end

  assign app_tail = app_tail_any;

  // Credited on arrival, worked out per flow against the appended number
  genvar flow;
  generate
    for (flow = 0; flow < NUM_FLOWS; flow = flow + 1) begin : g_flow_credit
      wire [SEQ_W-1:0] frontier_next;

      assign frontier_next = s_frontier[flow*SEQ_W+:SEQ_W] + {{(SEQ_W - 1) {1'b0}}, s_grant[flow]};
      assign flow_credited[flow] = credited(frontier_next, s_append_seq);
    end
  endgenerate

  generate
    if (DEST_W < PORT_W) begin : g_unused_dest
      wire unused_dest_bits;
      assign unused_dest_bits = |{s_result_dest[PORT_W-1:DEST_W], dec_dest[PORT_W-1:DEST_W]};
    end
  endgenerate

  // Links
  lpps_ecc_table #(
      .DEPTH     (IBUF_CELLS),
      .WIDTH     (LINK_W),
      .READ_FLAGS(1)
  ) u_link_ram (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(dec_valid && dec_pop && dec_more),
      .rd_addr(m_read_desc),
      .rd_data(link_rd_data),
      .rd_err_single(link_err_single),
      .rd_err_double(link_err_double),
      .rd_err_addr(link_err_addr),
      .rd_err_syndrome(link_err_syndrome),
      .wr_en(s_append_valid && !app_direct),
      .wr_addr(app_tail),
      .wr_data(link_wr_data)
  );

`ifdef LPPS_NO_MCAST
  assign link_wr_data = {
    s_append_desc, s_append_cell, s_append_len, s_append_seq, s_append_bcnt, s_append_err
  };
  assign {link_desc, link_cell, link_len, link_seq, link_bcnt, link_err} = link_rd_data;
  assign link_fanout = {FANOUT_W{1'b0}};
`else
  assign link_wr_data = {
    s_append_desc,
    s_append_cell,
    s_append_len,
    s_append_seq,
    s_append_bcnt,
    s_append_err,
    s_append_fanout
  };
  assign {link_desc, link_cell, link_len, link_seq, link_bcnt, link_err, link_fanout} = link_rd_data;
`endif

  // Write-back stage, one cycle after the decision
  always @(posedge clk) begin
    if (!rst_n) begin
      load_valid_reg <= 1'b0;
      step_valid_reg <= 1'b0;
    end else begin
      load_valid_reg <= dec_valid && dec_pop && dec_more;
      step_valid_reg <= dec_valid && !dec_pop;
    end
  end

  // Frontier of the decided flow, taken in the decision cycle. With this
  // cycle's grant it is the frontier of the write-back cycle, and a grant in
  // the write-back cycle picks the second register.
  genvar flow_select;
  generate
    for (flow_select = 0; flow_select < NUM_FLOWS; flow_select = flow_select + 1) begin : g_flow_hit
      localparam [FLOW_W-1:0] INDEX = flow_select;
      assign dec_flow_hit[flow_select] = (dec_flow == INDEX);
    end
  endgenerate

  integer frontier_flow;
  always @(*) begin
    dec_frontier = {SEQ_W{1'b0}};
    for (frontier_flow = 0; frontier_flow < NUM_FLOWS; frontier_flow = frontier_flow + 1) begin
      dec_frontier = dec_frontier |
          (s_frontier[frontier_flow*SEQ_W+:SEQ_W] & {SEQ_W{dec_flow_hit[frontier_flow]}});
    end
  end

  assign dec_frontier_next = dec_frontier + {{(SEQ_W - 1) {1'b0}}, |(s_grant & dec_flow_hit)};

  always @(posedge clk) begin
    stage_flow_reg          <= dec_flow_hit;
    stage_frontier_reg      <= dec_frontier_next;
    stage_frontier_more_reg <= dec_frontier_next + 1'b1;
  end

  assign stage_grant = |(s_grant & stage_flow_reg);
  assign load_credited = stage_grant ? credited(
      stage_frontier_more_reg, link_seq
  ) : credited(
      stage_frontier_reg, link_seq
  );

  // Per-VOQ state
  genvar voq;
  generate
    for (voq = 0; voq < NUM_VOQS; voq = voq + 1) begin : g_voq
      localparam FLOW = voq % NUM_FLOWS;
      localparam PLANE = voq / NUM_FLOWS;
      localparam DEST = FLOW / NUM_CLASSES;
      localparam CLASS = FLOW % NUM_CLASSES;
      localparam [PLANE_W-1:0] PLANE_INDEX = PLANE[PLANE_W-1:0];
      localparam [DEST_W-1:0] DEST_INDEX = DEST[DEST_W-1:0];
      localparam [CLASS_W-1:0] CLASS_INDEX = CLASS[CLASS_W-1:0];

      reg  [   CNT_W-1:0] cells_reg;
      reg  [ IBUF_AW-1:0] tail_reg;
      reg  [ IBUF_AW-1:0] desc_reg;
      reg  [ IBUF_AW-1:0] cell_reg;
      reg  [   LEN_W-1:0] left_reg;
      reg  [   LEN_W-1:0] len_reg;
      reg  [   SEQ_W-1:0] seq_reg;
      reg  [  BCNT_W-1:0] bcnt_reg;
      reg                 err_reg;
      reg                 bad_reg;
      reg  [FANOUT_W-1:0] fanout_reg;
      reg                 credited_reg;
      reg                 stage_hit_reg;
      reg                 app_hit_reg;
      reg  [   CNT_W-1:0] cells_next;

      wire                app_hit;
      wire                dec_hit;
      wire                dec_step;
      wire                dec_last;
      wire                load_app;
      wire                load_link;
      wire                grant_hit;
      wire                direct;

      // The append select is decoded from the dispatch result as it arrives and
      // registered here, so the append reaches each VOQ from its own flop
      always @(posedge clk) begin
        if (!rst_n) begin
          app_hit_reg <= 1'b0;
        end else begin
          app_hit_reg <= s_result_valid && (s_result_plane == PLANE_INDEX) &&
              (s_result_dest[DEST_W-1:0] == DEST_INDEX) && (s_result_class == CLASS_INDEX);
        end
      end

      // We tell a last-cell read from this VOQ's own count, not from the decision mux, to keep the
      // mux off the enable path
      assign app_hit = app_hit_reg;
      assign dec_hit = dec_dest_hit[PLANE*(1<<DEST_W)+DEST] &&
          dec_class_hit[PLANE*NUM_CLASSES+CLASS];
      assign dec_last = dec_hit && (left_reg == ONE_CELL);
      assign dec_step = dec_hit && (left_reg != ONE_CELL);
      assign direct = (cells_reg == {CNT_W{1'b0}}) || (dec_hit && (cells_reg == ONE_COUNT));
      assign load_app = app_hit && direct;
      assign load_link = load_valid_reg && stage_hit_reg;

      // Count update. The sums are formed ahead of the decision, which only
      // picks one of them at the end.
      always @(*) begin
        case ({
          app_hit, dec_hit
        })
          2'b10:   cells_next = cells_reg + {{(CNT_W - LEN_W) {1'b0}}, s_append_len};
          2'b11:   cells_next = cells_reg + {{(CNT_W - LEN_W) {1'b0}}, s_append_len_less};
          2'b01:   cells_next = cells_reg - ONE_COUNT;
          default: cells_next = cells_reg;
        endcase
      end

      // The grant that moves the frontier past the head's sequence number
      assign grant_hit = s_grant[FLOW] && (cells_reg != {CNT_W{1'b0}}) &&
          (s_frontier[FLOW*SEQ_W+:SEQ_W] == seq_reg);

      always @(posedge clk) begin
        if (!rst_n) begin
          cells_reg    <= {CNT_W{1'b0}};
          credited_reg <= 1'b0;
          bad_reg      <= 1'b0;
        end else begin
          cells_reg <= cells_next;

          if (load_app) begin
            credited_reg <= flow_credited[FLOW];
          end else if (load_link) begin
            credited_reg <= load_credited;
          end else if (dec_last) begin
            credited_reg <= 1'b0;
          end else if (grant_hit) begin
            credited_reg <= 1'b1;
          end

          if (load_app || load_link) begin
            bad_reg <= 1'b0;
          end else if (step_valid_reg && stage_hit_reg) begin
            bad_reg <= bad_reg || s_read_bad;
          end
        end
      end

      // A registered copy of the decision select, used only with the write-back
      // strobes of the cycle after
      always @(posedge clk) begin
        stage_hit_reg <= dec_hit;
        if (app_hit) begin
          tail_reg <= s_append_desc;
        end

        if (load_app) begin
          desc_reg   <= s_append_desc;
          cell_reg   <= s_append_cell;
          left_reg   <= s_append_len;
          len_reg    <= s_append_len;
          seq_reg    <= s_append_seq;
          bcnt_reg   <= s_append_bcnt;
          err_reg    <= s_append_err;
          fanout_reg <= s_append_fanout;
        end else if (load_link) begin
          desc_reg   <= link_desc;
          cell_reg   <= link_cell;
          left_reg   <= link_len;
          len_reg    <= link_len;
          seq_reg    <= link_seq;
          bcnt_reg   <= link_bcnt;
          err_reg    <= link_err;
          fanout_reg <= link_fanout;
        end else begin
          if (dec_step) begin
            left_reg <= left_reg - ONE_CELL;
          end
          if (step_valid_reg && stage_hit_reg) begin
            cell_reg <= s_read_next;
          end
        end
      end

      // A credited head is always queued. The flag is set only on a queued
      // head and cleared with its last cell, so it is the ready bit by itself
      // and the port leaves the flop.
      assign m_voq_ready[voq] = credited_reg;
      assign m_voq_cells[voq*CNT_W+:CNT_W] = cells_reg;
      assign m_voq_bank[voq] = cell_reg[0];

      assign cells_flat[voq*CNT_W+:CNT_W] = cells_reg;
      assign app_hit_flat[voq] = app_hit;
      assign dec_hit_flat[voq] = dec_hit;
      assign app_direct_flat[voq] = direct;
      assign tail_flat[voq*IBUF_AW+:IBUF_AW] = tail_reg;
      assign desc_flat[voq*IBUF_AW+:IBUF_AW] = desc_reg;
      assign cell_flat[voq*IBUF_AW+:IBUF_AW] = cell_reg;
      assign left_flat[voq*LEN_W+:LEN_W] = left_reg;
      assign len_flat[voq*LEN_W+:LEN_W] = len_reg;
      assign seq_flat[voq*SEQ_W+:SEQ_W] = seq_reg;
      assign bcnt_flat[voq*BCNT_W+:BCNT_W] = bcnt_reg;
      assign err_flat[voq] = err_reg;
      assign bad_flat[voq] = bad_reg;
      assign fanout_flat[voq*FANOUT_W+:FANOUT_W] = fanout_reg;
    end
  endgenerate

endmodule
