// Checkers for the link transmitter and receiver
`include "lpps_defs.vh"

module lpps_link_tx_chk #(
    parameter int DEPTH = `LPPS_LINK_DEPTH
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_valid,
    input logic                          s_sop,
    input logic                          m_room,
    input logic [`LPPS_LANE_STATE_W-1:0] s_lane_state,
    input logic                          s_phy_up,
    input logic                          m_phy_valid,
    input logic [  `LPPS_LINK_SEQ_W-1:0] wr_seq,
    input logic [  `LPPS_LINK_SEQ_W-1:0] ack_seq,
    input logic [  `LPPS_LINK_SEQ_W-1:0] send_seq,
    input logic                          stored
);

  typedef logic [`LPPS_LINK_SEQ_W-1:0] seq_t;

  seq_t stored_count;
  seq_t send_count;

  assign stored_count = wr_seq - ack_seq;
  assign send_count   = send_seq - ack_seq;

  // Frame number space
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stored_count) <= DEPTH)
  else $error("%m: %0d frames outstanding, replay depth %0d", $sampled(stored_count), DEPTH);

  a_send_within_stored :
  assert property (@(posedge clk) disable iff (!rst_n) send_count <= stored_count)
  else $error("%m: send pointer %0d past the %0d frames stored", $sampled(send_count),
              $sampled(stored_count));

  // Replay buffer
  a_no_overfill :
  assert property (@(posedge clk) disable iff (!rst_n) stored |-> 32'(stored_count) < DEPTH)
  else $error("%m: cell stored into a full replay buffer");

  // Lane room
  a_room_only_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_room |-> $past(s_lane_state == `LPPS_LANE_UP))
  else $error("%m: room offered while the lane was not up");

  // Die-side cells come in four beats
  a_cell_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && s_sop |=> (s_valid && !s_sop) [* 3])
  else $error("%m: cell from the die shorter than four beats");

  // Lane framing: frames of four flits, cut short only by the PHY
  int run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run <= 0;
    end else begin
      run <= m_phy_valid ? run + 1 : 0;
    end
  end

  a_valid_with_phy :
  assert property (@(posedge clk) disable iff (!rst_n) m_phy_valid |-> $past(s_phy_up))
  else $error("%m: flit sent while the PHY was down");

  a_whole_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_phy_valid && run != 0 |-> (run % `LPPS_LINK_FLITS == 0) || !$past(s_phy_up) || !$past(s_phy_up, 2))
  else $error("%m: frame of %0d flits", $sampled(run) % `LPPS_LINK_FLITS);

endmodule

module lpps_link_rx_chk #(
    parameter int RELEASE_PHASE = 0
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [     `LPPS_PHASE_W-1:0] slot_phase,
    input logic                          m_valid,
    input logic                          m_sop,
    input logic                          m_live_valid,
    input logic [`LPPS_LANE_STATE_W-1:0] m_lane_state,
    input logic [  `LPPS_LINK_SEQ_W-1:0] m_rx_expect,
    input logic                          m_rx_nak,
    input logic                          m_far_valid,
    input logic [                   1:0] align_count,
    input logic                          align_overflow
);

  // One NAK per episode, closed when the expected frame arrives
  logic episode;

  always_ff @(posedge clk) begin
    if (!rst_n || m_lane_state != `LPPS_LANE_UP) begin
      episode <= 1'b0;
    end else if (m_rx_nak) begin
      episode <= 1'b1;
    end else if (m_rx_expect != $past(m_rx_expect)) begin
      episode <= 1'b0;
    end
  end

  a_one_nak :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rx_nak |-> !episode || (m_rx_expect != $past(m_rx_expect)))
  else $error("%m: second NAK in one episode, expecting frame %0d", $sampled(m_rx_expect));

  a_expect_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rx_expect != $past(m_rx_expect) |->
          m_rx_expect == $past(m_rx_expect) + 1'b1 || m_rx_expect == '0)
  else $error("%m: expected frame number jumped to %0d", $sampled(m_rx_expect));

  // Acknowledgement and live fields only from a frame that leaves the lane up
  a_live_only_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_live_valid || m_far_valid |->
          m_lane_state == `LPPS_LANE_UP && $past(m_lane_state != `LPPS_LANE_DOWN))
  else $error("%m: live fields passed on from a lane that was not up");

  // Alignment FIFO
  a_align_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !align_overflow && align_count <= 2'd2)
  else $error("%m: alignment FIFO overflow");

  // Cells to the die: four beats, beat 0 at the release phase
  a_release_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_sop |-> slot_phase == `LPPS_PHASE_W'(RELEASE_PHASE))
  else $error("%m: beat 0 in phase %0d", $sampled(slot_phase));

  a_cell_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_sop |=> (m_valid && !m_sop) [* 3] ##1 (!m_valid || m_sop))
  else $error("%m: cell to the die not four beats");

  a_beats_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_sop |-> $past(m_valid))
  else $error("%m: beat without its beat 0");

endmodule

bind lpps_link_tx lpps_link_tx_chk #(
    .DEPTH(DEPTH)
) u_link_tx_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_valid     (s_valid),
    .s_sop       (s_sop),
    .m_room      (m_room),
    .s_lane_state(s_lane_state),
    .s_phy_up    (s_phy_up),
    .m_phy_valid (m_phy_valid),
    .wr_seq      (wr_seq_reg),
    .ack_seq     (ack_seq_reg),
    .send_seq    (send_seq_reg),
    .stored      (write_first)
);

bind lpps_link_rx lpps_link_rx_chk #(
    .RELEASE_PHASE(RELEASE_PHASE)
) u_link_rx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot_phase    (slot_phase),
    .m_valid       (m_valid),
    .m_sop         (m_sop),
    .m_live_valid  (m_live_valid),
    .m_lane_state  (m_lane_state),
    .m_rx_expect   (m_rx_expect),
    .m_rx_nak      (m_rx_nak),
    .m_far_valid   (m_far_valid),
    .align_count   (align_count),
    .align_overflow(align_overflow)
);
