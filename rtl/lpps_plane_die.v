// Plane die of the die build
//
// One switching plane with deep crosspoints, a receive lane per input row and
// a transmit lane per output column, and the die's register block. When any
// lane goes down by a cause of its own, every lane of the plane goes down
// with it and we flush the plane, holding the lanes in inits until the flush
// is done, so no cell of an old session reaches a new one.
`include "lpps_defs.vh"

module lpps_plane_die #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter PLANE_INDEX = 0
) (
    input wire clk,
    input wire rst_n,

    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    input wire [                  NUM_PORTS-1:0] s_rx_phy_up,
    input wire [                  NUM_PORTS-1:0] s_rx_valid,
    input wire [     NUM_PORTS*`LPPS_BEAT_W-1:0] s_rx_data,
    input wire [NUM_PORTS*`LPPS_LINK_SIDE_W-1:0] s_rx_side,

    input  wire [                  NUM_PORTS-1:0] s_tx_phy_up,
    output wire [                  NUM_PORTS-1:0] m_tx_valid,
    output wire [     NUM_PORTS*`LPPS_BEAT_W-1:0] m_tx_data,
    output wire [NUM_PORTS*`LPPS_LINK_SIDE_W-1:0] m_tx_side
);

  localparam NP = NUM_PORTS;
  localparam XP_CELLS = `LPPS_XP_CELLS_DIE;
  localparam COUNT_W = `LPPS_XP_COUNT_W;
  localparam ROW_TAKE_W = NP * COUNT_W;
  localparam TAKE_W = `LPPS_LINK_TAKE_W;

  // The receivers release beat 0 where the plane's rows write it, and the
  // deep plane sends beat 0 two cycles after its read phase, so each frame
  // starts one cycle after a beat 0 reaches its transmitter
  localparam integer RELEASE_INT = (PLANE_INDEX + 3) % 4;
  localparam integer FRAME_INT = (PLANE_INDEX + 3) % 4;
  localparam [`LPPS_PHASE_W-1:0] RELEASE_PHASE = RELEASE_INT[`LPPS_PHASE_W-1:0];
  localparam [`LPPS_PHASE_W-1:0] FRAME_PHASE = FRAME_INT[`LPPS_PHASE_W-1:0];

  // Shortest flush, one slot
  localparam FLUSH_MIN = 4;
  localparam FLUSH_W = 3;

  // Phase of the last beat on the plane outputs
  localparam integer OUT_LAST_INT = (PLANE_INDEX + 1) % 4;
  localparam [`LPPS_PHASE_W-1:0] OUT_LAST_PHASE = OUT_LAST_INT[`LPPS_PHASE_W-1:0];

  wire [        `LPPS_PHASE_W-1:0] slot_phase;

  // Receive lanes into the plane rows
  wire [                   NP-1:0] row_valid;
  wire [                   NP-1:0] row_sop;
  wire [      NP*`LPPS_BEAT_W-1:0] row_data;
  wire [       NP*`LPPS_HDR_W-1:0] row_hdr;

  // Plane columns into the transmit lanes
  wire [                   NP-1:0] column_valid;
  wire [                   NP-1:0] column_sop;
  wire [      NP*`LPPS_BEAT_W-1:0] column_data;
  wire [       NP*`LPPS_HDR_W-1:0] column_hdr;
  wire [                NP*NP-1:0] unused_credit;
  wire [        NP*NP*COUNT_W-1:0] take_count;
  wire [                   NP-1:0] lane_room;
  wire                             plane_empty;
  wire [                   NP-1:0] xp_ecc_corr;
  wire [                   NP-1:0] xp_ecc_uncorr;
  wire [                   NP-1:0] xp_ecc_fatal;

  // Lane pairs
  wire [NP*`LPPS_LANE_STATE_W-1:0] lane_state;
  wire [                   NP-1:0] lane_up;
  wire [  NP*`LPPS_LINK_SEQ_W-1:0] rx_expect;
  wire [                   NP-1:0] rx_nak;
  wire [                   NP-1:0] far_valid;
  wire [  NP*`LPPS_LINK_SEQ_W-1:0] far_ack;
  wire [                   NP-1:0] far_nak;
  wire [                   NP-1:0] lane_down;
  wire [                   NP-1:0] crc_err;
  wire [                   NP-1:0] rx_empty;
  wire [                   NP-1:0] tx_acked;
  wire [                   NP-1:0] tx_limit;
  wire [                   NP-1:0] tx_replay;
  wire [                   NP-1:0] tx_nak_sent;
  wire [                   NP-1:0] replay_ecc_corr;
  wire [                   NP-1:0] replay_ecc_uncorr;
  wire [                   NP-1:0] replay_ecc_fatal;

  // Live fields from the port die carry nothing for us
  wire [                   NP-1:0] unused_live_valid;
  wire [            NP*TAKE_W-1:0] unused_live_take;
  wire [                   NP-1:0] unused_live_empty;

  // Plane-wide down and flush
  reg                              flush_reg;
  reg                              hold_reg;
  wire                             hold;
  reg  [              FLUSH_W-1:0] flush_count_reg;
  reg                              empty_reg;
  wire                             plane_seen;
  wire                             any_down;
  wire                             unused_plane_up;
  wire                             unused_plane_down;
  wire                             flush_done;

  // Unit resets
  wire                             phase_rst_n;
  wire                             flush_rst_n;
  wire                             group_rst_n;
  wire                             plane_rst_n;
  wire [                   NP-1:0] tx_rst_n;
  wire [                   NP-1:0] rx_rst_n;
  wire                             csr_rst_n;
  wire [                   NP-1:0] tx_valid;
  wire                             csr_irq;

  genvar i;

  lpps_reset_reg u_phase_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(phase_rst_n)
  );

  lpps_slot_phase u_slot_phase (
      .clk       (clk),
      .rst_n     (phase_rst_n),
      .slot_phase(slot_phase)
  );

  lpps_reset_reg u_flush_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(flush_rst_n)
  );

  // A down of any lane starts the flush. The other lanes are taken down
  // and every endpoint is held from the phase of the plane's last output
  // beat on, so that no transmitter loses the end of a cell it has begun to
  // send, and no receiver cuts a cell that the plane would keep.
  always @(posedge clk) begin
    if (!flush_rst_n) begin
      flush_reg       <= 1'b0;
      hold_reg        <= 1'b0;
      flush_count_reg <= {FLUSH_W{1'b0}};
    end else begin
      hold_reg <= hold && !flush_done;
      if (any_down) begin
        flush_reg       <= 1'b1;
        flush_count_reg <= {FLUSH_W{1'b0}};
      end else if (flush_reg) begin
        if (flush_done) begin
          flush_reg <= 1'b0;
        end
        if (hold && flush_count_reg != FLUSH_MIN[FLUSH_W-1:0]) begin
          flush_count_reg <= flush_count_reg + 1'b1;
        end
      end
    end
  end

  assign hold = flush_reg && (hold_reg || slot_phase == OUT_LAST_PHASE);

  // The plane clears in the first cycle of the hold; we also wait for the
  // alignment FIFOs, and the take counts clear with the plane
  assign flush_done = (flush_count_reg == FLUSH_MIN[FLUSH_W-1:0]) && plane_empty && (&rx_empty) &&
      !(|take_count);

  // Lane states of the plane
  lpps_reset_reg u_group_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(group_rst_n)
  );

  lpps_lane_group #(
      .LANES(NP)
  ) u_group (
      .clk         (clk),
      .rst_n       (group_rst_n),
      .s_lane_state(lane_state),
      .s_down      (lane_down),
      .m_lane_up   (lane_up),
      .m_plane_seen(plane_seen),
      .m_any_down  (any_down),
      .m_plane_up  (unused_plane_up),
      .m_plane_down(unused_plane_down)
  );

  // Plane empty bit of the frames, registered once
  always @(posedge clk) begin
    if (!flush_rst_n) begin
      empty_reg <= 1'b0;
    end else begin
      empty_reg <= plane_empty && (&rx_empty) && (&tx_acked);
    end
  end

  // Receive lanes, one per input row
  generate
    for (i = 0; i < NP; i = i + 1) begin : g_rx
      lpps_reset_reg u_rx_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .unit_rst_n(rx_rst_n[i])
      );

      lpps_link_rx #(
          .RELEASE_PHASE(RELEASE_PHASE),
          .CARRY_LIVE   (0)
      ) u_rx (
          .clk         (clk),
          .rst_n       (rx_rst_n[i]),
          .slot_phase  (slot_phase),
          .s_phy_up    (s_rx_phy_up[i]),
          .s_phy_valid (s_rx_valid[i]),
          .s_phy_data  (s_rx_data[i*`LPPS_BEAT_W+:`LPPS_BEAT_W]),
          .s_phy_side  (s_rx_side[i*`LPPS_LINK_SIDE_W+:`LPPS_LINK_SIDE_W]),
          .m_valid     (row_valid[i]),
          .m_sop       (row_sop[i]),
          .m_data      (row_data[i*`LPPS_BEAT_W+:`LPPS_BEAT_W]),
          .m_hdr       (row_hdr[i*`LPPS_HDR_W+:`LPPS_HDR_W]),
          .m_live_valid(unused_live_valid[i]),
          .m_live_take (unused_live_take[i*TAKE_W+:TAKE_W]),
          .m_live_empty(unused_live_empty[i]),
          .m_lane_state(lane_state[i*`LPPS_LANE_STATE_W+:`LPPS_LANE_STATE_W]),
          .m_rx_expect (rx_expect[i*`LPPS_LINK_SEQ_W+:`LPPS_LINK_SEQ_W]),
          .m_rx_nak    (rx_nak[i]),
          .m_far_valid (far_valid[i]),
          .m_far_ack   (far_ack[i*`LPPS_LINK_SEQ_W+:`LPPS_LINK_SEQ_W]),
          .m_far_nak   (far_nak[i]),
          .s_tx_limit  (tx_limit[i]),
          .s_force_down(hold),
          .s_hold      (hold),
          .s_plane_seen(plane_seen),
          .m_down      (lane_down[i]),
          .m_crc_err   (crc_err[i]),
          .m_empty     (rx_empty[i])
      );
    end
  endgenerate

  // Plane
  lpps_reset_reg u_plane_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(plane_rst_n)
  );

  lpps_plane #(
      .NUM_PORTS  (NP),
      .PLANE_INDEX(PLANE_INDEX),
      .XP_CELLS   (XP_CELLS)
  ) u_plane (
      .clk         (clk),
      .rst_n       (plane_rst_n),
      .s_flush     (hold),
      .s_valid     (row_valid),
      .s_sop       (row_sop),
      .s_data      (row_data),
      .s_hdr       (row_hdr),
      .m_credit    (unused_credit),
      .m_take      (take_count),
      .s_out_room  (lane_room),
      .m_valid     (column_valid),
      .m_sop       (column_sop),
      .m_data      (column_data),
      .m_hdr       (column_hdr),
      .m_empty     (plane_empty),
      .m_ecc_corr  (xp_ecc_corr),
      .m_ecc_uncorr(xp_ecc_uncorr),
      .m_ecc_fatal (xp_ecc_fatal)
  );

  // Transmit lanes, one per output column, with the take counts of the row
  // of the same lane pair
  generate
    for (i = 0; i < NP; i = i + 1) begin : g_tx
      wire [TAKE_W-1:0] live_take;

      if (ROW_TAKE_W < TAKE_W) begin : g_pad
        assign live_take = {{(TAKE_W - ROW_TAKE_W) {1'b0}}, take_count[i*ROW_TAKE_W+:ROW_TAKE_W]};
      end else begin : g_full
        assign live_take = take_count[i*ROW_TAKE_W+:TAKE_W];
      end

      lpps_reset_reg u_tx_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .unit_rst_n(tx_rst_n[i])
      );

      lpps_link_tx #(
          .FRAME_PHASE(FRAME_PHASE),
          .CARRY_LIVE (1)
      ) u_tx (
          .clk         (clk),
          .rst_n       (tx_rst_n[i]),
          .s_valid     (column_valid[i]),
          .s_sop       (column_sop[i]),
          .s_data      (column_data[i*`LPPS_BEAT_W+:`LPPS_BEAT_W]),
          .s_hdr       (column_hdr[i*`LPPS_HDR_W+:`LPPS_HDR_W]),
          .s_beat_err  (xp_ecc_uncorr[i]),
          .m_room      (lane_room[i]),
          .s_live_take (live_take),
          .s_live_empty(empty_reg),
          .s_lane_state(lane_state[i*`LPPS_LANE_STATE_W+:`LPPS_LANE_STATE_W]),
          .s_hold      (hold),
          .s_plane_seen(plane_seen),
          .s_rx_expect (rx_expect[i*`LPPS_LINK_SEQ_W+:`LPPS_LINK_SEQ_W]),
          .s_rx_nak    (rx_nak[i]),
          .s_far_valid (far_valid[i]),
          .s_far_ack   (far_ack[i*`LPPS_LINK_SEQ_W+:`LPPS_LINK_SEQ_W]),
          .s_far_nak   (far_nak[i]),
          .m_acked     (tx_acked[i]),
          .m_limit     (tx_limit[i]),
          .m_replay    (tx_replay[i]),
          .m_nak_sent  (tx_nak_sent[i]),
          .m_ecc_corr  (replay_ecc_corr[i]),
          .m_ecc_uncorr(replay_ecc_uncorr[i]),
          .m_ecc_fatal (replay_ecc_fatal[i]),
          .s_phy_up    (s_tx_phy_up[i]),
          .m_phy_valid (tx_valid[i]),
          .m_phy_data  (m_tx_data[i*`LPPS_BEAT_W+:`LPPS_BEAT_W]),
          .m_phy_side  (m_tx_side[i*`LPPS_LINK_SIDE_W+:`LPPS_LINK_SIDE_W])
      );
    end
  endgenerate

  // The units enter reset a cycle after the pin, so the lane valids and irq
  // are masked with the pin itself to keep them low from the first reset
  // cycle
  assign m_tx_valid = tx_valid & {NP{rst_n}};
  assign irq        = csr_irq && rst_n;

  // Registers
  lpps_reset_reg u_csr_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(csr_rst_n)
  );

  lpps_plane_csr #(
      .NUM_PORTS  (NP),
      .PLANE_INDEX(PLANE_INDEX),
      .XP_CELLS   (XP_CELLS)
  ) u_csr (
      .clk                (clk),
      .rst_n              (csr_rst_n),
      .s_apb_presetn      (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .s_lane_up          (lane_up),
      .s_tx_phy_up        (s_tx_phy_up),
      .s_lane_down        (lane_down),
      .s_tx_limit         (tx_limit),
      .s_crc_err          (crc_err),
      .s_nak_sent         (tx_nak_sent),
      .s_replay           (tx_replay),
      .s_plane_empty      (empty_reg),
      .s_flushing         (flush_reg),
      .s_xp_ecc_corr      (xp_ecc_corr),
      .s_xp_ecc_uncorr    (xp_ecc_uncorr),
      .s_xp_ecc_fatal     (xp_ecc_fatal),
      .s_replay_ecc_corr  (replay_ecc_corr),
      .s_replay_ecc_uncorr(replay_ecc_uncorr),
      .s_replay_ecc_fatal (replay_ecc_fatal),
      .irq                (csr_irq)
  );

endmodule
