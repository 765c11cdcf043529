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

    input wire                     s_result_valid,
    input wire [ `LPPS_PORT_W-1:0] s_result_dest,
    input wire [`LPPS_CLASS_W-1:0] s_result_class,

    input wire                     s_append_valid,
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
  localparam [LIST_CW-1:0] TWO_ENTRIES = 2;
  localparam [LIST_CW-1:0] THREE_ENTRIES = 3;

  // Link entry: {successor, its length, its plane}
  localparam LINK_W = IBUF_AW + LEN_W + PLANE_W;

  wire    [          IBUF_AW-1:0] append_tail;
  wire                            append_direct;
  wire    [        NUM_FLOWS-1:0] append_hit_flat;
  wire    [        NUM_FLOWS-1:0] append_direct_flat;
  reg     [          IBUF_AW-1:0] append_tail_any;
  integer                         tail_flow;

  wire    [        NUM_FLOWS-1:0] eligible;
  wire    [        NUM_FLOWS-1:0] bypass;
  wire    [        NUM_FLOWS-1:0] more;
  wire    [        NUM_FLOWS-1:0] pick_onehot;
  wire    [           FLOW_W-1:0] pick_flow;
  wire                            pick_valid;
  wire                            pick_pending;
  wire                            pick_more;
  reg     [          IBUF_AW-1:0] head_desc;
  reg     [            LEN_W-1:0] head_len;
  reg     [          PLANE_W-1:0] head_plane;
  wire    [          IBUF_AW-1:0] pick_desc;
  wire    [            LEN_W-1:0] pick_len;
  wire    [          PLANE_W-1:0] pick_plane;

  wire    [           LINK_W-1:0] link_rd_data;
  wire    [          IBUF_AW-1:0] link_desc;
  wire    [            LEN_W-1:0] link_len;
  wire    [          PLANE_W-1:0] link_plane;


  wire    [NUM_FLOWS*IBUF_AW-1:0] head_desc_flat;
  wire    [  NUM_FLOWS*LEN_W-1:0] head_len_flat;
  wire    [NUM_FLOWS*PLANE_W-1:0] head_plane_flat;
  wire    [NUM_FLOWS*IBUF_AW-1:0] tail_flat;

  reg     [        NUM_FLOWS-1:0] pending_reg;
  reg                             req_valid_reg;
  reg     [           FLOW_W-1:0] req_flow_reg;
  reg     [            LEN_W-1:0] req_len_reg;
  reg     [          PLANE_W-1:0] req_plane_reg;

  generate
    if (DEST_W < PORT_W) begin : g_unused_dest
      wire unused_dest_bits;
      assign unused_dest_bits = |s_result_dest[PORT_W-1:DEST_W];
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
    head_desc  = {IBUF_AW{1'b0}};
    head_len   = {LEN_W{1'b0}};
    head_plane = {PLANE_W{1'b0}};
    for (flow_index = 0; flow_index < NUM_FLOWS; flow_index = flow_index + 1) begin
      head_desc = head_desc | (head_desc_flat[flow_index*IBUF_AW+:IBUF_AW] & {IBUF_AW{pick_onehot[flow_index]}});
      head_len = head_len | (head_len_flat[flow_index*LEN_W+:LEN_W] & {LEN_W{pick_onehot[flow_index]}});
      head_plane = head_plane | (head_plane_flat[flow_index*PLANE_W+:PLANE_W] & {PLANE_W{pick_onehot[flow_index]}});
    end
  end

  // The head of the flow whose successor is being read comes from the RAM. A
  // copy appended to an empty flow can be picked in the cycle it arrives, and
  // each flow puts it in place of its head before the select.
  assign pick_pending = |(pending_reg & pick_onehot);
  assign pick_more = |(more & pick_onehot);
  assign pick_desc = pick_pending ? link_desc : head_desc;
  assign pick_len = pick_pending ? link_len : head_len;
  assign pick_plane = pick_pending ? link_plane : head_plane;

  // An empty list, or one whose only copy is popped now, takes the copy as its
  // head. Otherwise the copy is linked behind the tail.
  assign append_direct = |(append_hit_flat & append_direct_flat);

  always @(*) begin
    append_tail_any = {IBUF_AW{1'b0}};
    for (tail_flow = 0; tail_flow < NUM_FLOWS; tail_flow = tail_flow + 1) begin
      append_tail_any = append_tail_any |
          (tail_flat[tail_flow*IBUF_AW+:IBUF_AW] & {IBUF_AW{append_hit_flat[tail_flow]}});
    end
  end

  assign append_tail = append_tail_any;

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
      localparam DEST = flow / NUM_CLASSES;
      localparam CLASS = flow % NUM_CLASSES;
      localparam [DEST_W-1:0] DEST_INDEX = DEST[DEST_W-1:0];
      localparam [CLASS_W-1:0] CLASS_INDEX = CLASS[CLASS_W-1:0];

      reg  [LIST_CW-1:0] appended_reg;
      reg  [LIST_CW-1:0] picked_reg;
      reg                picked_hit_reg;
      reg                nonempty_reg;
      reg                more_reg;
      reg                eligible_reg;
      reg  [IBUF_AW-1:0] head_desc_reg;
      reg  [  LEN_W-1:0] head_len_reg;
      reg  [PLANE_W-1:0] head_plane_reg;
      reg  [IBUF_AW-1:0] tail_reg;
      reg  [  OUT_W-1:0] outstanding_reg;
      reg  [  SEQ_W-1:0] frontier_reg;
      reg                append_hit_reg;

      wire               append_hit;
      wire               pick_hit;
      wire               load_append;
      wire               load_link;
      wire               direct;
      wire [LIST_CW-1:0] count;
      wire               several;
      wire [  OUT_W-1:0] outstanding_kept;
      wire [  OUT_W-1:0] outstanding_picked;
      wire               append_next;
      wire               room_kept;
      wire               room_picked;
      wire               nonempty_kept;
      wire               nonempty_picked;

      // The append select comes from the dispatch result a cycle ahead, registered
      assign append_next = s_result_valid && (s_result_dest[DEST_W-1:0] == DEST_INDEX) &&
          (s_result_class == CLASS_INDEX);

      always @(posedge clk) begin
        if (!rst_n) begin
          append_hit_reg <= 1'b0;
        end else begin
          append_hit_reg <= append_next;
        end
      end

      assign append_hit         = append_hit_reg;
      assign pick_hit           = pick_onehot[flow];
      assign direct             = !nonempty_reg || (pick_hit && !more_reg);
      assign load_append        = append_hit && direct;
      assign load_link          = pending_reg[flow] && !pick_hit;

      // List length as appends less picks. The pick comes out of the arbiter
      // late in the cycle, so it is counted a cycle later, and otherwise it
      // only selects among flags that are worked out ahead from the
      // registers: whether the list holds a copy, more than one, and whether
      // a request may go out.
      assign count              = appended_reg - picked_reg;
      assign several            = (count > (picked_hit_reg ? THREE_ENTRIES : TWO_ENTRIES));
      assign outstanding_kept   = outstanding_reg - {{(OUT_W - 1) {1'b0}}, s_grant[flow]};
      assign outstanding_picked = outstanding_kept + 1'b1;
      assign room_kept          = (outstanding_kept != OUT_LIMIT);
      assign room_picked        = (outstanding_picked != OUT_LIMIT);
      assign nonempty_kept      = append_hit || nonempty_reg;
      assign nonempty_picked    = append_hit ? nonempty_reg : more_reg;

      // Eligibility for the next pick, kept in its own flop. The append
      // select drives most of the flow's state, and its load was the start of
      // the slowest path through the arbiter.
      always @(posedge clk) begin
        if (!rst_n) begin
          eligible_reg <= 1'b0;
        end else if (pick_hit) begin
          eligible_reg <= (nonempty_picked || append_next) && room_picked;
        end else begin
          eligible_reg <= (nonempty_kept || append_next) && room_kept;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          appended_reg    <= {LIST_CW{1'b0}};
          picked_reg      <= {LIST_CW{1'b0}};
          picked_hit_reg  <= 1'b0;
          nonempty_reg    <= 1'b0;
          more_reg        <= 1'b0;
          outstanding_reg <= {OUT_W{1'b0}};
          frontier_reg    <= {SEQ_W{1'b0}};
        end else begin
          if (append_hit) begin
            appended_reg <= appended_reg + ONE_ENTRY;
          end
          picked_hit_reg <= pick_hit;
          if (picked_hit_reg) begin
            picked_reg <= picked_reg + ONE_ENTRY;
          end
          if (pick_hit) begin
            nonempty_reg    <= nonempty_picked;
            more_reg        <= append_hit ? more_reg : several;
            outstanding_reg <= outstanding_picked;
          end else begin
            nonempty_reg    <= nonempty_kept;
            more_reg        <= append_hit ? nonempty_reg : more_reg;
            outstanding_reg <= outstanding_kept;
          end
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

      assign bypass[flow] = append_hit && !nonempty_reg;
      assign eligible[flow] = eligible_reg;
      assign more[flow] = more_reg;

      assign append_hit_flat[flow] = append_hit;
      assign append_direct_flat[flow] = direct;
      assign head_desc_flat[flow*IBUF_AW+:IBUF_AW] = head_desc_reg;
      assign head_len_flat[flow*LEN_W+:LEN_W] = bypass[flow] ? s_append_len : head_len_reg;
      assign head_plane_flat[flow*PLANE_W+:PLANE_W] = bypass[flow] ? s_append_plane : head_plane_reg;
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
