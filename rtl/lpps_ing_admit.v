// Ingress admission counters
`include "lpps_defs.vh"

// We keep the free cell count of the input buffer and the cells of every
// (output, class) queue. A first beat reserves its declared length in the
// queues of its header, a short packet releases what it did not use, and a
// leave takes one cell off its queue. The fit terms of the packet in decision
// are read from these counters and the class threshold.
module lpps_ing_admit #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter IBUF_CELLS  = `LPPS_IBUF_CELLS,
    parameter WIDE_W      = `LPPS_CNT_W + 3
) (
    input wire clk,
    input wire rst_n,

    input wire                     beat_first,
    input wire [`LPPS_CLASS_W-1:0] hdr_class,
    input wire [  `LPPS_LEN_W-1:0] hdr_len,
    input wire [    NUM_PORTS-1:0] hdr_dests,
    input wire [`LPPS_CLASS_W-1:0] target_class,
    input wire [    NUM_PORTS-1:0] target_dests,
    input wire [       WIDE_W-1:0] reserve,
    input wire [       WIDE_W-1:0] hdr_threshold,

    input wire                   admit_event,
    input wire                   release_event,
    input wire [`LPPS_LEN_W-1:0] reserve_cells,
    input wire [`LPPS_LEN_W-1:0] release_cells,
    input wire                   packet_end,
    input wire [`LPPS_LEN_W-1:0] pkt_cells,
    input wire [ `LPPS_PORT_W:0] hdr_fanout,

    input wire                     s_leave_valid,
    input wire [ `LPPS_PORT_W-1:0] s_leave_dest,
    input wire [`LPPS_CLASS_W-1:0] s_leave_class,
    input wire                     s_free_valid,

    output wire                                         fits,
    output wire                                         lossy_fits,
    output wire                                         desc_fits,
    output wire [                           WIDE_W-1:0] free_lossy,
    output wire [                      `LPPS_CNT_W-1:0] free_count,
    output wire [NUM_PORTS*NUM_CLASSES*`LPPS_CNT_W-1:0] queue_count
);

  localparam CLASS_W = `LPPS_CLASS_W;
  localparam LEN_W = `LPPS_LEN_W;
  localparam CNT_W = `LPPS_CNT_W;
  localparam NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam QUEUE_W = $clog2(NUM_QUEUES);
  localparam DEST_W = QUEUE_W - CLASS_W;
  localparam DIFF_W = WIDE_W + 1;

  localparam [CNT_W-1:0] FREE_RESET = IBUF_CELLS;

  integer                       queue;

  reg     [          CNT_W-1:0] free_reg;
  reg     [          CNT_W-1:0] queue_reg    [0:NUM_QUEUES-1];

  wire    [        QUEUE_W-1:0] leave_queue;
  wire    [         DIFF_W-1:0] free_margin;
  wire    [      NUM_PORTS-1:0] target_fits;
  wire    [NUM_PORTS*CNT_W-1:0] target_next;
  wire    [          CNT_W-1:0] free_base;
  wire    [          CNT_W-1:0] free_next;
  wire    [          CNT_W-1:0] leave_count;
  wire                          target_write;

  // Fit terms
  assign fits = {{(CNT_W - LEN_W) {1'b0}}, hdr_len} <= free_reg;
  assign free_margin = {{(DIFF_W - CNT_W) {1'b0}}, free_reg} - {1'b0, reserve};
  assign free_lossy = free_margin[DIFF_W-1] ? {WIDE_W{1'b0}} : free_margin[WIDE_W-1:0];
  assign free_count = free_reg;

  // Per destination, the queue of the packet's class. A first beat checks and
  // reserves in the queues of its header, a later beat releases in those of
  // its packet.
  genvar dest;
  generate
    for (dest = 0; dest < NUM_PORTS; dest = dest + 1) begin : g_target
      localparam [DEST_W-1:0] DEST_INDEX = dest;

      wire [ CNT_W-1:0] count;
      wire [ CNT_W-1:0] hdr_count;
      wire [WIDE_W-1:0] sum;
      wire              leave_here;
      wire [ CNT_W-1:0] reserve_sum;
      wire [ CNT_W-1:0] release_sum;

      // Only a first beat is checked, so the check reads the header's class
      // straight from its register
      assign hdr_count = queue_reg[{DEST_INDEX, hdr_class}];
      assign sum = {{(WIDE_W - CNT_W) {1'b0}}, hdr_count} + {{(WIDE_W - LEN_W) {1'b0}}, hdr_len};
      assign count = queue_reg[{DEST_INDEX, target_class}];
      assign target_fits[dest] = !hdr_dests[dest] || (sum <= hdr_threshold);

      // Only a queue of the packet can take a reservation or a release, and
      // only the leaving queue can drop by one. The leave goes into each sum
      // as a third term or a carry, so both candidates take one adder.
      assign leave_here = s_leave_valid && (leave_queue == {DEST_INDEX, target_class});
      assign reserve_sum = count + {{(CNT_W - LEN_W) {1'b0}}, reserve_cells} + {CNT_W{leave_here}};
      assign release_sum = count + ~{{(CNT_W - LEN_W) {1'b0}}, release_cells} +
          {{(CNT_W - 1) {1'b0}}, !leave_here};
      assign target_next[dest*CNT_W+:CNT_W] = beat_first ? reserve_sum : release_sum;
    end
  endgenerate

  assign lossy_fits = ({{(WIDE_W - LEN_W) {1'b0}}, hdr_len} <= free_lossy) && (&target_fits);

  // Free count. Admission and release never come in one cycle, so both
  // candidates are built beside the base and picked late.
  assign free_base = free_reg + {{(CNT_W - 1) {1'b0}}, s_free_valid};
  assign free_next = admit_event ? free_base - {{(CNT_W - LEN_W) {1'b0}}, reserve_cells} :
      release_event ? free_base + {{(CNT_W - LEN_W) {1'b0}}, release_cells} : free_base;

  // Occupancies
  assign leave_queue = {s_leave_dest[DEST_W-1:0], s_leave_class};
  assign leave_count = queue_reg[leave_queue] - 1'b1;
  assign target_write = admit_event || release_event;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= FREE_RESET;
      for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin
        queue_reg[queue] <= {CNT_W{1'b0}};
      end
    end else begin
      free_reg <= free_next;
      for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin
        if (target_write && (queue[CLASS_W-1:0] == target_class) &&
            target_dests[queue/NUM_CLASSES]) begin
          queue_reg[queue] <= target_next[(queue/NUM_CLASSES)*CNT_W+:CNT_W];
        end else if (s_leave_valid && (leave_queue == queue[QUEUE_W-1:0])) begin
          queue_reg[queue] <= leave_count;
        end
      end
    end
  end

  genvar flat;
  generate
    for (flat = 0; flat < NUM_QUEUES; flat = flat + 1) begin : g_count
      assign queue_count[flat*CNT_W+:CNT_W] = queue_reg[flat];
    end
  endgenerate

`ifdef LPPS_NO_MCAST
  // A unicast packet holds at least one cell per descriptor
  assign desc_fits = 1'b1;

  wire unused_descriptor_inputs;
  assign unused_descriptor_inputs = |{1'b0, packet_end, pkt_cells, hdr_fanout};
`else
  // Descriptors. A queued copy holds one of the input buffer's IBUF_CELLS
  // descriptors until its last cell leaves, which we cannot see. So we bound
  // the copies of each queue by its cells outside the packet being received,
  // because a queued copy still holds a cell, and keep per queue the slack of
  // that bound: cells less copies counted. A packet end adds its stored cells
  // and one copy to each of its queues, and a leave takes a cell, or a copy
  // as well when the slack is already 0. The copies counted over all queues
  // are never below the descriptors in use, and a packet is admitted only when
  // they leave room for all its copies.
  localparam PORT_W = `LPPS_PORT_W;
  localparam FANOUT_W = PORT_W + 1;
  localparam [CNT_W-1:0] DESC_COUNT = IBUF_CELLS;
  localparam [CNT_W-1:0] ONE_SLACK = 1;

  reg  [     CNT_W-1:0] slack_reg         [0:NUM_QUEUES-1];
  reg  [NUM_QUEUES-1:0] empty_reg;
  reg  [     CNT_W-1:0] desc_room_reg;
  wire [  FANOUT_W-1:0] end_copies;
  wire [     CNT_W-1:0] end_slack         [ 0:NUM_PORTS-1];
  wire                  leave_targeted;
  wire [     CNT_W-1:0] leave_slack;
  wire [     CNT_W-1:0] leave_kept;
  wire [     CNT_W-1:0] leave_ended;
  wire [     CNT_W-1:0] leave_later;
  wire [ NUM_PORTS-1:0] end_empty;
  wire                  leave_kept_empty;
  wire                  leave_ended_empty;
  wire                  trim_kept;
  wire                  trim_ended;
  wire [     CNT_W-1:0] room_up;
  wire [     CNT_W-1:0] room_kept;
  wire [     CNT_W-1:0] room_ended;

  assign desc_fits = ({{(CNT_W - FANOUT_W) {1'b0}}, hdr_fanout} <= desc_room_reg);
  assign end_copies = hdr_fanout;

  // A leave on a queue that the packet end of the same cycle grows by one
  // cell only cannot take the new copy back, and with more cells it takes none.
  // The admission decision makes the packet end late in the cycle, so every
  // value it picks from is worked out beside it.
  assign leave_targeted = (s_leave_class == target_class) && target_dests[s_leave_dest[DEST_W-1:0]];
  assign leave_slack = slack_reg[leave_queue];
  assign leave_kept = slack_left(leave_slack);
  assign leave_later = slack_left(leave_slack + {{(CNT_W - LEN_W) {1'b0}}, pkt_cells});
  assign leave_ended = beat_first ? leave_kept : leave_later;
  assign leave_kept_empty = (leave_slack <= ONE_SLACK);
  assign leave_ended_empty = beat_first ? leave_kept_empty :
      ((leave_slack + {{(CNT_W - LEN_W) {1'b0}}, pkt_cells}) <= ONE_SLACK);

  // Whether each slack is 0 is kept in a flop beside it, so that a leave from
  // the input buffer finds it through a one-bit select
  assign trim_kept = s_leave_valid && empty_reg[leave_queue];
  assign trim_ended = trim_kept && !(leave_targeted && !beat_first);

  // The room takes a trimmed copy back as a select between the count and the
  // count plus one. An add of the trim bit would be shared by synthesis with
  // the packet end's subtraction, which puts the packet end in front of it.
  assign room_up = desc_room_reg + 1'b1;
  assign room_kept = trim_kept ? room_up : desc_room_reg;
  assign room_ended = (trim_ended ? room_up : desc_room_reg) -
      {{(CNT_W - FANOUT_W) {1'b0}}, end_copies};

  generate
    for (dest = 0; dest < NUM_PORTS; dest = dest + 1) begin : g_slack
      localparam [DEST_W-1:0] DEST_INDEX = dest;

      wire [CNT_W-1:0] slack_later;

      // A first beat is a packet's first cell and adds nothing to the slack
      assign slack_later = slack_reg[{DEST_INDEX, target_class}] +
          {{(CNT_W - LEN_W) {1'b0}}, pkt_cells};
      assign end_slack[dest] = beat_first ? slack_reg[{DEST_INDEX, target_class}] : slack_later;
      assign end_empty[dest] = beat_first ? empty_reg[{DEST_INDEX, target_class}] :
          (slack_later == {CNT_W{1'b0}});
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_room_reg <= DESC_COUNT;
      for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin
        slack_reg[queue] <= {CNT_W{1'b0}};
      end
      empty_reg <= {NUM_QUEUES{1'b1}};
    end else begin
      desc_room_reg <= packet_end ? room_ended : room_kept;
      for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin
        if (s_leave_valid && (leave_queue == queue[QUEUE_W-1:0])) begin
          slack_reg[queue] <= (packet_end && leave_targeted) ? leave_ended : leave_kept;
          empty_reg[queue] <= (packet_end && leave_targeted) ? leave_ended_empty : leave_kept_empty;
        end else if (packet_end && (queue[CLASS_W-1:0] == target_class) &&
                     target_dests[queue/NUM_CLASSES]) begin
          slack_reg[queue] <= end_slack[queue/NUM_CLASSES];
          empty_reg[queue] <= end_empty[queue/NUM_CLASSES];
        end
      end
    end
  end

  function [CNT_W-1:0] slack_left;
    input [CNT_W-1:0] slack;
    begin
      slack_left = (slack == {CNT_W{1'b0}}) ? {CNT_W{1'b0}} : slack - 1'b1;
    end
  endfunction
`endif

  wire unused_leave_dest;
  assign unused_leave_dest = |{1'b0, s_leave_dest};

endmodule
