// Behavioural receiver written from the link rules, used only to check the
// testbench itself (test link_tb_model)
`include "lpps_defs.vh"

module lpps_link_tb_model_rx #(
    parameter int RELEASE_PHASE = 0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [     `LPPS_PHASE_W-1:0] slot_phase,
    input  logic                          s_phy_up,
    input  logic                          s_phy_valid,
    input  logic [      `LPPS_BEAT_W-1:0] s_phy_data,
    input  logic [ `LPPS_LINK_SIDE_W-1:0] s_phy_side,
    output logic                          m_valid,
    output logic                          m_sop,
    output logic [      `LPPS_BEAT_W-1:0] m_data,
    output logic [       `LPPS_HDR_W-1:0] m_hdr,
    output logic                          m_live_valid,
    output logic [ `LPPS_LINK_TAKE_W-1:0] m_live_take,
    output logic                          m_live_empty,
    output logic [`LPPS_LANE_STATE_W-1:0] m_lane_state,
    output logic [  `LPPS_LINK_SEQ_W-1:0] m_rx_expect,
    output logic                          m_rx_nak,
    output logic                          m_far_valid,
    output logic [  `LPPS_LINK_SEQ_W-1:0] m_far_ack,
    output logic                          m_far_nak,
    input  logic                          s_tx_limit,
    input  logic                          s_force_down,
    input  logic                          s_hold,
    input  logic                          s_plane_seen,
    output logic                          m_down,
    output logic                          m_crc_err,
    output logic                          m_empty
);

  import lpps_link_tb_pkg::*;

  link_frame collecting;
  int count;
  bit drop_current;
  int bad_run;
  int quiet;
  bit skip;
  bit locked;
  bit [7:0] expect_seq;
  bit nak_state;
  bit [`LPPS_CELL_W-1:0] fifo_data[$];
  hdr_t fifo_hdr[$];
  bit [`LPPS_CELL_W-1:0] out_data;
  int out_beat;

  always @(posedge clk) begin
    link_frame frame;
    logic [`LPPS_LANE_STATE_W-1:0] state;
    bit own_down;
    bit down;
    m_live_valid <= 1'b0;
    m_far_valid <= 1'b0;
    m_rx_nak <= 1'b0;
    m_down <= 1'b0;
    m_crc_err <= 1'b0;
    m_valid <= 1'b0;
    m_sop <= 1'b0;
    if (!rst_n) begin
      count = 0;
      quiet = `LPPS_LINK_TIMER;
      bad_run = 0;
      skip = 0;
      locked = 0;
      expect_seq = 0;
      nak_state = 0;
      fifo_data.delete();
      fifo_hdr.delete();
      out_beat = 4;
      m_lane_state <= `LPPS_LANE_DOWN;
      m_live_take <= '0;
      m_rx_expect <= '0;
      m_empty <= 1'b1;
    end else begin
      state = m_lane_state;
      own_down = 0;

      // Flits counted from the first one with valid high. A gap with the PHY
      // up starts the count on the far end's frame boundary, and a PHY down
      // can hand over the rest of a frame when it comes back.
      frame = null;
      if (!s_phy_up || !s_phy_valid) begin
        count = 0;
      end else if (skip) begin
        // Hunt for the frame boundary: one flit left out
        skip = 0;
      end else begin
        if (count == 0) begin
          collecting   = new();
          drop_current = 0;
        end
        collecting.set_flit(count, '{1'b1, s_phy_data, s_phy_side, 1'b0});
        count++;
        if (count == 4) begin
          count = 0;
          if (!drop_current) frame = collecting;
        end
      end

      // Nothing is counted in the quiet time, nor off the frame boundary
      if (frame != null && !frame.crc_good() && quiet == 0 && locked) m_crc_err <= 1'b1;
      if (state == `LPPS_LANE_UP || (s_phy_up && !s_phy_valid)) locked = 1;
      if (frame != null && frame.crc_good()) locked = 1;
      if (!s_phy_up) locked = 0;
      if (frame != null && state != `LPPS_LANE_UP) begin
        if (frame.crc_good()) begin
          bad_run = 0;
        end else begin
          bad_run++;
          if (bad_run == 2) begin
            bad_run = 0;
            skip = 1;
            locked = 0;
          end
        end
      end
      if (frame != null && (!frame.crc_good() || frame.kind() == 3)) begin
        if (state == `LPPS_LANE_UP && !nak_state) begin
          nak_state = 1;
          m_rx_nak <= 1'b1;
        end
      end else if (frame != null && quiet == 0) begin
        if (frame.kind() == `LPPS_LINK_INIT) begin
          if (state == `LPPS_LANE_DOWN) state = `LPPS_LANE_SEEN;
          else if (state == `LPPS_LANE_SEEN && frame.seen() && s_plane_seen) state = `LPPS_LANE_UP;
          else if (state == `LPPS_LANE_UP && !frame.seen()) own_down = 1;
        end else if (state == `LPPS_LANE_UP || (state == `LPPS_LANE_SEEN && s_plane_seen)) begin
          state = `LPPS_LANE_UP;
          m_live_valid <= 1'b1;
          m_live_take <= frame.take();
          m_live_empty <= frame.empty();
          m_far_valid <= 1'b1;
          m_far_ack <= frame.ack();
          m_far_nak <= frame.nak();
          if (frame.kind() == `LPPS_LINK_CELL) begin
            bit [7:0] behind;
            behind = expect_seq - frame.seq();
            if (frame.seq() == expect_seq) begin
              fifo_data.push_back(frame.data);
              fifo_hdr.push_back(frame.header());
              expect_seq++;
              nak_state = 0;
            end else if (behind < 1 || behind > 128) begin
              if (!nak_state) begin
                nak_state = 1;
                m_rx_nak <= 1'b1;
              end
            end
          end
        end
      end

      // Down causes
      if (!s_phy_up || s_tx_limit) own_down = 1;
      down = own_down || s_force_down || s_hold;
      if (quiet > 0) quiet--;
      if (down) begin
        if (own_down && m_lane_state == `LPPS_LANE_UP) m_down <= 1'b1;
        // Quiet time from the cycle of a down
        if (state != `LPPS_LANE_DOWN || m_lane_state != `LPPS_LANE_DOWN) quiet = `LPPS_LINK_TIMER;
        state = `LPPS_LANE_DOWN;
      end
      if (state != `LPPS_LANE_UP) begin
        expect_seq = 0;
        nak_state  = 0;
        m_live_take <= '0;
        fifo_data.delete();
        fifo_hdr.delete();
        // The frame being collected is dropped, and the flit count keeps
        // the frame boundary
        if (down && count != 0) drop_current = 1;
      end

      // Release at the die's phase; slot_phase is the phase of this cycle
      if (out_beat < 4) begin
        m_valid <= 1'b1;
        m_data  <= out_data[out_beat*`LPPS_BEAT_W+:`LPPS_BEAT_W];
        out_beat++;
      end else if ((slot_phase + 1) % 4 == RELEASE_PHASE && fifo_data.size() > 0) begin
        out_data = fifo_data.pop_front();
        m_valid <= 1'b1;
        m_sop   <= 1'b1;
        m_hdr   <= fifo_hdr.pop_front();
        m_data  <= out_data[`LPPS_BEAT_W-1:0];
        out_beat = 1;
      end

      m_lane_state <= state;
      m_rx_expect <= expect_seq;
      // Idle frames and inits do not count, since an up lane always gathers one
      m_empty <= fifo_data.size() == 0 && out_beat == 4
          && !(count != 0 && collecting.kind() == `LPPS_LINK_CELL);
    end
  end

endmodule
