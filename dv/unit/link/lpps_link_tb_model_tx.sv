// Behavioural transmitter written from the link rules, used only to check
// the testbench itself (test link_tb_model)
`include "lpps_defs.vh"

module lpps_link_tb_model_tx #(
    parameter int FRAME_PHASE = 0,
    parameter int CARRY_LIVE  = 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          s_valid,
    input  logic                          s_sop,
    input  logic [      `LPPS_BEAT_W-1:0] s_data,
    input  logic [       `LPPS_HDR_W-1:0] s_hdr,
    input  logic                          s_beat_err,
    output logic                          m_room,
    input  logic [ `LPPS_LINK_TAKE_W-1:0] s_live_take,
    input  logic                          s_live_empty,
    input  logic [`LPPS_LANE_STATE_W-1:0] s_lane_state,
    input  logic                          s_hold,
    input  logic                          s_plane_seen,
    input  logic [  `LPPS_LINK_SEQ_W-1:0] s_rx_expect,
    input  logic                          s_rx_nak,
    input  logic                          s_far_valid,
    input  logic [  `LPPS_LINK_SEQ_W-1:0] s_far_ack,
    input  logic                          s_far_nak,
    output logic                          m_acked,
    output logic                          m_limit,
    output logic                          m_replay,
    output logic                          m_nak_sent,
    output logic                          m_ecc_corr,
    output logic                          m_ecc_uncorr,
    output logic                          m_ecc_fatal,
    input  logic                          s_phy_up,
    output logic                          m_phy_valid,
    output logic [      `LPPS_BEAT_W-1:0] m_phy_data,
    output logic [ `LPPS_LINK_SIDE_W-1:0] m_phy_side
);

  import lpps_link_tb_pkg::*;

  localparam int DEPTH = `LPPS_LINK_DEPTH;

  bit [`LPPS_CELL_W-1:0] ring_data[DEPTH];
  hdr_t ring_hdr[DEPTH];
  bit [7:0] oldest;
  bit [7:0] next_send;
  bit [7:0] next_write;
  int timer;
  int replay_count;
  int phase;
  int write_entry;
  int write_beat;
  bit write_active;
  bit nak_request;
  bit running;

  // Buffer read and output register ahead of the lane
  logic lane_valid[2];
  logic [`LPPS_BEAT_W-1:0] lane_data[2];
  logic [`LPPS_LINK_SIDE_W-1:0] lane_side[2];

  // Frame being sent
  frame_side_t side;
  int entry;
  bit is_cell;

  assign m_ecc_corr   = 1'b0;
  assign m_ecc_uncorr = 1'b0;
  assign m_ecc_fatal  = 1'b0;

  function automatic bit [`LPPS_CELL_W-1:0] frame_data();
    return is_cell ? ring_data[entry] : '0;
  endfunction

  always @(posedge clk) begin
    bit up;
    int flit;
    bit [7:0] next_send_new;
    bit replay;
    up = s_lane_state == `LPPS_LANE_UP;
    m_limit <= 1'b0;
    m_replay <= 1'b0;
    m_nak_sent <= 1'b0;
    if (!rst_n) begin
      phase = 0;
      oldest = 0;
      next_send = 0;
      next_write = 0;
      timer = `LPPS_LINK_TIMER;
      replay_count = 0;
      write_active = 0;
      nak_request = 0;
      running = 0;
      lane_valid = '{1'b0, 1'b0};
      m_room <= 1'b0;
      m_acked <= 1'b1;
      m_phy_valid <= 1'b0;
      m_phy_data <= '0;
      m_phy_side <= '0;
    end else begin
      phase = (phase + 1) % 4;
      flit  = (phase - FRAME_PHASE + 4) % 4;

      // Beats into the ring
      if (s_valid && s_sop) begin
        write_active = up;
        write_entry  = next_write % DEPTH;
        write_beat   = 0;
        if (up) next_write++;
      end
      if (s_valid && write_active) begin
        ring_data[write_entry][write_beat*`LPPS_BEAT_W+:`LPPS_BEAT_W] = s_data;
        if (write_beat == 0) ring_hdr[write_entry] = s_hdr;
        write_beat++;
        if (write_beat == 4) write_active = 0;
      end
      if (s_rx_nak) nak_request = 1;

      // Frame start: decided from the old send pointer
      next_send_new = next_send;
      if (flit == 0) begin
        side = '0;
        is_cell = 0;
        if (s_hold || s_lane_state == `LPPS_LANE_DOWN) begin
          side[`LPPS_LF_TYPE] = `LPPS_LINK_INIT;
        end else if (s_lane_state == `LPPS_LANE_SEEN) begin
          side[`LPPS_LF_TYPE] = `LPPS_LINK_INIT;
          side[`LPPS_LF_SEEN] = s_plane_seen;
        end else begin
          side[`LPPS_LF_ACK] = s_rx_expect;
          side[`LPPS_LF_NAK] = nak_request;
          if (nak_request) m_nak_sent <= 1'b1;
          nak_request = 0;
          side[`LPPS_LF_EMPTY] = s_live_empty;
          side[`LPPS_LF_TAKE] = s_live_take;
          if (next_send != next_write) begin
            is_cell = 1;
            entry = next_send % DEPTH;
            side[`LPPS_LF_TYPE] = `LPPS_LINK_CELL;
            side[`LPPS_LF_SEQ] = next_send;
            side[`LPPS_LF_HDR] = ring_hdr[entry];
            next_send_new = next_send + 1;
          end else begin
            side[`LPPS_LF_TYPE] = `LPPS_LINK_IDLE;
          end
        end
      end
      if (flit == 3) side[`LPPS_LF_CRC] = frame_crc(frame_data(), side);
      next_send = next_send_new;

      // Acknowledgement and replay
      replay = 0;
      if (s_far_valid && up && 8'(s_far_ack - oldest) <= 8'(next_write - oldest)) begin
        if (s_far_ack != oldest) begin
          replay_count = 0;
          timer = `LPPS_LINK_TIMER + 1;
        end
        if (8'(s_far_ack - oldest) > 8'(next_send - oldest)) next_send = s_far_ack;
        oldest = s_far_ack;
        if (s_far_nak && next_send != oldest) replay = 1;
      end
      if (up) begin
        if (next_send == oldest) timer = `LPPS_LINK_TIMER + 1;
        if (!replay) begin
          timer--;
          if (timer == 0) replay = 1;
        end
        if (replay) begin
          timer = `LPPS_LINK_TIMER;
          if (replay_count == `LPPS_LINK_REPLAY_LIMIT) begin
            m_limit <= 1'b1;
          end else begin
            replay_count++;
            m_replay <= 1'b1;
            next_send = oldest;
          end
        end
      end

      // Session over
      if (!up) begin
        oldest = 0;
        next_send = 0;
        next_write = 0;
        timer = `LPPS_LINK_TIMER;
        replay_count = 0;
        nak_request = 0;
      end

      m_room  <= up && 8'(next_write - oldest) <= DEPTH - 2;
      m_acked <= oldest == next_write;
      // Flits leave from a frame start on, and stop while the PHY is down
      if (!s_phy_up) running = 0;
      else if (flit == 0) running = 1;
      m_phy_valid <= lane_valid[1] && s_phy_up;
      m_phy_data  <= lane_data[1];
      m_phy_side  <= lane_side[1];
      lane_valid[1] = lane_valid[0];
      lane_data[1]  = lane_data[0];
      lane_side[1]  = lane_side[0];
      lane_valid[0] = running;
      lane_data[0]  = frame_data() >> (flit * `LPPS_BEAT_W);
      lane_side[0]  = side >> (flit * `LPPS_LINK_SIDE_W);
    end
  end

endmodule
