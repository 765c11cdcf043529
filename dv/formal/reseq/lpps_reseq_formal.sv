// Formal harness for resequencer order
`include "lpps_defs.vh"

module lpps_reseq_formal #(
    parameter int READY_LIMIT  = 4,
    parameter int ORDER_CHECKS = 1
) (
    input logic       clk,
    input logic       done_valid,
    input logic       done_plane,
    input logic       done_src,
    input logic [1:0] done_offset,
    input logic       pick_request,
    input logic       pick_src,
    input logic       stop
);

  // Two inputs and two planes on class 0. The unit derives its context index
  // from the full plane and class fields, so it is built with four of each
  // and the other planes and classes are left idle.
  localparam int NUM_PORTS = 2;
  localparam int NUM_PLANES = 4;
  localparam int NUM_CLASSES = 4;
  localparam int NUM_FLOWS = NUM_PORTS * NUM_CLASSES;
  localparam int EBUF_CELLS = 8;
  localparam int EBUF_AW = 3;
  localparam int WINDOW = 4;
  localparam int SEQ_W = `LPPS_SEQ_W;

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // Completed packets of flow f are tracked by their distance from the next
  // sequence number to release. A packet's first cell address is its flow
  // and the low bits of its sequence number, which keeps addresses distinct
  // among the packets held.
  logic [  SEQ_W-1:0] release_seq    [NUM_PORTS];
  logic [ WINDOW-1:0] held           [NUM_PORTS];
  logic [ WINDOW-1:0] held_plane     [NUM_PORTS];
  logic [ WINDOW-1:0] later_on_plane;
  logic [  SEQ_W-1:0] done_seq;
  logic [EBUF_AW-1:0] done_head;

  assign done_seq  = release_seq[done_src] + SEQ_W'(done_offset);
  assign done_head = {done_src, done_seq[1:0]};

  always_comb begin
    for (int slot = 0; slot < WINDOW; slot++) begin
      later_on_plane[slot] = held[done_src][slot] && (held_plane[done_src][slot] == done_plane) &&
          (slot > int'(done_offset));
    end
  end

  // Each sequence number completes once, and a plane completes the packets
  // of a flow in sequence order
  always_comb begin
    if (rst_n && done_valid) begin
      assume (!held[done_src][done_offset]);
      assume (later_on_plane == '0);
    end
  end

  // The output buffer's stop is sticky until reset, and the resequencer
  // registers it on entry. We let it rise in any cycle after reset.
  logic stop_seen;

  always_ff @(posedge clk) stop_seen <= rst_n && (stop_seen || stop);

  always_comb begin
    if (rst_n && stop_seen) assume (stop);
  end

  // The scheduler picks one ready flow
  logic [  NUM_FLOWS-1:0] ready;
  logic [NUM_CLASSES-1:0] class_ready;
  logic                   pick_valid;
  logic [  NUM_FLOWS-1:0] pick_flow;

  assign pick_valid = pick_request && ready[pick_src];
  assign pick_flow  = pick_valid ? (NUM_FLOWS'(1) << pick_src) : '0;

  logic [NUM_FLOWS*`LPPS_LEN_W-1:0] flow_len;
  logic [        `LPPS_PLANE_W-1:0] out_plane;
  logic [              EBUF_AW-1:0] out_head;
  logic [          `LPPS_LEN_W-1:0] out_len;
  logic [         `LPPS_BCNT_W-1:0] out_bcnt;
  logic                             out_err;

  lpps_reseq_lists #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_PLANES (NUM_PLANES),
      .NUM_CLASSES(NUM_CLASSES),
      .EBUF_CELLS (EBUF_CELLS),
      .EBUF_AW    (EBUF_AW)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_done_valid (done_valid && rst_n),
      .s_done_plane ({1'b0, done_plane}),
      .s_done_src   ({3'b000, done_src}),
      .s_done_class (2'd0),
      .s_done_seq   (done_seq),
      .s_done_head  (done_head),
      .s_done_len   (8'd1),
      .s_done_bcnt  (6'd0),
      .s_done_err   (1'b0),
      .s_stop       (stop),
      .s_link_desc  ({done_head, done_seq, 8'd1, 6'd0, 1'b0}),
      .m_ready      (ready),
      .m_class_ready(class_ready),
      .m_flow_len   (flow_len),
      .s_pick_valid (pick_valid),
      .s_pick_flow  (pick_flow),
      .m_pick_plane (out_plane),
      .m_pick_head  (out_head),
      .m_pick_len   (out_len),
      .m_pick_bcnt  (out_bcnt),
      .m_pick_err   (out_err)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int src = 0; src < NUM_PORTS; src++) begin
        release_seq[src] <= '0;
        held[src]        <= '0;
      end
    end else begin
      for (int src = 0; src < NUM_PORTS; src++) begin
        automatic logic [WINDOW-1:0] bits = held[src];
        automatic logic [WINDOW-1:0] planes = held_plane[src];

        if (done_valid && done_src == 1'(src)) begin
          bits[done_offset]   = 1'b1;
          planes[done_offset] = done_plane;
        end

        if (pick_valid && pick_src == 1'(src)) begin
          bits   = bits >> 1;
          planes = planes >> 1;
          release_seq[src] <= release_seq[src] + 1'b1;
        end

        held[src]       <= bits;
        held_plane[src] <= planes;
      end
    end
  end

  // A release is the next packet of its flow, present, and released once
  always_comb begin
    if (ORDER_CHECKS != 0 && rst_n && pick_valid) begin
      assert (held[pick_src][0]);
      assert (out_head == {pick_src, release_seq[pick_src][1:0]});
      assert (out_plane == {1'b0, held_plane[pick_src][0]});
    end
  end

  // Ready only with the next packet present, and never kept waiting by a
  // later packet for more than READY_LIMIT cycles before a stop
  logic [2:0] waiting[NUM_PORTS];

  always_ff @(posedge clk) begin
    for (int src = 0; src < NUM_PORTS; src++) begin
      if (!rst_n || !held[src][0] || ready[src]) begin
        waiting[src] <= '0;
      end else if (waiting[src] != 3'd7) begin
        waiting[src] <= waiting[src] + 3'd1;
      end
    end
  end

  always_comb begin
    if (ORDER_CHECKS != 0 && rst_n) begin
      for (int src = 0; src < NUM_PORTS; src++) begin
        assert (!ready[src] || held[src][0]);
        assert (stop_seen || waiting[src] < READY_LIMIT);
      end
      assert (ready[NUM_FLOWS-1:NUM_PORTS] == '0);
    end
  end

  // Nothing is ready from the cycle after a stop, so no further packet is
  // released until reset
  always_comb begin
    if (rst_n && stop_seen) begin
      assert (ready == '0);
      assert (class_ready == '0);
    end
  end

endmodule
