// Die-to-die link transmitter
//
// Cells from the die take the next entry of the replay buffer as beat 0
// arrives and stay there until a cumulative acknowledgement covers them. A
// frame starts at FRAME_PHASE of every slot: the cell at the send pointer
// while the lane is up and one is waiting, an idle frame otherwise, or an init
// while the lane is down. A NAK or the replay timer moves the send pointer
// back, and REPLAY_LIMIT replays without progress take the lane down. A late
// error strobed beside a body beat marks the cell's entry, so the cell is
// sent with its error flag.
`include "lpps_defs.vh"

module lpps_link_tx #(
    parameter FRAME_PHASE = 0,
    parameter CARRY_LIVE  = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                    s_valid,
    input wire                    s_sop,
    input wire [`LPPS_BEAT_W-1:0] s_data,
    input wire [ `LPPS_HDR_W-1:0] s_hdr,
    input wire                    s_beat_err,

    output wire m_room,

    input wire [`LPPS_LINK_TAKE_W-1:0] s_live_take,
    input wire                         s_live_empty,

    input wire [`LPPS_LANE_STATE_W-1:0] s_lane_state,
    input wire                          s_hold,
    input wire                          s_plane_seen,

    input wire [`LPPS_LINK_SEQ_W-1:0] s_rx_expect,
    input wire                        s_rx_nak,

    input wire                        s_far_valid,
    input wire [`LPPS_LINK_SEQ_W-1:0] s_far_ack,
    input wire                        s_far_nak,

    output wire m_acked,

    output wire m_limit,
    output wire m_replay,
    output wire m_nak_sent,

    output wire m_ecc_corr,
    output wire m_ecc_uncorr,
    output wire m_ecc_fatal,

    input  wire                         s_phy_up,
    output wire                         m_phy_valid,
    output wire [     `LPPS_BEAT_W-1:0] m_phy_data,
    output wire [`LPPS_LINK_SIDE_W-1:0] m_phy_side
);

  localparam SEQ_W = `LPPS_LINK_SEQ_W;
  localparam DEPTH = `LPPS_LINK_DEPTH;
  localparam SLOT_W = $clog2(DEPTH);
  localparam TIMER_W = $clog2(`LPPS_LINK_TIMER + 1);
  localparam LIMIT_W = $clog2(`LPPS_LINK_REPLAY_LIMIT + 1);
  localparam [SEQ_W-1:0] ROOM_MAX = DEPTH - 2;
  localparam [TIMER_W-1:0] TIMER_LOAD = `LPPS_LINK_TIMER;
  localparam [TIMER_W-1:0] TIMER_LAST = 1;
  localparam [LIMIT_W-1:0] LIMIT = `LPPS_LINK_REPLAY_LIMIT;
  localparam [`LPPS_PHASE_W-1:0] START_PHASE = FRAME_PHASE;
  localparam [`LPPS_PHASE_W-1:0] SAMPLE_PHASE = FRAME_PHASE - 1;

  wire lane_up;

  assign lane_up = (s_lane_state == `LPPS_LANE_UP);

  // Frame phase, counted from reset like the die's slot phase
  reg  [`LPPS_PHASE_W-1:0] phase_reg;
  wire                     sample;
  wire                     start;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= {`LPPS_PHASE_W{1'b0}};
    end else begin
      phase_reg <= phase_reg + 1'b1;
    end
  end

  assign sample = (phase_reg == SAMPLE_PHASE);
  assign start  = (phase_reg == START_PHASE);

  // Ring pointers: oldest unacknowledged, next to send, next to write
  reg  [ SEQ_W-1:0] ack_seq_reg;
  reg  [ SEQ_W-1:0] send_seq_reg;
  reg  [ SEQ_W-1:0] wr_seq_reg;

  // Cells from the die. A cell is dropped when its beat 0 comes while the lane
  // is not up. Once taken, its later beats are written even if the lane goes
  // down meanwhile, because a frame may already be sending it.
  reg  [SLOT_W-1:0] write_slot_reg;
  reg  [       1:0] write_beat_reg;
  reg               write_ok_reg;
  wire              write_first;
  wire              write_beat;
  wire              write_mark;

  assign write_first = s_valid && s_sop && lane_up;
  assign write_beat  = write_first || (s_valid && !s_sop && write_ok_reg);

  // An error on beat 0 is already in the header
  assign write_mark  = write_beat && !s_sop && s_beat_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ok_reg   <= 1'b0;
      write_beat_reg <= 2'd0;
    end else if (s_valid) begin
      write_ok_reg   <= s_sop ? lane_up : write_ok_reg;
      write_beat_reg <= s_sop ? 2'd1 : write_beat_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (write_first) begin
      write_slot_reg <= wr_seq_reg[SLOT_W-1:0];
    end
  end

  // Frame choice at the start of each slot, from the registered pointers. The
  // frame's own step of the send pointer comes before the acknowledgement. A
  // frame that starts while the PHY is down never reaches the lane, so it
  // takes no cell.
  wire             start_cell;
  wire [SEQ_W-1:0] send_started;

  assign start_cell   = start && lane_up && s_phy_up && (send_seq_reg != wr_seq_reg);
  assign send_started = send_seq_reg + {{(SEQ_W - 1) {1'b0}}, start_cell};

  // Acknowledgement of a good received frame
  wire [SEQ_W-1:0] ack_offset;
  wire [SEQ_W-1:0] send_offset;
  wire [SEQ_W-1:0] write_offset;
  wire             ack_ok;
  wire             progress;
  wire             ack_beyond;
  wire [SEQ_W-1:0] send_after_ack;
  wire [SEQ_W-1:0] ack_after;
  wire             nak_replay;

  assign ack_offset     = s_far_ack - ack_seq_reg;
  assign send_offset    = send_started - ack_seq_reg;
  assign write_offset   = wr_seq_reg - ack_seq_reg;
  assign ack_ok         = s_far_valid && lane_up && (ack_offset <= write_offset);
  assign progress       = ack_ok && (ack_offset != {SEQ_W{1'b0}});
  assign ack_beyond     = ack_ok && (ack_offset > send_offset);
  assign send_after_ack = ack_beyond ? s_far_ack : send_started;
  assign ack_after      = ack_ok ? s_far_ack : ack_seq_reg;
  assign nak_replay     = ack_ok && s_far_nak && (send_after_ack != s_far_ack);

  // Replay timer and replay count. The timer is loaded with LINK_TIMER in a
  // cycle that leaves no sent frame unacknowledged, frees an entry or is due
  // a replay, and counts down otherwise. The replay is due in the cycle it
  // would count down to 0, LINK_TIMER cycles after its last load.
  reg  [TIMER_W-1:0] timer_reg;
  reg  [LIMIT_W-1:0] replays_reg;
  reg                limited_reg;
  wire               none_sent;
  wire               timer_replay;
  wire               replay_due;
  wire               replay;
  wire               limit;

  assign none_sent    = (send_after_ack == ack_after);
  assign timer_replay = (timer_reg == TIMER_LAST) && !progress && !none_sent;
  assign replay_due   = nak_replay || timer_replay;
  assign replay       = replay_due && (replays_reg != LIMIT);
  assign limit        = replay_due && (replays_reg == LIMIT) && !limited_reg;

  always @(posedge clk) begin
    if (!rst_n || !lane_up) begin
      timer_reg   <= TIMER_LOAD;
      replays_reg <= {LIMIT_W{1'b0}};
      limited_reg <= 1'b0;
    end else begin
      if (none_sent || progress || replay_due) begin
        timer_reg <= TIMER_LOAD;
      end else begin
        timer_reg <= timer_reg - 1'b1;
      end
      if (progress) begin
        replays_reg <= {LIMIT_W{1'b0}};
      end else if (replay) begin
        replays_reg <= replays_reg + 1'b1;
      end
      if (limit) begin
        limited_reg <= 1'b1;
      end
    end
  end

  // Pointers, emptied whenever the lane is not up. A frame that starts in the
  // cycle of a replay goes out as decided from the old send pointer, and the
  // replay still sets the pointer.
  always @(posedge clk) begin
    if (!rst_n || !lane_up) begin
      ack_seq_reg  <= {SEQ_W{1'b0}};
      send_seq_reg <= {SEQ_W{1'b0}};
      wr_seq_reg   <= {SEQ_W{1'b0}};
    end else begin
      ack_seq_reg <= ack_after;
      if (replay) begin
        send_seq_reg <= nak_replay ? s_far_ack : ack_after;
      end else if (ack_beyond) begin
        send_seq_reg <= s_far_ack;
      end else if (start_cell) begin
        send_seq_reg <= send_seq_reg + 1'b1;
      end
      if (write_first) begin
        wr_seq_reg <= wr_seq_reg + 1'b1;
      end
    end
  end

  // Beat and flit of the frame under way, from the same phase count
  reg        started_reg;
  reg        frame_cell_reg;
  wire [1:0] beat;
  wire [1:0] flit;

  assign beat = phase_reg - START_PHASE;
  assign flit = beat - 2'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg    <= 1'b0;
      frame_cell_reg <= 1'b0;
    end else if (start) begin
      started_reg    <= 1'b1;
      frame_cell_reg <= start_cell;
    end
  end

  // Replay buffer
  wire [    `LPPS_BEAT_W-1:0] rd_data;
  wire                        rd_double;
  wire [     `LPPS_HDR_W-1:0] rd_hdr;
  wire [`LPPS_LINK_SEQ_W-1:0] rd_seq;
  wire                        rd_hdr_double;
  wire                        rd_marked;

  lpps_link_tx_store #(
      .DEPTH(DEPTH)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_beat      (write_beat),
      .wr_first     (write_first),
      .wr_mark      (write_mark),
      .wr_slot      (write_first ? wr_seq_reg[SLOT_W-1:0] : write_slot_reg),
      .wr_index     (s_sop ? 2'd0 : write_beat_reg),
      .wr_data      (s_data),
      .wr_hdr       (s_hdr),
      .wr_seq       (wr_seq_reg),
      .rd_start     (start_cell),
      .rd_slot      (send_seq_reg[SLOT_W-1:0]),
      .rd_cell      (frame_cell_reg),
      .rd_beat      (beat),
      .rd_data      (rd_data),
      .rd_double    (rd_double),
      .rd_hdr       (rd_hdr),
      .rd_seq       (rd_seq),
      .rd_hdr_double(rd_hdr_double),
      .rd_marked    (rd_marked),
      .m_ecc_corr   (m_ecc_corr),
      .m_ecc_uncorr (m_ecc_uncorr),
      .m_ecc_fatal  (m_ecc_fatal)
  );

  // Acknowledgement and NAK request, taken the cycle before a frame starts
  reg             nak_wait_reg;
  reg             nak_take_reg;
  reg [SEQ_W-1:0] ack_take_reg;

  always @(posedge clk) begin
    if (!rst_n || !lane_up) begin
      nak_wait_reg <= 1'b0;
      nak_take_reg <= 1'b0;
    end else if (sample) begin
      nak_wait_reg <= 1'b0;
      nak_take_reg <= nak_wait_reg || s_rx_nak;
    end else if (s_rx_nak) begin
      nak_wait_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (sample) begin
      ack_take_reg <= s_rx_expect;
    end
  end

  // Frame type
  reg  [`LPPS_LINK_TYPE_W-1:0] start_type;
  wire                         start_seen;
  wire                         start_nak;

  always @(*) begin
    if (!lane_up) begin
      start_type = `LPPS_LINK_INIT;
    end else if (start_cell) begin
      start_type = `LPPS_LINK_CELL;
    end else begin
      start_type = `LPPS_LINK_IDLE;
    end
  end

  assign start_seen = (s_lane_state == `LPPS_LANE_SEEN) && s_plane_seen && !s_hold;
  assign start_nak  = lane_up && nak_take_reg;

  lpps_link_tx_frame #(
      .CARRY_LIVE(CARRY_LIVE)
  ) u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .start_type   (start_type),
      .start_seen   (start_seen),
      .start_ack    (ack_take_reg),
      .start_nak    (start_nak),
      .live_take    (s_live_take),
      .live_empty   (s_live_empty),
      .flit_valid   (started_reg),
      .flit         (flit),
      .frame_cell   (frame_cell_reg),
      .rd_data      (rd_data),
      .rd_double    (rd_double),
      .rd_hdr       (rd_hdr),
      .rd_seq       (rd_seq),
      .rd_hdr_double(rd_hdr_double),
      .rd_marked    (rd_marked),
      .phy_up       (s_phy_up),
      .m_phy_valid  (m_phy_valid),
      .m_phy_data   (m_phy_data),
      .m_phy_side   (m_phy_side)
  );

  // Status
  reg room_reg;
  reg limit_reg;
  reg replay_reg;
  reg nak_sent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      room_reg     <= 1'b0;
      limit_reg    <= 1'b0;
      replay_reg   <= 1'b0;
      nak_sent_reg <= 1'b0;
    end else begin
      room_reg     <= lane_up && (write_offset <= ROOM_MAX);
      limit_reg    <= lane_up && limit;
      replay_reg   <= lane_up && replay;
      nak_sent_reg <= start && start_nak;
    end
  end

  assign m_room     = room_reg;
  assign m_acked    = (ack_seq_reg == wr_seq_reg);
  assign m_limit    = limit_reg;
  assign m_replay   = replay_reg;
  assign m_nak_sent = nak_sent_reg;

endmodule
