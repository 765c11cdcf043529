// Ingress port
`include "lpps_defs.vh"

// We register every beat and decide a packet in the cycle after its first
// beat, against the free count and the occupancy of every destination. A
// multicast packet takes its destination bitmap from the group table at its
// first beat and keeps it. Malformed packets and refused lossy packets are
// discarded at full rate, and a lossless packet that does not fit holds TREADY
// low until it does. Stored cells reach the input buffer through a small FIFO
// that rides out its bank stalls.
module lpps_ing #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter IBUF_CELLS  = `LPPS_IBUF_CELLS,
    parameter LMAX        = `LPPS_LMAX,
    parameter PORT_INDEX  = 0
) (
    input wire clk,
    input wire rst_n,

    input  wire                        s_axis_tvalid,
    output wire                        s_axis_tready,
    input  wire [    `LPPS_CELL_W-1:0] s_axis_tdata,
    input  wire [    `LPPS_KEEP_W-1:0] s_axis_tkeep,
    input  wire                        s_axis_tlast,
    input  wire [`LPPS_TUSER_IN_W-1:0] s_axis_tuser,
    output wire [     NUM_CLASSES-1:0] s_pause,

    output wire                     m_cell_valid,
    input  wire                     m_cell_ready,
    output wire [ `LPPS_CELL_W-1:0] m_cell_data,
    output wire                     m_cell_first,
    output wire                     m_cell_last,
    output wire [ `LPPS_PORT_W-1:0] m_cell_dest,
    output wire [`LPPS_CLASS_W-1:0] m_cell_class,
    output wire [  `LPPS_LEN_W-1:0] m_cell_len,
    output wire [ `LPPS_BCNT_W-1:0] m_cell_bcnt,
    output wire                     m_cell_err,
    output wire                     m_cell_mcast,
    output wire [    NUM_PORTS-1:0] m_cell_dests,

    input wire                     s_buf_ready,
    input wire                     s_leave_valid,
    input wire [ `LPPS_PORT_W-1:0] s_leave_dest,
    input wire [`LPPS_CLASS_W-1:0] s_leave_class,
    input wire                     s_free_valid,

    input wire [               NUM_CLASSES-1:0] cfg_lossless,
    input wire [ NUM_CLASSES*`LPPS_ALPHA_W-1:0] cfg_alpha,
    input wire [   NUM_CLASSES*`LPPS_CNT_W-1:0] cfg_headroom,
    input wire [`LPPS_NUM_GROUPS*NUM_PORTS-1:0] cfg_mcast_group,

    output wire                     m_drop_valid,
    output wire [`LPPS_CLASS_W-1:0] m_drop_class,
    output wire                     m_malformed_valid,
    output wire                     m_lenerr_valid
);

  localparam CELL_W = `LPPS_CELL_W;
  localparam KEEP_W = `LPPS_KEEP_W;
  localparam PORT_W = `LPPS_PORT_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam LEN_W = `LPPS_LEN_W;
  localparam BCNT_W = `LPPS_BCNT_W;
  localparam ALPHA_W = `LPPS_ALPHA_W;
  localparam CNT_W = `LPPS_CNT_W;
  localparam NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam QUEUE_W = $clog2(NUM_QUEUES);
  localparam DEST_W = QUEUE_W - CLASS_W;

  // Alpha code 4 is a factor of one, and code 7 the largest shift up
  localparam [ALPHA_W-1:0] ALPHA_ONE = 4;
  localparam SHIFT_UP_MAX = 3;

  // Wide enough for four headrooms plus LMAX, or for 8 F
  localparam WIDE_W = CNT_W + SHIFT_UP_MAX;
  localparam DIFF_W = WIDE_W + 1;

  // Line rate needs two entries, and the other two absorb bank stalls
  localparam FIFO_DEPTH = 4;
  localparam FIFO_CW = $clog2(FIFO_DEPTH + 1);
`ifdef LPPS_NO_MCAST
  localparam CELL_INFO_W = 1 + 1 + PORT_W + CLASS_W + LEN_W + BCNT_W + 1;
`else
  localparam CELL_INFO_W = 1 + 1 + PORT_W + CLASS_W + LEN_W + BCNT_W + 1 + 1 + NUM_PORTS;
`endif
  localparam FIFO_W = CELL_W + CELL_INFO_W;

  localparam [CNT_W-1:0] FREE_RESET = IBUF_CELLS;
  localparam [LEN_W-1:0] LEN_MAX = LMAX;
  localparam [PORT_W:0] PORT_LIMIT = NUM_PORTS;
  localparam [BCNT_W-1:0] BCNT_FULL = {BCNT_W{1'b1}};
  localparam [LEN_W-1:0] ONE_CELL = 1;
  localparam [WIDE_W-1:0] LMAX_WIDE = LMAX;
  localparam [NUM_PORTS-1:0] PORT_ZERO = 1;

  integer                           bit_index;
  integer                           class_index;
  integer                           queue;
  integer                           pause_class;
  integer                           port;

  // Settings as seen by the decision, one cycle after the register bus
  reg     [        NUM_CLASSES-1:0] lossless_reg;
  reg     [NUM_CLASSES*ALPHA_W-1:0] alpha_reg;
  reg     [  NUM_CLASSES*CNT_W-1:0] headroom_reg;
  reg     [             WIDE_W-1:0] reserve_reg;
  reg     [             WIDE_W-1:0] reserve_next;
  reg                               buf_ready_reg;

  // Beat register
  reg                               beat_valid_reg;
  reg                               beat_first_reg;
  reg                               beat_last_reg;
  reg     [             CELL_W-1:0] beat_data_reg;
  reg     [             BCNT_W-1:0] beat_bcnt_reg;
  reg     [             PORT_W-1:0] hdr_dest_reg;
  reg     [            CLASS_W-1:0] hdr_class_reg;
  reg     [              LEN_W-1:0] hdr_len_reg;
  reg                               hdr_mcast_reg;
  reg     [          NUM_PORTS-1:0] hdr_dests_reg;
  reg     [          NUM_PORTS-1:0] hdr_dests_next;
  reg                               in_packet_reg;
  reg                               waiting_reg;
  reg     [             BCNT_W-1:0] keep_bcnt;

  // Packet being stored or discarded
  reg                               pkt_store_reg;
  reg     [             PORT_W-1:0] pkt_dest_reg;
  reg     [            CLASS_W-1:0] pkt_class_reg;
  reg     [              LEN_W-1:0] pkt_count_reg;
  reg     [              LEN_W-1:0] pkt_remaining_reg;
  reg                               pkt_mcast_reg;
  reg     [          NUM_PORTS-1:0] pkt_dests_reg;

  // Admission counters
  reg     [              CNT_W-1:0] free_reg;
  reg     [              CNT_W-1:0] queue_reg         [0:NUM_QUEUES-1];
  reg     [        NUM_CLASSES-1:0] pause_reg;

  // Pause levels of one class
  reg     [             WIDE_W-1:0] class_threshold;
  reg     [             WIDE_W-1:0] class_headroom;
  reg     [             WIDE_W-1:0] class_count;
  reg     [             WIDE_W-1:0] pause_level;
  reg     [             WIDE_W-1:0] calm_level;
  reg                               above;
  reg                               calm;
  reg     [        NUM_CLASSES-1:0] pause_next;

  // Event strobes
  reg                               drop_valid_reg;
  reg     [            CLASS_W-1:0] drop_class_reg;
  reg                               malformed_reg;
  reg                               lenerr_reg;

  wire                              accept;
  wire                              room;
  wire                              hold;
  wire                              advance;
  wire    [            FIFO_CW-1:0] fifo_count;
  wire                              fifo_ready;
  wire    [             FIFO_W-1:0] fifo_in;
  wire    [             FIFO_W-1:0] fifo_out;

  wire    [            QUEUE_W-1:0] leave_queue;
  wire                              malformed;
  wire                              lossless;
  wire                              fits;
  wire                              lossy_fits;
  wire                              admit;
  wire    [            ALPHA_W-1:0] hdr_alpha;
  wire    [             DIFF_W-1:0] free_margin;
  wire    [             WIDE_W-1:0] free_lossy;
  wire    [             WIDE_W-1:0] hdr_threshold;
  wire                              desc_fits;

  wire                              first_event;
  wire                              admit_event;
  wire                              drop_event;
  wire                              malformed_event;
  wire                              stored;
  wire                              cell_last;
  wire                              cut_long;
  wire                              ended_short;
  wire                              release_event;
  wire    [              LEN_W-1:0] release_cells;
  wire    [              LEN_W-1:0] reserve_cells;
  wire    [              LEN_W-1:0] remaining_after;
  wire    [              LEN_W-1:0] cell_len;
  wire    [             BCNT_W-1:0] cell_bcnt;
  wire    [             PORT_W-1:0] cell_dest;
  wire    [            CLASS_W-1:0] cell_class;

  wire    [              CNT_W-1:0] free_base;
  wire    [              CNT_W-1:0] free_next;
  wire    [              CNT_W-1:0] leave_count;
  wire                              target_write;
  wire    [            CLASS_W-1:0] target_class;
  wire    [          NUM_PORTS-1:0] target_dests;
  wire    [          NUM_PORTS-1:0] target_fits;
  wire    [    NUM_PORTS*CNT_W-1:0] target_next;
  wire                              packet_end;

  // Settings
  always @(*) begin
    reserve_next = {WIDE_W{1'b0}};
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin
      if (cfg_lossless[class_index]) begin
        reserve_next = reserve_next +
            {{(WIDE_W - CNT_W) {1'b0}}, cfg_headroom[class_index*CNT_W+:CNT_W]};
      end
    end
    if (|cfg_lossless) begin
      reserve_next = reserve_next + LMAX_WIDE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lossless_reg  <= {NUM_CLASSES{1'b0}};
      alpha_reg     <= {NUM_CLASSES{ALPHA_ONE}};
      headroom_reg  <= {(NUM_CLASSES * CNT_W) {1'b0}};
      reserve_reg   <= {WIDE_W{1'b0}};
      buf_ready_reg <= 1'b0;
    end else begin
      lossless_reg  <= cfg_lossless;
      alpha_reg     <= cfg_alpha;
      headroom_reg  <= cfg_headroom;
      reserve_reg   <= reserve_next;
      buf_ready_reg <= s_buf_ready;
    end
  end

  // Input handshake. The FIFO must have room for the beat held here as well
  // as the one accepted now, because both may still be pushed.
  assign room          = ({1'b0, fifo_count} + {{FIFO_CW{1'b0}}, beat_valid_reg}) < FIFO_DEPTH;
  assign s_axis_tready = rst_n && buf_ready_reg && room && !hold;
  assign accept        = s_axis_tvalid && s_axis_tready;

  // Byte count of the last cell, 63 for an empty TKEEP
  always @(*) begin
    keep_bcnt = BCNT_FULL;
    for (bit_index = 0; bit_index < KEEP_W; bit_index = bit_index + 1) begin
      if (s_axis_tkeep[bit_index]) begin
        keep_bcnt = bit_index[BCNT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      in_packet_reg  <= 1'b0;
      waiting_reg    <= 1'b0;
    end else begin
      beat_valid_reg <= accept || hold;
      waiting_reg    <= hold;
      if (accept) begin
        in_packet_reg <= !s_axis_tlast;
      end
    end
  end

  // Destinations, read once at the first beat. A unicast packet gets the bit
  // of its output, and none when the output is outside the build.
`ifdef LPPS_NO_MCAST
  always @(*) begin
    hdr_dests_next = PORT_ZERO << s_axis_tuser[`LPPS_TUI_DEST];
  end
`else
  always @(*) begin
    if (s_axis_tuser[`LPPS_TUI_MCAST]) begin
      hdr_dests_next = cfg_mcast_group[s_axis_tuser[`LPPS_TUI_GROUP]*NUM_PORTS+:NUM_PORTS];
    end else begin
      hdr_dests_next = PORT_ZERO << s_axis_tuser[`LPPS_TUI_DEST];
    end
  end
`endif

  always @(posedge clk) begin
    if (accept) begin
      beat_first_reg <= !in_packet_reg;
      beat_last_reg  <= s_axis_tlast;
      beat_data_reg  <= s_axis_tdata;
      beat_bcnt_reg  <= s_axis_tlast ? keep_bcnt : BCNT_FULL;
      if (!in_packet_reg) begin
        hdr_dest_reg  <= s_axis_tuser[`LPPS_TUI_DEST];
        hdr_class_reg <= s_axis_tuser[`LPPS_TUI_CLASS];
        hdr_len_reg   <= s_axis_tuser[`LPPS_TUI_LEN];
        hdr_mcast_reg <= s_axis_tuser[`LPPS_TUI_MCAST];
        hdr_dests_reg <= hdr_dests_next;
      end
    end
  end

  // Header decision
`ifdef LPPS_NO_MCAST
  assign malformed = (hdr_len_reg == {LEN_W{1'b0}}) || (hdr_len_reg > LEN_MAX) ||
      ({1'b0, hdr_dest_reg} >= PORT_LIMIT) || hdr_mcast_reg;
`else
  assign malformed = (hdr_len_reg == {LEN_W{1'b0}}) || (hdr_len_reg > LEN_MAX) ||
      (hdr_mcast_reg ? (hdr_dests_reg == {NUM_PORTS{1'b0}}) : ({1'b0, hdr_dest_reg} >= PORT_LIMIT));
`endif
  // A packet that has started to wait stays lossless, so a settings write
  // cannot turn it into a drop.
  assign lossless = lossless_reg[hdr_class_reg] || waiting_reg;
  assign hdr_alpha = alpha_reg[hdr_class_reg*ALPHA_W+:ALPHA_W];

  assign fits = {{(CNT_W - LEN_W) {1'b0}}, hdr_len_reg} <= free_reg;
  assign free_margin = {{(DIFF_W - CNT_W) {1'b0}}, free_reg} - {1'b0, reserve_reg};
  assign free_lossy = free_margin[DIFF_W-1] ? {WIDE_W{1'b0}} : free_margin[WIDE_W-1:0];
  assign hdr_threshold = scaled(free_lossy, hdr_alpha);

  // Per destination, the queue of the packet's class. A first beat checks and
  // reserves in the queues of its header, a later beat releases in those of
  // its packet.
  assign target_class = beat_first_reg ? hdr_class_reg : pkt_class_reg;
  assign target_dests = beat_first_reg ? hdr_dests_reg : pkt_dests_reg;

  genvar dest;
  generate
    for (dest = 0; dest < NUM_PORTS; dest = dest + 1) begin : g_target
      localparam [DEST_W-1:0] DEST_INDEX = dest;

      wire [ CNT_W-1:0] count;
      wire [WIDE_W-1:0] sum;
      wire              leave_here;

      assign count = queue_reg[{DEST_INDEX, target_class}];
      assign sum = {{(WIDE_W - CNT_W) {1'b0}}, count} + {{(WIDE_W - LEN_W) {1'b0}}, hdr_len_reg};
      assign target_fits[dest] = !hdr_dests_reg[dest] || (sum <= hdr_threshold);

      // Only a queue of the packet can take a reservation or a release, and
      // only the leaving queue can drop by one
      assign leave_here = s_leave_valid && (leave_queue == {DEST_INDEX, target_class});
      assign target_next[dest*CNT_W+:CNT_W] = (beat_first_reg ?
          count + {{(CNT_W - LEN_W) {1'b0}}, reserve_cells} :
          count - {{(CNT_W - LEN_W) {1'b0}}, release_cells}) - {{(CNT_W - 1) {1'b0}}, leave_here};
    end
  endgenerate

  assign lossy_fits = ({{(WIDE_W - LEN_W) {1'b0}}, hdr_len_reg} <= free_lossy) && (&target_fits);

  assign admit = desc_fits && (lossless ? fits : lossy_fits);
  assign hold = beat_valid_reg && beat_first_reg && !malformed && lossless && !(fits && desc_fits);
  assign advance = beat_valid_reg && !hold;

  // Beat outcome
  assign first_event = advance && beat_first_reg;
  assign malformed_event = first_event && malformed;
  assign admit_event = first_event && !malformed && admit;
  assign drop_event = first_event && !malformed && !admit;

  assign remaining_after = pkt_remaining_reg - 1'b1;
  assign stored = admit_event || (advance && !beat_first_reg && pkt_store_reg);
  assign cut_long = beat_first_reg ? (hdr_len_reg == ONE_CELL) && !beat_last_reg :
      (remaining_after == {LEN_W{1'b0}}) && !beat_last_reg;
  assign ended_short = beat_first_reg ? (hdr_len_reg != ONE_CELL) && beat_last_reg :
      (remaining_after != {LEN_W{1'b0}}) && beat_last_reg;
  assign cell_last = beat_last_reg || cut_long;
  assign cell_len = beat_first_reg ? ONE_CELL : pkt_count_reg + 1'b1;
  assign cell_bcnt = cut_long ? BCNT_FULL : beat_bcnt_reg;
  assign cell_dest = beat_first_reg ? (hdr_mcast_reg ? {PORT_W{1'b0}} : hdr_dest_reg) : pkt_dest_reg;
  assign cell_class = beat_first_reg ? hdr_class_reg : pkt_class_reg;

  // A packet ending on its first beat reserves its one cell right away
  assign reserve_cells = beat_last_reg ? ONE_CELL : hdr_len_reg;
  assign release_event = advance && !beat_first_reg && pkt_store_reg && ended_short;
  assign release_cells = remaining_after;

  always @(posedge clk) begin
    if (!rst_n) begin
      pkt_store_reg <= 1'b0;
    end else if (first_event) begin
      pkt_store_reg <= admit_event && !cut_long;
    end else if (advance && cut_long) begin
      pkt_store_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (first_event) begin
      pkt_dest_reg      <= hdr_mcast_reg ? {PORT_W{1'b0}} : hdr_dest_reg;
      pkt_mcast_reg     <= hdr_mcast_reg;
      pkt_dests_reg     <= hdr_dests_reg;
      pkt_class_reg     <= hdr_class_reg;
      pkt_count_reg     <= ONE_CELL;
      pkt_remaining_reg <= hdr_len_reg - 1'b1;
    end else if (advance && pkt_store_reg) begin
      pkt_count_reg     <= pkt_count_reg + 1'b1;
      pkt_remaining_reg <= remaining_after;
    end
  end

  // Cell FIFO. The last cell of a unicast packet names its output in the
  // bitmap as well.
`ifdef LPPS_NO_MCAST
  assign fifo_in = {
    beat_data_reg,
    beat_first_reg,
    cell_last,
    cell_dest,
    cell_class,
    cell_len,
    cell_bcnt,
    cut_long || ended_short
  };

  assign m_cell_mcast = 1'b0;
  assign m_cell_dests = {NUM_PORTS{1'b0}};

  wire unused_packet_kind;
  assign unused_packet_kind = pkt_mcast_reg;
`else
  assign fifo_in = {
    beat_data_reg,
    beat_first_reg,
    cell_last,
    cell_dest,
    cell_class,
    cell_len,
    cell_bcnt,
    cut_long || ended_short,
    beat_first_reg ? hdr_mcast_reg : pkt_mcast_reg,
    target_dests
  };
`endif

  lpps_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FIFO_W)
  ) u_cell_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stored),
      .s_ready(fifo_ready),
      .s_data (fifo_in),
      .m_valid(m_cell_valid),
      .m_ready(m_cell_ready),
      .m_data (fifo_out),
      .count  (fifo_count)
  );

`ifdef LPPS_NO_MCAST
  assign {m_cell_data,
          m_cell_first,
          m_cell_last,
          m_cell_dest,
          m_cell_class,
          m_cell_len,
          m_cell_bcnt,
          m_cell_err} = fifo_out;
`else
  assign {m_cell_data,
          m_cell_first,
          m_cell_last,
          m_cell_dest,
          m_cell_class,
          m_cell_len,
          m_cell_bcnt,
          m_cell_err,
          m_cell_mcast,
          m_cell_dests} = fifo_out;
`endif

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

  // The packet's last stored cell, where its copies start to need descriptors
  assign packet_end = stored && cell_last;

`ifdef LPPS_NO_MCAST
  // A unicast packet holds at least one cell per descriptor
  assign desc_fits = 1'b1;

  wire unused_packet_end;
  assign unused_packet_end = packet_end;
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
  localparam FANOUT_W = PORT_W + 1;
  localparam [CNT_W-1:0] DESC_COUNT = IBUF_CELLS;

  reg     [   CNT_W-1:0] slack_reg      [0:NUM_QUEUES-1];
  reg     [   CNT_W-1:0] desc_room_reg;
  reg     [FANOUT_W-1:0] hdr_fanout;
  reg     [FANOUT_W-1:0] pkt_fanout_reg;
  wire    [FANOUT_W-1:0] end_copies;
  wire    [   CNT_W-1:0] end_slack      [ 0:NUM_PORTS-1];
  wire                   leave_targeted;
  wire                   leave_trim;
  integer                copy_port;

  always @(*) begin
    hdr_fanout = {FANOUT_W{1'b0}};
    for (copy_port = 0; copy_port < NUM_PORTS; copy_port = copy_port + 1) begin
      hdr_fanout = hdr_fanout + {{(FANOUT_W - 1) {1'b0}}, hdr_dests_reg[copy_port]};
    end
  end

  always @(posedge clk) begin
    if (first_event) begin
      pkt_fanout_reg <= hdr_fanout;
    end
  end

  assign desc_fits = ({{(CNT_W - FANOUT_W) {1'b0}}, hdr_fanout} <= desc_room_reg);
  assign end_copies = beat_first_reg ? hdr_fanout : pkt_fanout_reg;

  // A leave on a queue that the packet end of the same cycle grows by one
  // cell only cannot take the new copy back, and with more cells it takes none
  assign leave_targeted = (s_leave_class == target_class) && target_dests[s_leave_dest[DEST_W-1:0]];
  assign leave_trim = s_leave_valid && (slack_reg[leave_queue] == {CNT_W{1'b0}}) &&
      !(packet_end && leave_targeted && (cell_len != ONE_CELL));

  generate
    for (dest = 0; dest < NUM_PORTS; dest = dest + 1) begin : g_slack
      localparam [DEST_W-1:0] DEST_INDEX = dest;

      assign end_slack[dest] = slack_reg[{DEST_INDEX, target_class}] +
          {{(CNT_W - LEN_W) {1'b0}}, cell_len} - 1'b1;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_room_reg <= DESC_COUNT;
      for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin
        slack_reg[queue] <= {CNT_W{1'b0}};
      end
    end else begin
      desc_room_reg <= desc_room_reg + {{(CNT_W - 1) {1'b0}}, leave_trim} -
          (packet_end ? {{(CNT_W - FANOUT_W) {1'b0}}, end_copies} : {CNT_W{1'b0}});
      for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin
        if (s_leave_valid && (leave_queue == queue[QUEUE_W-1:0])) begin
          slack_reg[queue] <= slack_left((packet_end && leave_targeted) ?
                                         end_slack[queue/NUM_CLASSES] : slack_reg[queue]);
        end else if (packet_end && (queue[CLASS_W-1:0] == target_class) &&
                     target_dests[queue/NUM_CLASSES]) begin
          slack_reg[queue] <= end_slack[queue/NUM_CLASSES];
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

  // Pause with hysteresis, from the counters of the cycle before
  always @(*) begin
    for (pause_class = 0; pause_class < NUM_CLASSES; pause_class = pause_class + 1) begin
      class_threshold = scaled(free_lossy, alpha_reg[pause_class*ALPHA_W+:ALPHA_W]);
      class_headroom = {{(WIDE_W - CNT_W) {1'b0}}, headroom_reg[pause_class*CNT_W+:CNT_W]};
      pause_level = (class_threshold > class_headroom) ?
          class_threshold - class_headroom : {WIDE_W{1'b0}};
      calm_level = pause_level >> 1;
      above = 1'b0;
      calm = 1'b1;
      for (port = 0; port < NUM_PORTS; port = port + 1) begin
        class_count = {{(WIDE_W - CNT_W) {1'b0}}, queue_reg[port*NUM_CLASSES+pause_class]};
        if (class_count > pause_level) begin
          above = 1'b1;
        end
        if (class_count > calm_level) begin
          calm = 1'b0;
        end
      end
      pause_next[pause_class] = lossless_reg[pause_class] &&
          (above || (pause_reg[pause_class] && !calm));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pause_reg <= {NUM_CLASSES{1'b0}};
    end else begin
      pause_reg <= pause_next;
    end
  end

  assign s_pause = pause_reg & {NUM_CLASSES{rst_n}};

  // Events
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_valid_reg <= 1'b0;
      malformed_reg  <= 1'b0;
      lenerr_reg     <= 1'b0;
    end else begin
      drop_valid_reg <= drop_event;
      malformed_reg  <= malformed_event;
      lenerr_reg     <= stored && (cut_long || ended_short);
    end
  end

  always @(posedge clk) begin
    if (drop_event) begin
      drop_class_reg <= hdr_class_reg;
    end
  end

  assign m_drop_valid      = drop_valid_reg;
  assign m_drop_class      = drop_class_reg;
  assign m_malformed_valid = malformed_reg;
  assign m_lenerr_valid    = lenerr_reg;

  // F times alpha, as a shift
  function [WIDE_W-1:0] scaled;
    input [WIDE_W-1:0] value;
    input [ALPHA_W-1:0] code;
    begin
      if (code >= ALPHA_ONE) begin
        scaled = value << (code - ALPHA_ONE);
      end else begin
        scaled = value >> (ALPHA_ONE - code);
      end
    end
  endfunction

  wire unused_ok;
  assign unused_ok = |{1'b0, fifo_ready, s_leave_dest, s_axis_tuser, cfg_mcast_group};

endmodule
