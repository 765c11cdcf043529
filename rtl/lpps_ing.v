// Ingress port
`include "lpps_defs.vh"

// We register every beat and decide a packet in the cycle after its first
// beat, against the free count and the occupancy of every destination.
// Malformed packets and refused lossy packets are discarded at full rate, and
// a lossless packet that does not fit holds TREADY low until it does. Stored
// cells reach the input buffer through a small FIFO that rides out its bank
// stalls.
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
  localparam PORT_W = `LPPS_PORT_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam LEN_W = `LPPS_LEN_W;
  localparam BCNT_W = `LPPS_BCNT_W;
  localparam ALPHA_W = `LPPS_ALPHA_W;
  localparam CNT_W = `LPPS_CNT_W;
  localparam NUM_QUEUES = NUM_PORTS * NUM_CLASSES;

  // Alpha code 4 is a factor of one, and code 7 the largest shift up
  localparam [ALPHA_W-1:0] ALPHA_ONE = 4;
  localparam ALPHA_CODES = 1 << ALPHA_W;
  localparam SHIFT_UP_MAX = 3;

  // Wide enough for four headrooms plus LMAX, or for 8 F
  localparam WIDE_W = CNT_W + SHIFT_UP_MAX;

  // Line rate needs two entries, and the other two absorb bank stalls. One
  // of the four is the output register.
  localparam FIFO_DEPTH = 4;
  localparam FIFO_CW = $clog2(FIFO_DEPTH + 1);
`ifdef LPPS_NO_MCAST
  localparam CELL_INFO_W = 1 + 1 + PORT_W + CLASS_W + LEN_W + BCNT_W + 1;
`else
  localparam CELL_INFO_W = 1 + 1 + PORT_W + CLASS_W + LEN_W + BCNT_W + 1 + 1 + NUM_PORTS;
`endif
  localparam FIFO_W = CELL_W + CELL_INFO_W;

  localparam [BCNT_W-1:0] BCNT_FULL = {BCNT_W{1'b1}};
  localparam [LEN_W-1:0] ONE_CELL = 1;
  localparam [LEN_W-1:0] TWO_CELLS = 2;
  localparam [WIDE_W-1:0] LMAX_WIDE = LMAX;

  // Free cells the pause level leaves to the lossy classes, so that a
  // lossless class stuck behind a paused output cannot starve them
  localparam [WIDE_W-1:0] LOSSY_FLOOR = 2 * LMAX;

  integer                               class_index;

  // Class settings of this input. The register block's settings drive all
  // inputs, so each input takes its own registered copy first and we keep the
  // copies apart in synthesis. A class setting reaches the decision two
  // cycles after the register bus.
  (* keep *)reg     [            NUM_CLASSES-1:0] lossless_setting_reg;
  (* keep *)reg     [    NUM_CLASSES*ALPHA_W-1:0] alpha_setting_reg;
  (* keep *)reg     [      NUM_CLASSES*CNT_W-1:0] headroom_setting_reg;

  // Settings as seen by the decision, one cycle after the copies. They
  // are kept per input, so synthesis does not join them across inputs. Alpha
  // is kept as a one-hot code.
  (* keep *)reg     [            NUM_CLASSES-1:0] lossless_reg;
  (* keep *)reg     [NUM_CLASSES*ALPHA_CODES-1:0] scale_reg;
  reg     [            ALPHA_CODES-1:0] hdr_scale_reg;
  reg     [NUM_CLASSES*ALPHA_CODES-1:0] scale_next;
  (* keep *)reg     [                 WIDE_W-1:0] reserve_reg;
  reg     [                 WIDE_W-1:0] headroom_sum;
  reg     [                 WIDE_W-1:0] pause_reserve_next;
  reg     [                 WIDE_W-1:0] reserve_next;
  reg                                   buf_ready_reg;

  // Beat and header
  wire                                  beat_valid;
  wire                                  beat_first;
  wire                                  beat_last;
  wire    [                 CELL_W-1:0] beat_data;
  wire    [                 BCNT_W-1:0] beat_bcnt;
  wire                                  waiting;
  wire    [                 PORT_W-1:0] hdr_dest;
  wire    [                CLASS_W-1:0] hdr_class;
  wire    [                  LEN_W-1:0] hdr_len;
  wire                                  hdr_mcast;
  wire    [              NUM_PORTS-1:0] hdr_dests;
  wire    [                   PORT_W:0] hdr_fanout;
  wire                                  malformed;

  // Packet being stored or discarded
  reg                                   pkt_store_reg;
  reg     [                  LEN_W-1:0] pkt_count_reg;
  reg     [                  LEN_W-1:0] pkt_after_reg;

  // Event strobes
  reg                                   drop_valid_reg;
  reg     [                CLASS_W-1:0] drop_class_reg;
  reg                                   malformed_reg;
  reg                                   lenerr_reg;

  wire                                  accept;
  wire                                  room;
  wire                                  hold;
  wire                                  advance;
  wire    [                FIFO_CW-1:0] fifo_count;
  wire    [                 FIFO_W-1:0] fifo_in;
  wire    [                 FIFO_W-1:0] fifo_out;
  wire                                  unused_fifo_ready;

  wire                                  lossless;
  wire                                  fits;
  wire                                  lossy_fits;
  wire                                  desc_fits;
  wire                                  admit;
  wire    [                 WIDE_W-1:0] free_lossy;
  wire    [                  CNT_W-1:0] free_count;
  wire    [                 WIDE_W-1:0] hdr_threshold;
  wire    [       NUM_QUEUES*CNT_W-1:0] queue_count;
  wire    [            NUM_CLASSES-1:0] pause;

  wire                                  first_event;
  wire                                  admit_event;
  wire                                  drop_event;
  wire                                  malformed_event;
  wire                                  stored;
  wire                                  cell_last;
  wire                                  cut_long;
  wire                                  ended_short;
  wire                                  release_event;
  wire    [                  LEN_W-1:0] release_cells;
  wire    [                  LEN_W-1:0] reserve_cells;
  wire    [                  LEN_W-1:0] remaining_after;
  wire    [                  LEN_W-1:0] cell_len;
  wire    [                 BCNT_W-1:0] cell_bcnt;
  wire    [                 PORT_W-1:0] cell_dest;
  wire    [                CLASS_W-1:0] cell_class;
  wire    [                CLASS_W-1:0] target_class;
  wire    [              NUM_PORTS-1:0] target_dests;
  wire                                  packet_end;

  // Settings
  always @(*) begin
    headroom_sum = {WIDE_W{1'b0}};
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin
      if (lossless_setting_reg[class_index]) begin
        headroom_sum = headroom_sum +
            {{(WIDE_W - CNT_W) {1'b0}}, headroom_setting_reg[class_index*CNT_W+:CNT_W]};
      end
    end
    reserve_next = headroom_sum + ((|lossless_setting_reg) ? LMAX_WIDE : {WIDE_W{1'b0}});
    pause_reserve_next = headroom_sum + ((|lossless_setting_reg) ? LMAX_WIDE + LOSSY_FLOOR : LOSSY_FLOOR);
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin
      scale_next[class_index*ALPHA_CODES+:ALPHA_CODES] =
          one_hot(alpha_setting_reg[class_index*ALPHA_W+:ALPHA_W]);
    end
  end

  function [ALPHA_CODES-1:0] one_hot;
    input [ALPHA_W-1:0] code;
    begin
      one_hot = {{(ALPHA_CODES - 1) {1'b0}}, 1'b1} << code;
    end
  endfunction

  // The copies load in reset too, because reset lasts at least two cycles and
  // they then hold the register block's reset values from its first cycle on
  always @(posedge clk) begin
    lossless_setting_reg <= cfg_lossless;
    alpha_setting_reg    <= cfg_alpha;
    headroom_setting_reg <= cfg_headroom;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lossless_reg  <= {NUM_CLASSES{1'b0}};
      scale_reg     <= {NUM_CLASSES{one_hot(ALPHA_ONE)}};
      reserve_reg   <= {WIDE_W{1'b0}};
      buf_ready_reg <= 1'b0;
    end else begin
      lossless_reg  <= lossless_setting_reg;
      scale_reg     <= scale_next;
      reserve_reg   <= reserve_next;
      buf_ready_reg <= s_buf_ready;
    end
  end

  // Alpha of the class of every accepted beat. Only the decision of a first
  // beat reads it, in the cycle after, when scale_reg holds the same value.
  // Taking it here keeps the class select off the decision path.
  always @(posedge clk) begin
    if (accept) begin
      hdr_scale_reg <= scale_next[s_axis_tuser[`LPPS_TUI_CLASS]*ALPHA_CODES+:ALPHA_CODES];
    end
  end

  // Input handshake. The FIFO must have room for the beat held here as well
  // as the one accepted now, because both may still be pushed.
  assign room          = ({1'b0, fifo_count} + {{FIFO_CW{1'b0}}, beat_valid}) < FIFO_DEPTH;
  assign s_axis_tready = rst_n && buf_ready_reg && room && !hold;
  assign accept        = s_axis_tvalid && s_axis_tready;

  // Beat register and header check
  lpps_ing_hdr #(
      .NUM_PORTS(NUM_PORTS),
      .LMAX     (LMAX)
  ) u_hdr (
      .clk            (clk),
      .rst_n          (rst_n),
      .accept         (accept),
      .hold           (hold),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tkeep   (s_axis_tkeep),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tuser   (s_axis_tuser),
      .cfg_mcast_group(cfg_mcast_group),
      .beat_valid     (beat_valid),
      .beat_first     (beat_first),
      .beat_last      (beat_last),
      .beat_data      (beat_data),
      .beat_bcnt      (beat_bcnt),
      .waiting        (waiting),
      .hdr_dest       (hdr_dest),
      .hdr_class      (hdr_class),
      .hdr_len        (hdr_len),
      .hdr_mcast      (hdr_mcast),
      .hdr_dests      (hdr_dests),
      .hdr_fanout     (hdr_fanout),
      .malformed      (malformed)
  );

  // Admission counters
  lpps_ing_admit #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .IBUF_CELLS (IBUF_CELLS),
      .WIDE_W     (WIDE_W)
  ) u_admit (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_first   (beat_first),
      .hdr_class    (hdr_class),
      .hdr_len      (hdr_len),
      .hdr_dests    (hdr_dests),
      .target_class (target_class),
      .target_dests (target_dests),
      .reserve      (reserve_reg),
      .hdr_threshold(hdr_threshold),
      .admit_event  (admit_event),
      .release_event(release_event),
      .reserve_cells(reserve_cells),
      .release_cells(release_cells),
      .packet_end   (packet_end),
      .pkt_cells    (pkt_count_reg),
      .hdr_fanout   (hdr_fanout),
      .s_leave_valid(s_leave_valid),
      .s_leave_dest (s_leave_dest),
      .s_leave_class(s_leave_class),
      .s_free_valid (s_free_valid),
      .fits         (fits),
      .lossy_fits   (lossy_fits),
      .desc_fits    (desc_fits),
      .free_lossy   (free_lossy),
      .free_count   (free_count),
      .queue_count  (queue_count)
  );

  // Class thresholds and pause
  lpps_ing_pause #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .WIDE_W     (WIDE_W)
  ) u_pause (
      .clk               (clk),
      .rst_n             (rst_n),
      .lossless          (lossless_reg),
      .scale             (scale_reg),
      .hdr_scale         (hdr_scale_reg),
      .scale_next        (scale_next),
      .headroom_next     (headroom_setting_reg),
      .pause_reserve_next(pause_reserve_next),
      .free_lossy        (free_lossy),
      .free_count        (free_count),
      .queue_count       (queue_count),
      .hdr_threshold     (hdr_threshold),
      .pause             (pause)
  );

  assign s_pause = pause & {NUM_CLASSES{rst_n}};

  // Decision. A packet that has started to wait stays lossless, so a settings
  // write cannot turn it into a drop.
  assign lossless = lossless_reg[hdr_class] || waiting;
  assign admit = desc_fits && (lossless ? fits : lossy_fits);
  assign hold = beat_valid && beat_first && !malformed && lossless && !(fits && desc_fits);
  assign advance = beat_valid && !hold;

  // Queues of the packet. The header registers load only with a first beat,
  // so they hold the header of the beat in decision, whether it is the first
  // or a later one, and the queues need no select on the first beat.
  assign target_class = hdr_class;
  assign target_dests = hdr_dests;

  // Beat outcome
  assign first_event = advance && beat_first;
  assign malformed_event = first_event && malformed;
  assign admit_event = first_event && !malformed && admit;
  assign drop_event = first_event && !malformed && !admit;

  // Length check against TLAST
  assign remaining_after = pkt_after_reg;
  assign stored = admit_event || (advance && !beat_first && pkt_store_reg);
  assign cut_long = beat_first ? (hdr_len == ONE_CELL) && !beat_last :
      (remaining_after == {LEN_W{1'b0}}) && !beat_last;
  assign ended_short = beat_first ? (hdr_len != ONE_CELL) && beat_last :
      (remaining_after != {LEN_W{1'b0}}) && beat_last;
  assign cell_last = beat_last || cut_long;
  assign cell_len = beat_first ? ONE_CELL : pkt_count_reg + 1'b1;
  assign cell_bcnt = cut_long ? BCNT_FULL : beat_bcnt;
  assign cell_dest = hdr_mcast ? {PORT_W{1'b0}} : hdr_dest;
  assign cell_class = hdr_class;

  // A packet ending on its first beat reserves its one cell right away
  assign reserve_cells = beat_last ? ONE_CELL : hdr_len;
  assign release_event = advance && !beat_first && pkt_store_reg && ended_short;
  assign release_cells = remaining_after;

  // The packet's last stored cell, where its copies start to need descriptors
  assign packet_end = stored && cell_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      pkt_store_reg <= 1'b0;
    end else if (first_event) begin
      pkt_store_reg <= admit_event && !cut_long;
    end else if (advance && cut_long) begin
      pkt_store_reg <= 1'b0;
    end
  end

  // Cells of the packet so far and those declared after the next beat, kept
  // ready so that the counter updates of a later beat start from registers
  always @(posedge clk) begin
    if (first_event) begin
      pkt_count_reg <= ONE_CELL;
      pkt_after_reg <= hdr_len - TWO_CELLS;
    end else if (advance && pkt_store_reg) begin
      pkt_count_reg <= pkt_count_reg + 1'b1;
      pkt_after_reg <= pkt_after_reg - 1'b1;
    end
  end

  // Cell FIFO. The last cell of a unicast packet names its output in the
  // bitmap as well.
`ifdef LPPS_NO_MCAST
  assign fifo_in = {
    beat_data,
    beat_first,
    cell_last,
    cell_dest,
    cell_class,
    cell_len,
    cell_bcnt,
    cut_long || ended_short
  };

  assign m_cell_mcast = 1'b0;
  assign m_cell_dests = {NUM_PORTS{1'b0}};
`else
  assign fifo_in = {
    beat_data,
    beat_first,
    cell_last,
    cell_dest,
    cell_class,
    cell_len,
    cell_bcnt,
    cut_long || ended_short,
    hdr_mcast,
    target_dests
  };
`endif

  // Cell FIFO. Its head sits in an output register, so a cell leaves the
  // unit straight from a flop. The FIFO has room for every stored cell,
  // because the input handshake counts the beat held here as well.
  lpps_fifo #(
      .DEPTH   (FIFO_DEPTH),
      .WIDTH   (FIFO_W),
      .HEAD_REG(1)
  ) u_cell_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stored),
      .s_ready(unused_fifo_ready),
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
      drop_class_reg <= hdr_class;
    end
  end

  assign m_drop_valid      = drop_valid_reg;
  assign m_drop_class      = drop_class_reg;
  assign m_malformed_valid = malformed_reg;
  assign m_lenerr_valid    = lenerr_reg;


endmodule
