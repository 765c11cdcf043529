// Completed-packet lists and flow readiness of one output
`include "lpps_defs.vh"

// Every (plane, source, class) context keeps its completed packets in arrival
// order, with the head descriptor in flops and the rest linked through a side
// table indexed by the packet's first cell. A flow (source, class) is ready
// when one of its plane heads carries the expected sequence number E. For the
// flow picked this cycle we register readiness against E + 1 instead, so the
// next packet of the flow can be picked in the next cycle.
module lpps_reseq_lists #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter EBUF_CELLS  = `LPPS_EBUF_CELLS,
    parameter EBUF_AW     = $clog2(EBUF_CELLS),
    parameter NUM_FLOWS   = NUM_PORTS * NUM_CLASSES,
    parameter DESC_W      = EBUF_AW + `LPPS_SEQ_W + `LPPS_LEN_W + `LPPS_BCNT_W + 1
) (
    input wire clk,
    input wire rst_n,

    input wire                     s_done_valid,
    input wire [`LPPS_PLANE_W-1:0] s_done_plane,
    input wire [ `LPPS_PORT_W-1:0] s_done_src,
    input wire [`LPPS_CLASS_W-1:0] s_done_class,
    input wire [  `LPPS_SEQ_W-1:0] s_done_seq,
    input wire [      EBUF_AW-1:0] s_done_head,
    input wire [  `LPPS_LEN_W-1:0] s_done_len,
    input wire [ `LPPS_BCNT_W-1:0] s_done_bcnt,
    input wire                     s_done_err,
    input wire                     s_stop,
    input wire [       DESC_W-1:0] s_link_desc,

    output wire [            NUM_FLOWS-1:0] m_ready,
    output wire [          NUM_CLASSES-1:0] m_class_ready,
    output wire [NUM_FLOWS*`LPPS_LEN_W-1:0] m_flow_len,

    input  wire                     s_pick_valid,
    input  wire [    NUM_FLOWS-1:0] s_pick_flow,
    output wire [`LPPS_PLANE_W-1:0] m_pick_plane,
    output wire [      EBUF_AW-1:0] m_pick_head,
    output wire [  `LPPS_LEN_W-1:0] m_pick_len,
    output wire [ `LPPS_BCNT_W-1:0] m_pick_bcnt,
    output wire                     m_pick_err,

    output wire                        m_ecc_corr,
    output wire                        m_ecc_uncorr,
    output wire                        m_ecc_log_valid,
    output wire [`LPPS_ERR_ADDR_W-1:0] m_ecc_log_addr,
    output wire [ `LPPS_ERR_SYN_W-1:0] m_ecc_log_syndrome
);

  localparam PLANE_W = `LPPS_PLANE_W;
  localparam SEQ_W = `LPPS_SEQ_W;
  localparam LEN_W = `LPPS_LEN_W;
  localparam BCNT_W = `LPPS_BCNT_W;
  localparam SRC_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam CONTEXTS = NUM_PLANES * NUM_FLOWS;
  localparam PLANE_IW = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1;
  localparam CLASS_IW = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 0;

  // Flow number class * NUM_PORTS + input and context number
  // plane * NUM_FLOWS + flow, from fields only as wide as the counts need.
  // Every count must be a power of two, with at least two inputs.
  localparam FLOW_W = CLASS_IW + SRC_W;
  localparam CONTEXT_AW = PLANE_IW + FLOW_W;

  genvar x;
  genvar f;
  genvar p;

  // Context state, flattened by context
  wire [        CONTEXTS-1:0] ctx_valid;
  wire [        CONTEXTS-1:0] ctx_pending;
  wire [        CONTEXTS-1:0] ctx_more;
  wire [  CONTEXTS*SEQ_W-1:0] ctx_seq;
  wire [CONTEXTS*EBUF_AW-1:0] ctx_head;
  wire [  CONTEXTS*LEN_W-1:0] ctx_len;
  wire [ CONTEXTS*BCNT_W-1:0] ctx_bcnt;
  wire [        CONTEXTS-1:0] ctx_err;
  wire [CONTEXTS*EBUF_AW-1:0] ctx_tail;

  // Arriving packet
  wire [          FLOW_W-1:0] done_flow;
  wire [      CONTEXT_AW-1:0] done_context;
  wire [          DESC_W-1:0] done_desc;
  wire                        done_linked;
  wire [         EBUF_AW-1:0] done_tail;

  // Picked packet
  wire [        CONTEXTS-1:0] pop_hot;
  wire [      CONTEXT_AW-1:0] pop_context;
  wire [       NUM_FLOWS-1:0] flow_refill;
  wire                        pop_refill;

  // Refill of a popped head from the link table
  reg                         refill_request_reg;
  reg  [      CONTEXT_AW-1:0] refill_request_context_reg;
  reg  [         EBUF_AW-1:0] refill_request_addr_reg;
  reg                         refill_valid_reg;
  reg  [      CONTEXT_AW-1:0] refill_context_reg;
  wire [          DESC_W-1:0] refill_desc;
  wire [         EBUF_AW-1:0] refill_head;
  wire                        refill_more;
  reg  [         EBUF_AW-1:0] refill_addr_reg;
  wire                        link_single;
  wire                        link_double;
  wire [ `LPPS_ERR_SYN_W-1:0] link_syndrome;

  // Set by an uncorrectable packet link or a stop of the output buffer,
  // cleared only by reset
  reg                         stopped_reg;

  assign done_context = {s_done_plane[PLANE_IW-1:0], done_flow};
  assign done_desc    = {s_done_head, s_done_seq, s_done_len, s_done_bcnt, s_done_err};

  generate
    if (SRC_W < `LPPS_PORT_W) begin : g_narrow
      wire [`LPPS_PORT_W-SRC_W-1:0] unused_src;
      assign unused_src = s_done_src[`LPPS_PORT_W-1:SRC_W];
    end

    if (NUM_CLASSES > 1) begin : g_classes
      assign done_flow = {s_done_class[CLASS_IW-1:0], s_done_src[SRC_W-1:0]};
    end else begin : g_one_class
      assign done_flow = s_done_src[SRC_W-1:0];
    end
  endgenerate

  // A packet for a list that holds or awaits a head is linked behind the tail
  assign done_linked = ctx_valid[done_context] || ctx_pending[done_context];
  assign done_tail   = ctx_tail[done_context*EBUF_AW+:EBUF_AW];

  // Contexts
  generate
    for (x = 0; x < CONTEXTS; x = x + 1) begin : g_context
      reg                valid_reg;
      reg                pending_reg;
      reg                more_reg;
      reg  [  SEQ_W-1:0] seq_reg;
      reg  [EBUF_AW-1:0] head_reg;
      reg  [  LEN_W-1:0] len_reg;
      reg  [ BCNT_W-1:0] bcnt_reg;
      reg                err_reg;
      reg  [EBUF_AW-1:0] tail_reg;
      wire               append;
      wire               refill;
      wire               load;
      wire [ DESC_W-1:0] load_desc;

      assign append = s_done_valid && (done_context == x);
      assign refill = refill_valid_reg && (refill_context_reg == x);

      // An empty list that is not waiting for a refill takes the packet as
      // its head. While a refill is pending, more_reg is left alone because
      // the refill works it out again.
      assign load = refill || (append && !valid_reg && !pending_reg);
      assign load_desc = refill ? refill_desc : done_desc;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg   <= 1'b0;
          pending_reg <= 1'b0;
          more_reg    <= 1'b0;
        end else if (refill) begin
          valid_reg   <= 1'b1;
          pending_reg <= 1'b0;
          more_reg    <= refill_more;
        end else if (pop_hot[x]) begin
          valid_reg   <= 1'b0;
          pending_reg <= more_reg || append;
        end else if (append) begin
          valid_reg <= valid_reg || !pending_reg;
          more_reg  <= valid_reg;
        end
      end

      always @(posedge clk) begin
        if (load) begin
          {head_reg, seq_reg, len_reg, bcnt_reg, err_reg} <= load_desc;
        end
        if (append) begin
          tail_reg <= s_done_head;
        end
      end

      assign ctx_valid[x]                 = valid_reg;
      assign ctx_pending[x]               = pending_reg;
      assign ctx_more[x]                  = more_reg;
      assign ctx_seq[x*SEQ_W+:SEQ_W]      = seq_reg;
      assign ctx_head[x*EBUF_AW+:EBUF_AW] = head_reg;
      assign ctx_len[x*LEN_W+:LEN_W]      = len_reg;
      assign ctx_bcnt[x*BCNT_W+:BCNT_W]   = bcnt_reg;
      assign ctx_err[x]                   = err_reg;
      assign ctx_tail[x*EBUF_AW+:EBUF_AW] = tail_reg;
    end
  endgenerate

  // Flows
  wire [        NUM_FLOWS-1:0] flow_ready_next;
  wire [NUM_FLOWS*PLANE_W-1:0] flow_plane;
  wire [NUM_FLOWS*EBUF_AW-1:0] cand_head;
  wire [  NUM_FLOWS*LEN_W-1:0] cand_len;
  wire [ NUM_FLOWS*BCNT_W-1:0] cand_bcnt;
  wire [        NUM_FLOWS-1:0] cand_err;

  // A packet that goes straight to the head of an empty list counts for
  // readiness in its arrival cycle, which saves a cycle of latency.
  wire [  NUM_FLOWS*SEQ_W-1:0] flow_expected;
  wire                         done_to_head;
  wire [            SEQ_W-1:0] done_expected;
  wire                         done_now;
  wire                         done_next;

  assign done_to_head  = s_done_valid && !done_linked;
  assign done_expected = flow_expected[done_flow*SEQ_W+:SEQ_W];
  assign done_now      = done_to_head && (s_done_seq == done_expected);
  assign done_next     = done_to_head && (s_done_seq == done_expected + 1'b1);

  generate
    for (f = 0; f < NUM_FLOWS; f = f + 1) begin : g_flow
      localparam [FLOW_W-1:0] FLOW = f;
      reg     [     SEQ_W-1:0] expected_reg;
      reg                      ready_reg;
      reg     [   PLANE_W-1:0] plane_reg;
      wire    [     SEQ_W-1:0] expected_next;
      wire    [NUM_PLANES-1:0] match_now;
      wire    [NUM_PLANES-1:0] match_next;
      reg     [   PLANE_W-1:0] plane_now;
      reg     [   PLANE_W-1:0] plane_next;
      wire                     picked;
      wire                     arrival;
      wire                     ready_now;
      wire                     ready_next;
      wire                     ready;
      wire    [CONTEXT_AW-1:0] cand_context;
      integer                  i;

      assign expected_next = expected_reg + 1'b1;
      assign picked        = s_pick_valid && s_pick_flow[f];
      assign arrival       = (done_flow == FLOW);

      // The plane that gives E this cycle still shows E in its head, so it
      // cannot match E + 1. Its next head is loaded from the link table and
      // counts from the cycle after.
      for (p = 0; p < NUM_PLANES; p = p + 1) begin : g_plane
        assign match_now[p] = ctx_valid[p*NUM_FLOWS+f] &&
            (ctx_seq[(p*NUM_FLOWS+f)*SEQ_W+:SEQ_W] == expected_reg);
        assign match_next[p] = ctx_valid[p*NUM_FLOWS+f] &&
            (ctx_seq[(p*NUM_FLOWS+f)*SEQ_W+:SEQ_W] == expected_next);
      end

      // Sequence numbers in the buffer are distinct within a flow, so at
      // most one candidate matches and the plane numbers can be ORed.
      assign ready_now  = |match_now || (arrival && done_now);
      assign ready_next = |match_next || (arrival && done_next);

      always @(*) begin
        plane_now  = (arrival && done_now) ? s_done_plane : {PLANE_W{1'b0}};
        plane_next = (arrival && done_next) ? s_done_plane : {PLANE_W{1'b0}};
        for (i = 0; i < NUM_PLANES; i = i + 1) begin
          if (match_now[i]) begin
            plane_now = plane_now | i[PLANE_W-1:0];
          end
          if (match_next[i]) begin
            plane_next = plane_next | i[PLANE_W-1:0];
          end
        end
      end

      assign ready = !stopped_reg && !s_stop && (picked ? ready_next : ready_now);

      always @(posedge clk) begin
        if (!rst_n) begin
          expected_reg <= {SEQ_W{1'b0}};
          ready_reg    <= 1'b0;
          plane_reg    <= {PLANE_W{1'b0}};
        end else begin
          ready_reg <= ready;
          if (picked) begin
            expected_reg <= expected_next;
            plane_reg    <= plane_next;
          end else begin
            plane_reg <= plane_now;
          end
        end
      end

      assign flow_ready_next[f] = ready;

      assign flow_expected[f*SEQ_W+:SEQ_W] = expected_reg;

      // Head of the ready plane
      assign cand_context = {plane_reg[PLANE_IW-1:0], FLOW};

      assign m_ready[f] = ready_reg;
      assign flow_plane[f*PLANE_W+:PLANE_W] = plane_reg;
      assign cand_head[f*EBUF_AW+:EBUF_AW] = ctx_head[cand_context*EBUF_AW+:EBUF_AW];
      assign cand_len[f*LEN_W+:LEN_W] = ctx_len[cand_context*LEN_W+:LEN_W];
      assign cand_bcnt[f*BCNT_W+:BCNT_W] = ctx_bcnt[cand_context*BCNT_W+:BCNT_W];
      assign cand_err[f] = ctx_err[cand_context];

      // Refill wanted if this flow's candidate is popped
      assign flow_refill[f] = ctx_more[cand_context] ||
          (s_done_valid && (done_context == cand_context));

      for (p = 0; p < NUM_PLANES; p = p + 1) begin : g_pop
        localparam [PLANE_W-1:0] PLANE = p;
        assign pop_hot[p*NUM_FLOWS+f] = picked && (plane_reg == PLANE);
      end
    end
  endgenerate

  // Readiness per class, registered beside the flows so that the class
  // arbiter does not have to OR the flow flags
  reg     [NUM_CLASSES-1:0] class_ready_reg;
  integer                   class_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      class_ready_reg <= {NUM_CLASSES{1'b0}};
    end else begin
      for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin
        class_ready_reg[class_index] <= |flow_ready_next[class_index*NUM_PORTS+:NUM_PORTS];
      end
    end
  end

  assign m_class_ready = class_ready_reg;

  // Picked descriptor, an AND-OR over the one-hot flow
  reg     [PLANE_W-1:0] pick_plane;
  reg     [EBUF_AW-1:0] pick_head;
  reg     [  LEN_W-1:0] pick_len;
  reg     [ BCNT_W-1:0] pick_bcnt;
  reg                   pick_err;
  reg     [ FLOW_W-1:0] pick_flow_index;
  integer               k;

  always @(*) begin
    pick_plane      = {PLANE_W{1'b0}};
    pick_head       = {EBUF_AW{1'b0}};
    pick_len        = {LEN_W{1'b0}};
    pick_bcnt       = {BCNT_W{1'b0}};
    pick_err        = 1'b0;
    pick_flow_index = {FLOW_W{1'b0}};
    for (k = 0; k < NUM_FLOWS; k = k + 1) begin
      if (s_pick_flow[k]) begin
        pick_plane      = pick_plane | flow_plane[k*PLANE_W+:PLANE_W];
        pick_head       = pick_head | cand_head[k*EBUF_AW+:EBUF_AW];
        pick_len        = pick_len | cand_len[k*LEN_W+:LEN_W];
        pick_bcnt       = pick_bcnt | cand_bcnt[k*BCNT_W+:BCNT_W];
        pick_err        = pick_err | cand_err[k];
        pick_flow_index = pick_flow_index | k[FLOW_W-1:0];
      end
    end
  end

  assign m_flow_len   = cand_len;
  assign m_pick_plane = pick_plane;
  assign m_pick_head  = pick_head;
  assign m_pick_len   = pick_len;
  assign m_pick_bcnt  = pick_bcnt;
  assign m_pick_err   = pick_err;

  // A popped head is refilled when more packets wait behind it, including
  // one that is being linked in this very cycle. Every flow works this out
  // for its own candidate, so the pick only selects a flag.
  assign pop_context  = {pick_plane[PLANE_IW-1:0], pick_flow_index};
  assign pop_refill   = |(s_pick_flow & flow_refill);

  always @(posedge clk) begin
    if (!rst_n) begin
      refill_request_reg <= 1'b0;
      refill_valid_reg   <= 1'b0;
    end else begin
      refill_request_reg <= s_pick_valid && pop_refill;
      refill_valid_reg   <= refill_request_reg;
    end
  end

  always @(posedge clk) begin
    if (s_pick_valid) begin
      refill_request_context_reg <= pop_context;
      refill_request_addr_reg    <= pick_head;
    end
    if (refill_request_reg) begin
      refill_context_reg <= refill_request_context_reg;
      refill_addr_reg    <= refill_request_addr_reg;
    end
  end

  // The refilled head is the last packet of its list unless the tail has
  // moved past it or a packet joins in the same cycle.
  assign refill_head = refill_desc[DESC_W-1-:EBUF_AW];
  assign refill_more = (refill_head != ctx_tail[refill_context_reg*EBUF_AW+:EBUF_AW]) ||
      (s_done_valid && (done_context == refill_context_reg));

  // Packet links
  lpps_ecc_table #(
      .DEPTH(EBUF_CELLS),
      .WIDTH(DESC_W)
  ) u_link (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_en          (refill_request_reg),
      .rd_addr        (refill_request_addr_reg),
      .rd_data        (refill_desc),
      .rd_err_single  (link_single),
      .rd_err_double  (link_double),
      .rd_err_addr    (),
      .rd_err_syndrome(link_syndrome),
      .wr_en          (s_done_valid && done_linked),
      .wr_addr        (done_tail),
      .wr_data        (s_link_desc)
  );

  // Link errors. A corrected link is loaded as usual. An uncorrectable one
  // may carry a wrong head, length or sequence number, so we stop every flow
  // from the cycle after and start no further packet until reset. Packets
  // already picked still leave whole, and the corrupted head is never picked
  // because its readiness is first registered while the stop is in force.
  wire link_corrected;
  wire link_failed;

  assign link_corrected = refill_valid_reg && link_single;
  assign link_failed    = refill_valid_reg && link_double;

  reg                        ecc_corr_reg;
  reg                        ecc_uncorr_reg;
  reg [`LPPS_ERR_ADDR_W-1:0] log_addr_reg;
  reg [ `LPPS_ERR_SYN_W-1:0] log_syndrome_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stopped_reg      <= 1'b0;
      ecc_corr_reg     <= 1'b0;
      ecc_uncorr_reg   <= 1'b0;
      log_addr_reg     <= {`LPPS_ERR_ADDR_W{1'b0}};
      log_syndrome_reg <= {`LPPS_ERR_SYN_W{1'b0}};
    end else begin
      stopped_reg    <= stopped_reg || link_failed || s_stop;
      ecc_corr_reg   <= link_corrected;
      ecc_uncorr_reg <= link_failed;
      if (link_corrected || link_failed) begin
        log_addr_reg     <= {{(`LPPS_ERR_ADDR_W - EBUF_AW) {1'b0}}, refill_addr_reg};
        log_syndrome_reg <= link_syndrome;
      end
    end
  end

  assign m_ecc_corr         = ecc_corr_reg;
  assign m_ecc_uncorr       = ecc_uncorr_reg;
  assign m_ecc_log_valid    = ecc_corr_reg || ecc_uncorr_reg;
  assign m_ecc_log_addr     = log_addr_reg;
  assign m_ecc_log_syndrome = log_syndrome_reg;

endmodule
