// Die-to-die link receiver
//
// Frames are gathered and CRC-checked, and each one is decided in the cycle
// its flit 3 arrives. The receiver keeps the lane state of its pair and the
// frame number it expects next: a good cell frame with that number goes into
// the alignment FIFO, a bad frame or a number ahead opens a NAK episode with a
// single NAK, and duplicates are dropped. The acknowledgement and live fields
// of every good idle or cell frame on an up lane are passed on.
`include "lpps_defs.vh"

module lpps_link_rx #(
    parameter RELEASE_PHASE = 0,
    parameter CARRY_LIVE    = 1
) (
    input wire clk,
    input wire rst_n,

    input wire [`LPPS_PHASE_W-1:0] slot_phase,

    input wire                         s_phy_up,
    input wire                         s_phy_valid,
    input wire [     `LPPS_BEAT_W-1:0] s_phy_data,
    input wire [`LPPS_LINK_SIDE_W-1:0] s_phy_side,

    output wire                    m_valid,
    output wire                    m_sop,
    output wire [`LPPS_BEAT_W-1:0] m_data,
    output wire [ `LPPS_HDR_W-1:0] m_hdr,

    output wire                         m_live_valid,
    output wire [`LPPS_LINK_TAKE_W-1:0] m_live_take,
    output wire                         m_live_empty,

    output wire [`LPPS_LANE_STATE_W-1:0] m_lane_state,

    output wire [`LPPS_LINK_SEQ_W-1:0] m_rx_expect,
    output wire                        m_rx_nak,

    output wire                        m_far_valid,
    output wire [`LPPS_LINK_SEQ_W-1:0] m_far_ack,
    output wire                        m_far_nak,

    input wire s_tx_limit,
    input wire s_force_down,
    input wire s_hold,
    input wire s_plane_seen,

    output wire m_down,
    output wire m_crc_err,
    output wire m_empty
);

  localparam SEQ_W = `LPPS_LINK_SEQ_W;
  localparam LIVE_W = `LPPS_LINK_FRAME_SIDE_W - 32;
  localparam [SEQ_W-1:0] DUPLICATE_SPAN = 1 << (SEQ_W - 1);
  localparam [`LPPS_LINK_TYPE_W-1:0] TYPE_RESERVED = 2'd3;
  localparam QUIET_W = $clog2(`LPPS_LINK_TIMER + 1);
  localparam [QUIET_W-1:0] QUIET_LOAD = `LPPS_LINK_TIMER;

  // Deserializer and CRC check
  reg  [`LPPS_LANE_STATE_W-1:0] state_reg;
  wire                          lane_up;
  wire                          window_end;
  wire                          frame_end;
  wire                          frame_cut;
  wire                          crc_ok;
  wire [      `LPPS_CELL_W-1:0] frame_data;
  wire [            LIVE_W-1:0] frame_side;
  wire                          cell_coming;

  lpps_link_rx_frame u_frame (
      .clk        (clk),
      .rst_n      (rst_n),
      .hunt       (!lane_up),
      .s_phy_up   (s_phy_up),
      .s_phy_valid(s_phy_valid),
      .s_phy_data (s_phy_data),
      .s_phy_side (s_phy_side),
      .window_end (window_end),
      .frame_end  (frame_end),
      .frame_cut  (frame_cut),
      .crc_ok     (crc_ok),
      .frame_data (frame_data),
      .frame_side (frame_side),
      .cell_coming(cell_coming)
  );

  // Frame decode
  wire [`LPPS_LINK_TYPE_W-1:0] frame_type;
  wire                         good;
  wire                         bad;
  wire                         is_init;
  wire                         is_normal;
  wire                         is_cell;
  wire                         seen_bit;

  assign frame_type = frame_side[`LPPS_LF_TYPE];
  assign good       = frame_end && crc_ok && (frame_type != TYPE_RESERVED);
  assign bad        = frame_cut || (frame_end && !good);
  assign is_init    = (frame_type == `LPPS_LINK_INIT);
  assign is_cell    = (frame_type == `LPPS_LINK_CELL);
  assign is_normal  = is_cell || (frame_type == `LPPS_LINK_IDLE);
  assign seen_bit   = frame_side[`LPPS_LF_SEEN];

  // Lane state
  reg  [           QUIET_W-1:0] quiet_reg;
  wire                          quiet;
  reg  [`LPPS_LANE_STATE_W-1:0] state_next;
  wire                          down_cause;
  wire                          own_down;
  wire                          stay_up;

  assign lane_up    = (state_reg == `LPPS_LANE_UP);
  assign quiet      = (quiet_reg != {QUIET_W{1'b0}});
  assign own_down   = !s_phy_up || s_tx_limit || (lane_up && good && is_init && !seen_bit);
  assign down_cause = own_down || s_force_down || s_hold;

  // A seen pair goes up only while its whole plane is seen on this die
  always @(*) begin
    state_next = state_reg;
    if (down_cause) begin
      state_next = `LPPS_LANE_DOWN;
    end else if (good && !quiet) begin
      case (state_reg)
        `LPPS_LANE_DOWN: begin
          if (is_init) begin
            state_next = `LPPS_LANE_SEEN;
          end
        end
        `LPPS_LANE_SEEN: begin
          if (s_plane_seen && ((is_init && seen_bit) || is_normal)) begin
            state_next = `LPPS_LANE_UP;
          end
        end
        default: begin
          state_next = state_reg;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= `LPPS_LANE_DOWN;
    end else begin
      state_reg <= state_next;
    end
  end

  // The lane state leaves through a copy of its own that nothing inside
  // loads, since its neighbours decode it in the same cycle. The copy is held
  // inverted, because the library's registers have an inverted output only,
  // which then drives the port with no gate. It is kept apart from state_reg,
  // into which synthesis would otherwise merge it.
  (* keep *)
  reg [`LPPS_LANE_STATE_W-1:0] state_out_n_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_out_n_reg <= ~`LPPS_LANE_DOWN;
    end else begin
      state_out_n_reg <= ~state_next;
    end
  end

  // Quiet time after reset and after every down, in which every frame is
  // ignored, so that nothing the far end sent before it heard of the down is
  // taken into a new session
  always @(posedge clk) begin
    if (!rst_n || ((state_reg != `LPPS_LANE_DOWN) && (state_next == `LPPS_LANE_DOWN))) begin
      quiet_reg <= QUIET_LOAD;
    end else if (quiet) begin
      quiet_reg <= quiet_reg - 1'b1;
    end
  end

  // A frame is used when the lane is up after it, having been up or seen
  assign stay_up = (state_next == `LPPS_LANE_UP) && (state_reg != `LPPS_LANE_DOWN);

  // Acceptance and the NAK episode
  reg  [SEQ_W-1:0] expect_reg;
  reg              nak_state_reg;
  wire [SEQ_W-1:0] behind;
  wire             in_order;
  wire             duplicate;
  wire             use_frame;
  wire             accept;
  wire             enter_nak;

  assign behind = expect_reg - frame_side[`LPPS_LF_SEQ];
  assign in_order = (behind == {SEQ_W{1'b0}});
  assign duplicate = !in_order && (behind <= DUPLICATE_SPAN);
  assign use_frame = stay_up && good && is_normal;
  assign accept = use_frame && is_cell && in_order;
  assign enter_nak = stay_up && !nak_state_reg &&
                     (bad || (use_frame && is_cell && !in_order && !duplicate));

  always @(posedge clk) begin
    if (!rst_n || (state_next != `LPPS_LANE_UP)) begin
      expect_reg    <= {SEQ_W{1'b0}};
      nak_state_reg <= 1'b0;
    end else if (accept) begin
      expect_reg    <= expect_reg + 1'b1;
      nak_state_reg <= 1'b0;
    end else if (enter_nak) begin
      nak_state_reg <= 1'b1;
    end
  end

  // Alignment FIFO, emptied whenever the lane is not up
  wire [1:0] align_count;
  wire       align_leaving;
  wire       align_overflow;

  lpps_link_rx_align #(
      .RELEASE_PHASE(RELEASE_PHASE)
  ) u_align (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_phase(slot_phase),
      .flush     (!lane_up),
      .wr_en     (window_end),
      .accept    (accept),
      .wr_data   (frame_data),
      .wr_hdr    (frame_side[`LPPS_LF_HDR]),
      .m_valid   (m_valid),
      .m_sop     (m_sop),
      .m_data    (m_data),
      .m_hdr     (m_hdr),
      .count     (align_count),
      .leaving   (align_leaving),
      .overflow  (align_overflow)
  );

  // Outputs, registered in the cycle the frame ends. The down strobe is held
  // inverted for the reason given at the lane state's copy.
  reg                         far_valid_reg;
  reg [            SEQ_W-1:0] far_ack_reg;
  reg                         far_nak_reg;
  reg                         rx_nak_reg;
  reg [`LPPS_LINK_TAKE_W-1:0] live_take_reg;
  reg                         live_empty_reg;
  reg                         down_n_reg;
  reg                         crc_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      far_valid_reg <= 1'b0;
      far_nak_reg   <= 1'b0;
      rx_nak_reg    <= 1'b0;
      down_n_reg    <= 1'b1;
      crc_err_reg   <= 1'b0;
    end else begin
      far_valid_reg <= use_frame;
      far_nak_reg   <= use_frame && frame_side[`LPPS_LF_NAK];
      rx_nak_reg    <= enter_nak;
      down_n_reg    <= !(lane_up && own_down);
      crc_err_reg   <= frame_end && !crc_ok && !quiet;
    end
  end

  always @(posedge clk) begin
    if (use_frame) begin
      far_ack_reg    <= frame_side[`LPPS_LF_ACK];
      live_empty_reg <= (CARRY_LIVE != 0) && frame_side[`LPPS_LF_EMPTY];
    end
  end

  // Take counts of this session only, so that the port die passes them on
  // with no gate: 0 while the lane is not up and until a frame is used
  always @(posedge clk) begin
    if (!rst_n || (state_next != `LPPS_LANE_UP)) begin
      live_take_reg <= {`LPPS_LINK_TAKE_W{1'b0}};
    end else if (use_frame) begin
      live_take_reg <= (CARRY_LIVE != 0) ? frame_side[`LPPS_LF_TAKE] : {`LPPS_LINK_TAKE_W{1'b0}};
    end
  end

  assign m_lane_state = ~state_out_n_reg;
  assign m_rx_expect  = expect_reg;
  assign m_rx_nak     = rx_nak_reg;
  assign m_far_valid  = far_valid_reg;
  assign m_far_ack    = far_ack_reg;
  assign m_far_nak    = far_nak_reg;
  assign m_live_valid = far_valid_reg;
  assign m_live_take  = live_take_reg;
  assign m_live_empty = live_empty_reg;
  assign m_down       = !down_n_reg;
  assign m_crc_err    = crc_err_reg;
  assign m_empty      = (align_count == 2'd0) && !align_leaving && !cell_coming;

  wire unused_bits;

  assign unused_bits = ^{align_overflow, frame_side[LIVE_W-1:LIVE_W-3], frame_side[`LPPS_LF_EMPTY+1]};

endmodule
