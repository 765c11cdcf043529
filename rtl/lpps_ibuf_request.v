// Flow lists and egress credit requester
//
// Every flow (output, class) keeps its dispatched copies in sequence order in a
// linked list whose head fields sit in flops and whose link entries carry the
// successor's length and plane. A round-robin arbiter picks one flow per cycle
// among those with a copy and fewer than four requests outstanding. The
// successor of a popped head is read from the link RAM and used straight from
// its output in the next cycle, so one flow can request every cycle. Grants
// advance the flow's sequence frontier.
`include "lpps_defs.vh"

module lpps_ibuf_request #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter IBUF_CELLS  = `LPPS_IBUF_CELLS,
    parameter IBUF_AW     = $clog2(IBUF_CELLS),
    parameter NUM_FLOWS   = NUM_PORTS * NUM_CLASSES
) (
    input wire clk,
    input wire rst_n,

    input wire                     s_append_valid,
    input wire [ `LPPS_PORT_W-1:0] s_append_dest,
    input wire [`LPPS_CLASS_W-1:0] s_append_class,
    input wire [`LPPS_PLANE_W-1:0] s_append_plane,
    input wire [      IBUF_AW-1:0] s_append_desc,
    input wire [  `LPPS_LEN_W-1:0] s_append_len,

    output wire                     m_req_valid,
    output wire [ `LPPS_PORT_W-1:0] m_req_dest,
    output wire [`LPPS_CLASS_W-1:0] m_req_class,
    output wire [  `LPPS_LEN_W-1:0] m_req_len,
    output wire [`LPPS_PLANE_W-1:0] m_req_plane,
    input  wire [    NUM_FLOWS-1:0] s_grant,

    output wire [NUM_FLOWS*`LPPS_SEQ_W-1:0] m_frontier,
    output wire                             link_err_single,
    output wire                             link_err_double,
    output wire [              IBUF_AW-1:0] link_err_addr,
    output wire [      `LPPS_ERR_SYN_W-1:0] link_err_syndrome
);

  localparam PORT_W = `LPPS_PORT_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam PLANE_W = `LPPS_PLANE_W;
  localparam LEN_W = `LPPS_LEN_W;
  localparam SEQ_W = `LPPS_SEQ_W;
  localparam FLOW_W = $clog2(NUM_FLOWS);
  localparam DEST_W = FLOW_W - CLASS_W;
  localparam LIST_CW = $clog2(IBUF_CELLS + 1);
  localparam OUT_W = 3;
  localparam [OUT_W-1:0] OUT_LIMIT = `LPPS_REQ_FIFO_DEPTH;
  localparam [LIST_CW-1:0] ONE_ENTRY = 1;

  // Link entry: {successor, its length, its plane}
  localparam LINK_W = IBUF_AW + LEN_W + PLANE_W;

  wire [           FLOW_W-1:0] append_flow;
  wire [          LIST_CW-1:0] append_count;
  wire [          IBUF_AW-1:0] append_tail;
  wire                         append_direct;
  wire                         same_flow;

  wire [        NUM_FLOWS-1:0] eligible;
  wire [        NUM_FLOWS-1:0] bypass;
  wire [        NUM_FLOWS-1:0] more;
  wire [        NUM_FLOWS-1:0] pick_onehot;
  wire [           FLOW_W-1:0] pick_flow;
  wire                         pick_valid;
  wire                         pick_pending;
  wire                         pick_bypass;
  reg  [          LIST_CW-1:0] pick_count;
  wire                         pick_more;
  reg  [          IBUF_AW-1:0] head_desc;
  reg  [            LEN_W-1:0] head_len;
  reg  [          PLANE_W-1:0] head_plane;
  wire [          IBUF_AW-1:0] pick_desc;
  wire [            LEN_W-1:0] pick_len;
  wire [          PLANE_W-1:0] pick_plane;

  wire [           LINK_W-1:0] link_rd_data;
  wire [          IBUF_AW-1:0] link_desc;
  wire [            LEN_W-1:0] link_len;
  wire [          PLANE_W-1:0] link_plane;

  wire [          LIST_CW-1:0] append_count_next;
  wire [          LIST_CW-1:0] pick_count_next;

  wire [NUM_FLOWS*LIST_CW-1:0] count_flat;
  wire [NUM_FLOWS*IBUF_AW-1:0] head_desc_flat;
  wire [  NUM_FLOWS*LEN_W-1:0] head_len_flat;
  wire [NUM_FLOWS*PLANE_W-1:0] head_plane_flat;
  wire [NUM_FLOWS*IBUF_AW-1:0] tail_flat;

  reg  [        NUM_FLOWS-1:0] pending_reg;
  reg                          req_valid_reg;
  reg  [           FLOW_W-1:0] req_flow_reg;
  reg  [            LEN_W-1:0] req_len_reg;
  reg  [          PLANE_W-1:0] req_plane_reg;

  assign append_flow = {s_append_dest[DEST_W-1:0], s_append_class};

  generate
    if (DEST_W < PORT_W) begin : g_unused_dest
      wire unused_dest_bits;
      assign unused_dest_bits = |s_append_dest[PORT_W-1:DEST_W];
    end
  endgenerate

  // Flow choice
  lpps_rr_arb #(
      .N(NUM_FLOWS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eligible),
      .advance    (pick_valid),
      .grant      (pick_onehot),
      .grant_index(pick_flow),
      .grant_valid(pick_valid)
  );

  // Head of the picked flow, selected by the one-hot grant
  integer flow_index;
  always @(*) begin
    pick_count = {LIST_CW{1'b0}};
    head_desc  = {IBUF_AW{1'b0}};
    head_len   = {LEN_W{1'b0}};
    head_plane = {PLANE_W{1'b0}};
    for (flow_index = 0; flow_index < NUM_FLOWS; flow_index = flow_index + 1) begin
      pick_count = pick_count | (count_flat[flow_index*LIST_CW+:LIST_CW] & {LIST_CW{pick_onehot[flow_index]}});
      head_desc = head_desc | (head_desc_flat[flow_index*IBUF_AW+:IBUF_AW] & {IBUF_AW{pick_onehot[flow_index]}});
      head_len = head_len | (head_len_flat[flow_index*LEN_W+:LEN_W] & {LEN_W{pick_onehot[flow_index]}});
      head_plane = head_plane | (head_plane_flat[flow_index*PLANE_W+:PLANE_W] & {PLANE_W{pick_onehot[flow_index]}});
    end
  end

  // The head of the flow whose successor is being read comes from the RAM, and
  // a copy appended to an empty flow can be picked in the cycle it arrives
  assign pick_pending = |(pending_reg & pick_onehot);
  assign pick_bypass = |(bypass & pick_onehot);
  assign pick_more = |(more & pick_onehot);
  assign pick_desc = pick_pending ? link_desc : head_desc;
  assign pick_len = pick_bypass ? s_append_len : (pick_pending ? link_len : head_len);
  assign pick_plane = pick_bypass ? s_append_plane : (pick_pending ? link_plane : head_plane);

  // Append
  assign append_count = count_flat[append_flow*LIST_CW+:LIST_CW];
  assign append_tail = tail_flat[append_flow*IBUF_AW+:IBUF_AW];
  assign same_flow = s_append_valid && pick_onehot[append_flow];

  // An empty list, or one whose only copy is popped now, takes the copy as its head
  assign append_direct = (append_count == {LIST_CW{1'b0}}) || (same_flow && (append_count == ONE_ENTRY));

  assign append_count_next = append_count + ONE_ENTRY - {{(LIST_CW - 1) {1'b0}}, same_flow};
  assign pick_count_next = pick_count - ONE_ENTRY;

  // Links
  lpps_ecc_table #(
      .DEPTH     (IBUF_CELLS),
      .WIDTH     (LINK_W),
      .READ_FLAGS(1)
  ) u_link_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_en          (pick_valid && pick_more),
      .rd_addr        (pick_desc),
      .rd_data        (link_rd_data),
      .rd_err_single  (link_err_single),
      .rd_err_double  (link_err_double),
      .rd_err_addr    (link_err_addr),
      .rd_err_syndrome(link_err_syndrome),
      .wr_en          (s_append_valid && !append_direct),
      .wr_addr        (append_tail),
      .wr_data        ({s_append_desc, s_append_len, s_append_plane})
  );

  assign {link_desc, link_len, link_plane} = link_rd_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {NUM_FLOWS{1'b0}};
    end else begin
      pending_reg <= pick_more ? pick_onehot : {NUM_FLOWS{1'b0}};
    end
  end

  // Per-flow state
  genvar flow;
  generate
    for (flow = 0; flow < NUM_FLOWS; flow = flow + 1) begin : g_flow
      localparam [FLOW_W-1:0] FLOW_INDEX = flow;

      reg  [LIST_CW-1:0] count_reg;
      reg  [IBUF_AW-1:0] head_desc_reg;
      reg  [  LEN_W-1:0] head_len_reg;
      reg  [PLANE_W-1:0] head_plane_reg;
      reg  [IBUF_AW-1:0] tail_reg;
      reg  [  OUT_W-1:0] outstanding_reg;
      reg  [  SEQ_W-1:0] frontier_reg;

      wire               append_hit;
      wire               pick_hit;
      wire               load_append;
      wire               load_link;

      assign append_hit  = s_append_valid && (append_flow == FLOW_INDEX);
      assign pick_hit    = pick_onehot[flow];
      assign load_append = append_hit && append_direct;
      assign load_link   = pending_reg[flow] && !pick_hit;

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg       <= {LIST_CW{1'b0}};
          outstanding_reg <= {OUT_W{1'b0}};
          frontier_reg    <= {SEQ_W{1'b0}};
        end else begin
          if (append_hit) begin
            count_reg <= append_count_next;
          end else if (pick_hit) begin
            count_reg <= pick_count_next;
          end
          outstanding_reg <= outstanding_reg + {{(OUT_W - 1) {1'b0}}, pick_hit} -
              {{(OUT_W - 1) {1'b0}}, s_grant[flow]};
          frontier_reg <= frontier_reg + {{(SEQ_W - 1) {1'b0}}, s_grant[flow]};
        end
      end

      always @(posedge clk) begin
        if (load_append) begin
          head_desc_reg  <= s_append_desc;
          head_len_reg   <= s_append_len;
          head_plane_reg <= s_append_plane;
        end else if (load_link) begin
          head_desc_reg  <= link_desc;
          head_len_reg   <= link_len;
          head_plane_reg <= link_plane;
        end
        if (append_hit) begin
          tail_reg <= s_append_desc;
        end
      end

      assign bypass[flow] = append_hit && (count_reg == {LIST_CW{1'b0}});
      assign eligible[flow] = ((count_reg != {LIST_CW{1'b0}}) || bypass[flow]) &&
          (outstanding_reg != OUT_LIMIT);
      assign more[flow] = (count_reg > ONE_ENTRY);

      assign count_flat[flow*LIST_CW+:LIST_CW] = count_reg;
      assign head_desc_flat[flow*IBUF_AW+:IBUF_AW] = head_desc_reg;
      assign head_len_flat[flow*LEN_W+:LEN_W] = head_len_reg;
      assign head_plane_flat[flow*PLANE_W+:PLANE_W] = head_plane_reg;
      assign tail_flat[flow*IBUF_AW+:IBUF_AW] = tail_reg;
      assign m_frontier[flow*SEQ_W+:SEQ_W] = frontier_reg;
    end
  endgenerate

  // Request, registered
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else begin
      req_valid_reg <= pick_valid;
    end
  end

  always @(posedge clk) begin
    if (pick_valid) begin
      req_flow_reg  <= pick_flow;
      req_len_reg   <= pick_len;
      req_plane_reg <= pick_plane;
    end
  end

  generate
    if (DEST_W < PORT_W) begin : g_dest_pad
      assign m_req_dest = {{(PORT_W - DEST_W) {1'b0}}, req_flow_reg[FLOW_W-1:CLASS_W]};
    end else begin : g_dest_full
      assign m_req_dest = req_flow_reg[FLOW_W-1:CLASS_W];
    end
  endgenerate

  assign m_req_valid = req_valid_reg;
  assign m_req_class = req_flow_reg[CLASS_W-1:0];
  assign m_req_len   = req_len_reg;
  assign m_req_plane = req_plane_reg;

endmodule
