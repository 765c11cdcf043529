// Link testbench: a port-die lane pair and a plane-die lane pair back to back
`include "lpps_defs.vh"

`ifndef LPPS_TB_LINK_PLANE
`define LPPS_TB_LINK_PLANE 0
`endif

// The testbench's own check runs it on behavioural endpoints
`ifdef LPPS_TB_LINK_TX
`define LPPS_TB_LINK_MODEL
`endif
`ifndef LPPS_TB_LINK_TX
`define LPPS_TB_LINK_TX lpps_link_tx
`endif
`ifndef LPPS_TB_LINK_RX
`define LPPS_TB_LINK_RX lpps_link_rx
`endif

module lpps_link_tb;

  import lpps_link_tb_pkg::*;

  localparam int PORT_END = 0;
  localparam int PLANE_END = 1;
  localparam int SEQ_SPAN = 1 << `LPPS_LINK_SEQ_W;
  localparam int TAKE_W = `LPPS_LINK_TAKE_W;

  // Phases of plane p: a frame starts one cycle after beat 0 reaches the
  // transmitter
  localparam int PLANE = `LPPS_TB_LINK_PLANE;
  localparam int FRAME_PHASE_PORT = PLANE % 4;
  localparam int RELEASE_PHASE_PORT = (PLANE + 1) % 4;
  localparam int FRAME_PHASE_PLANE = (PLANE + 2) % 4;
  localparam int RELEASE_PHASE_PLANE = (PLANE + 3) % 4;

  localparam int BRINGUP_CYCLES = 400;
  localparam int PROGRESS_CYCLES = 3000;
  localparam int LIVE_WINDOW = 6;

  // A frame starts in its phase and its flit 0 is on the lane two cycles
  // later, after the buffer read and the output register
  localparam int LANE_DELAY = 2;
  localparam int HISTORY = 8;
  localparam int LIVE_DELAY_MAX = 12;

  // Place of a stored error in the header rather than a beat
  localparam int STORED_HEADER = 4;

  // Clocks and resets of the two dies
  logic [1:0] clk = 2'b00;
  logic [1:0] rst_n = 2'b00;
  real        clock_offset;

  // Per end: slot phase, transmitter and receiver ports
  logic [   `LPPS_PHASE_W-1:0] slot_phase   [2];
  logic                        tx_s_valid   [2];
  logic                        tx_s_sop     [2];
  logic [  `LPPS_BEAT_W-1:0]   tx_s_data    [2];
  logic [   `LPPS_HDR_W-1:0]   tx_s_hdr     [2];
  logic                        tx_s_beat_err[2];
  logic                        tx_m_room    [2];
  logic [        TAKE_W-1:0]   tx_s_live_take [2];
  logic                        tx_s_live_empty[2];
  logic                        hold         [2];
  logic                        plane_seen   [2];
  logic                        force_down   [2];
  logic                        tx_m_acked   [2];
  logic                        tx_m_limit   [2];
  logic                        tx_m_replay  [2];
  logic                        tx_m_nak_sent[2];
  logic                        tx_m_ecc_corr[2];
  logic                        tx_m_ecc_uncorr[2];
  logic                        tx_m_ecc_fatal[2];
  logic                        tx_phy_up    [2];
  logic                        tx_phy_valid [2];
  logic [  `LPPS_BEAT_W-1:0]   tx_phy_data  [2];
  logic [`LPPS_LINK_SIDE_W-1:0] tx_phy_side [2];

  logic                        rx_phy_up    [2];
  logic                        rx_phy_valid [2];
  logic [  `LPPS_BEAT_W-1:0]   rx_phy_data  [2];
  logic [`LPPS_LINK_SIDE_W-1:0] rx_phy_side [2];
  bit                          rx_phy_head  [2];
  logic                        rx_m_valid   [2];
  logic                        rx_m_sop     [2];
  logic [  `LPPS_BEAT_W-1:0]   rx_m_data    [2];
  logic [   `LPPS_HDR_W-1:0]   rx_m_hdr     [2];
  logic                        rx_m_live_valid[2];
  logic [        TAKE_W-1:0]   rx_m_live_take[2];
  logic                        rx_m_live_empty[2];
  logic [`LPPS_LANE_STATE_W-1:0] lane_state [2];
  logic [ `LPPS_LINK_SEQ_W-1:0] rx_expect   [2];
  logic                        rx_nak       [2];
  logic                        far_valid    [2];
  logic [ `LPPS_LINK_SEQ_W-1:0] far_ack     [2];
  logic                        far_nak      [2];
  logic                        rx_m_down    [2];
  logic                        rx_m_crc_err [2];
  logic                        rx_m_empty   [2];

  always #5 clk[0] = !clk[0];

  initial begin
    if (!$value$plusargs("OFFSET=%f", clock_offset)) clock_offset = 3.7;
    if (clock_offset <= 0.0 || clock_offset >= 10.0) $fatal(1, "OFFSET must lie inside one period");
    #(clock_offset);
    forever #5 clk[1] = !clk[1];
  end

  for (genvar e = 0; e < 2; e++) begin : g_end
    localparam int FRAME_PHASE = e == PORT_END ? FRAME_PHASE_PORT : FRAME_PHASE_PLANE;
    localparam int RELEASE_PHASE = e == PORT_END ? RELEASE_PHASE_PORT : RELEASE_PHASE_PLANE;

    lpps_slot_phase u_slot_phase (
        .clk       (clk[e]),
        .rst_n     (rst_n[e]),
        .slot_phase(slot_phase[e])
    );

    // The port die sends no live fields
    `LPPS_TB_LINK_TX #(
        .FRAME_PHASE(FRAME_PHASE),
        .CARRY_LIVE (e == PLANE_END)
    ) u_tx (
        .clk         (clk[e]),
        .rst_n       (rst_n[e]),
        .s_valid     (tx_s_valid[e]),
        .s_sop       (tx_s_sop[e]),
        .s_data      (tx_s_data[e]),
        .s_hdr       (tx_s_hdr[e]),
        .s_beat_err  (tx_s_beat_err[e]),
        .m_room      (tx_m_room[e]),
        .s_live_take (tx_s_live_take[e]),
        .s_live_empty(tx_s_live_empty[e]),
        .s_lane_state(lane_state[e]),
        .s_hold      (hold[e]),
        .s_plane_seen(plane_seen[e]),
        .s_rx_expect (rx_expect[e]),
        .s_rx_nak    (rx_nak[e]),
        .s_far_valid (far_valid[e]),
        .s_far_ack   (far_ack[e]),
        .s_far_nak   (far_nak[e]),
        .m_acked     (tx_m_acked[e]),
        .m_limit     (tx_m_limit[e]),
        .m_replay    (tx_m_replay[e]),
        .m_nak_sent  (tx_m_nak_sent[e]),
        .m_ecc_corr  (tx_m_ecc_corr[e]),
        .m_ecc_uncorr(tx_m_ecc_uncorr[e]),
        .m_ecc_fatal (tx_m_ecc_fatal[e]),
        .s_phy_up    (tx_phy_up[e]),
        .m_phy_valid (tx_phy_valid[e]),
        .m_phy_data  (tx_phy_data[e]),
        .m_phy_side  (tx_phy_side[e])
    );

    `LPPS_TB_LINK_RX #(
        .RELEASE_PHASE(RELEASE_PHASE)
    ) u_rx (
        .clk         (clk[e]),
        .rst_n       (rst_n[e]),
        .slot_phase  (slot_phase[e]),
        .s_phy_up    (rx_phy_up[e]),
        .s_phy_valid (rx_phy_valid[e]),
        .s_phy_data  (rx_phy_data[e]),
        .s_phy_side  (rx_phy_side[e]),
        .m_valid     (rx_m_valid[e]),
        .m_sop       (rx_m_sop[e]),
        .m_data      (rx_m_data[e]),
        .m_hdr       (rx_m_hdr[e]),
        .m_live_valid(rx_m_live_valid[e]),
        .m_live_take (rx_m_live_take[e]),
        .m_live_empty(rx_m_live_empty[e]),
        .m_lane_state(lane_state[e]),
        .m_rx_expect (rx_expect[e]),
        .m_rx_nak    (rx_nak[e]),
        .m_far_valid (far_valid[e]),
        .m_far_ack   (far_ack[e]),
        .m_far_nak   (far_nak[e]),
        .s_tx_limit  (tx_m_limit[e]),
        .s_force_down(force_down[e]),
        .s_hold      (hold[e]),
        .s_plane_seen(plane_seen[e]),
        .m_down      (rx_m_down[e]),
        .m_crc_err   (rx_m_crc_err[e]),
        .m_empty     (rx_m_empty[e])
    );
  end

  // Expected cell on a live-field queue entry
  typedef struct {
    bit [TAKE_W-1:0] take;
    bit              empty;
    int              kind;
    bit              up;
    int              cycle;
  } live_entry_t;

  // Test state
  string       test_name;
  int          cycle;
  int          errors;
  int          epoch;
  bit          downs_allowed;
  bit          steady;
  bit          trace;
  bit          started;
  int          limit_cycle = -100000;
  bit          phy_reset;
  int          watchdog_cycles;

  link_channel channel[2];
  frame_collector tx_collect[2];
  frame_collector rx_collect[2];
  rx_count_model rx_count[2];

  // Cell source of each end, direction e to 1 - e
  link_cell    sent[2][$];
  link_cell    src_cell[2];
  int          src_beat[2];
  int          src_left[2];
  int          load_pct[2];
  int          send_phase[2];
  int          frame_phase[2];
  int          release_phase[2];

  // Cell sink of each end
  link_cell    rx_cell[2];
  int          rx_beat[2];
  int          last_delivered[2];
  int          delivered[2];
  int          last_delivery_cycle[2];
  int          up_epoch[2];
  int          slots_busy[2];
  int          released_session[2];
  int          released_history[2][HISTORY];
  int          up_since[2];
  logic [`LPPS_LANE_STATE_W-1:0] state_history[2][HISTORY];
  bit          hold_history[2][HISTORY];
  int          last_replay_cycle[2];
  int          last_phy_down[2];
  int          gaps_seen[2];
  int          first_release[2];
  int          release_cycle[2];
  int          last_release[2];

  // Transmitted frames, per direction
  int          session_base[2];
  int          last_seq[2];
  bit          last_seq_valid[2];
  int          highest_index[2];
  int          wire_frames[2];
  int          wire_cells[2];
  int          wire_naks[2];
  int          wire_rewinds[2];
  int          wire_inits[2];
  int          wire_poisoned[2];
  int          late_next[2] = '{-1, -1};
  int stored_next[2] = '{-1, -1};
  int stored_uncorr[2];
  int flip_address[2] = '{-1, -1};
  beat_t flip_mask[2];
  int hdr_flip_address[2] = '{-1, -1};
  hdr_t hdr_flip_mask[2];
  int stored_fatal[2];

  // Received frames and unit strobes, per end
  live_entry_t live_expect[2][$];
  int          good_frames[2];
  int          bad_frames[2];
  int          crc_errors[2];
  int          crc_strobes[2];
  int          quiet_crc_errors[2];
  int          replays[2];
  int          limits[2];
  int          naks_sent[2];
  int          downs[2];
  int          lives[2];
  int          ups[2];
  // A live frame has been delivered since the lane came up
  bit          live_session[2];

  // Per-end history
  logic [`LPPS_LANE_STATE_W-1:0] state_last[2];
  int          hold_left[2];
  bit [TAKE_W-1:0] take_history[2][$];
  bit          empty_history[2][$];
  int          live_cycles[2][$];
  int          hold_run[2];
  int          end_cycle[2];
  bit          in_reset[2];
  bit          empty_last[2];
  bit          empty_seen[2];
  int          cell_arrival[2];
  bit          flit_since_reset[2];
  int          reset_release[2];

  // Cycles in which a CRC strobe would come from a frame that ended in the
  // receiver's quiet time: LINK_TIMER cycles from the down or from reset,
  // strobed a cycle after the frame ends
  int          quiet_first[2];
  int          quiet_last[2] = '{-1, -1};

  // Bad windows that ended after the quiet time on a lane that was not up,
  // on the far end's frame boundary and off it
  int          down_bad_frames[2];
  int          down_bad_windows[2];

  // PHY status of lane d (from end d): the receiving end sees a rise first
  bit          lane_phy[2];
  int          phy_delay[2];
  bit          tx_phy_pending[2];
  int          tx_phy_wait[2];

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Heavy bit errors can reach REPLAY_LIMIT, after which both ends go down
  function automatic bit down_expected();
    return downs_allowed || cycle - limit_cycle < BRINGUP_CYCLES;
  endfunction

  function automatic bit is_up(int e);
    return lane_state[e] == `LPPS_LANE_UP;
  endfunction

  // A cell with a stored error is in this session and not yet delivered
  function automatic bit stored_armed(int e, bit header);
    for (int index = sent[e].size() - 1; index >= session_base[e]; index--) begin
      if ((header ? sent[e][index].stored_header : sent[e][index].stored_beat >= 0) &&
          index > last_delivered[1-e])
        return 1;
    end
    return 0;
  endfunction

  // Two bits of a stored beat flipped in the plane die's replay buffer; the
  // beat code keeps its data in bits 0 to 127, the first two 64-bit columns
  function automatic void flip_stored(int e, int address, beat_t mask);
`ifndef LPPS_TB_LINK_MODEL
    if (e == PLANE_END) begin
      for (int index = 0; index < 64; index++) begin
        if (mask[index]) begin
          g_end[PLANE_END].u_tx.u_store.u_beats.g_macros.g_row[0].g_col[0].g_regfile.u_macro.mem[address][index] =
              ~g_end[PLANE_END].u_tx.u_store.u_beats.g_macros.g_row[0].g_col[0].g_regfile.u_macro.mem[address][index];
        end
        if (mask[64+index]) begin
          g_end[PLANE_END].u_tx.u_store.u_beats.g_macros.g_row[0].g_col[1].g_regfile.u_macro.mem[address][index] =
              ~g_end[PLANE_END].u_tx.u_store.u_beats.g_macros.g_row[0].g_col[1].g_regfile.u_macro.mem[address][index];
        end
      end
      return;
    end
`endif
    fail("stored errors are planted in the plane die's transmitter of the RTL only");
  endfunction

  // The header table of the replay buffer stays in flops, with the header in
  // its low bits
  function automatic void flip_stored_header(int e, int address, hdr_t mask);
`ifndef LPPS_TB_LINK_MODEL
    if (e == PLANE_END) begin
      for (int index = 0; index < `LPPS_HDR_W; index++) begin
        if (mask[index]) begin
          g_end[PLANE_END].u_tx.u_store.u_hdrs.g_flops.mem_reg[address][index] =
              ~g_end[PLANE_END].u_tx.u_store.u_hdrs.g_flops.mem_reg[address][index];
        end
      end
      return;
    end
`endif
    fail("stored errors are planted in the plane die's transmitter of the RTL only");
  endfunction

  // Transmitted frame checks: CRC, fields and the sequenced part against the
  // cells given to the transmitter in this session
  function automatic void check_tx_frame(int e, link_frame frame);
    int kind = frame.kind();
    int index = -1;
    bit poisoned = 0;
    bit first_send = 0;
    link_cell item;
    hdr_t expected_hdr;
    int decided = frame.start_cycle - LANE_DELAY;
    wire_frames[e]++;
    if (trace) begin
      $display("cycle %0d: end %0d sends %s, state %0d, hold %0d, PHY %0d %0d", cycle, e,
               frame.describe(), lane_state[e], hold[e], tx_phy_up[e], rx_phy_up[e]);
    end
    if (kind == `LPPS_LINK_CELL) begin
      for (int candidate = sent[e].size() - 1; candidate >= session_base[e]; candidate--) begin
        if ((candidate - session_base[e]) % SEQ_SPAN == frame.seq()) begin
          index = candidate;
          break;
        end
      end
      if (index >= 0) begin
        // The first read of a stored error marks the entry
        item = sent[e][index];
        first_send = item.sends == 0;
        item.sends++;
        poisoned = item.poisoned_at(decided) || item.stored_header ||
            (item.stored_beat > 0 && first_send && !item.header[`LPPS_HDR_ERR]);
        expected_hdr = item.sent_header(decided) ^ item.stored_hdr_flip;
        if (item.stored_beat == 0 || (item.stored_beat > 0 && !first_send)) begin
          expected_hdr[`LPPS_HDR_ERR] = 1'b1;
        end
      end
    end
    if (poisoned) wire_poisoned[e]++;
    if (frame.side[`LPPS_LF_CRC] != (frame_crc(frame.data, frame.side) ^ 32'(poisoned))) begin
      fail($sformatf("end %0d sent a frame with CRC %h, expected %h%s (%s)", e,
                     frame.side[`LPPS_LF_CRC], frame_crc(frame.data, frame.side),
                     poisoned ? " with bit 0 inverted" : "", frame.describe()));
    end
    if (kind == 3) fail($sformatf("end %0d sent a frame of the reserved type", e));
    if (frame.side[13] || frame.side[127:125] != 3'd0) begin
      fail($sformatf("end %0d sent reserved sideband bits set", e));
    end
    if (e == PORT_END) begin
      if (frame.empty() || frame.take() != '0) fail("port die frame with live plane fields");
    end else if (kind != `LPPS_LINK_INIT) begin
      bit found = 0;
      for (int index = 0; index < take_history[e].size(); index++) begin
        if (live_cycles[e][index] >= frame.start_cycle - LIVE_WINDOW
            && live_cycles[e][index] <= frame.start_cycle
            && take_history[e][index] == frame.take() && empty_history[e][index] == frame.empty())
          found = 1;
      end
      if (!found) begin
        fail($sformatf("plane die frame carries take %h empty %0d, not driven in the %0d cycles before it",
                       frame.take(), frame.empty(), LIVE_WINDOW));
      end
    end
    if (frame.nak()) wire_naks[e]++;
    if (frame.start_phase != (frame_phase[e] + LANE_DELAY) % 4) begin
      fail($sformatf("end %0d put flit 0 on the lane at phase %0d, expected %0d", e,
                     frame.start_phase, (frame_phase[e] + LANE_DELAY) % 4));
    end
    if (frame.start_hold && !(kind == `LPPS_LINK_INIT && !frame.seen())) begin
      fail($sformatf("end %0d sent %s while holding", e, frame.describe()));
    end
    if (kind != `LPPS_LINK_CELL && (frame.seq() != 0 || frame.header() != '0 || frame.data != '0)) begin
      fail($sformatf("end %0d sent %s with a number, header or data", e, frame.describe()));
    end
    if (kind == `LPPS_LINK_INIT) begin
      wire_inits[e]++;
      if (frame.ack() != 0 || frame.nak() || frame.empty() || frame.take() != '0) begin
        fail($sformatf("end %0d sent %s with live fields", e, frame.describe()));
      end
    end else if (frame.start_up) begin
      int ahead = (frame.ack() - frame.start_released) & (SEQ_SPAN - 1);
      if (ahead > 4) begin
        fail($sformatf("end %0d acknowledged %0d with %0d cells of the session released", e,
                       frame.ack(), frame.start_released));
      end
    end
    if (kind == `LPPS_LINK_CELL) begin
      int seq = frame.seq();
      wire_cells[e]++;
      if (!frame.start_maybe_up) begin
        fail($sformatf("end %0d started a cell frame while its lane was not up", e));
      end
      if (index < 0) begin
        fail($sformatf("end %0d sent cell frame %0d, beyond the %0d cells of this session", e,
                       seq, sent[e].size() - session_base[e]));
      end else begin
        if (frame.data != item.wire_payload() || frame.header() != expected_hdr) begin
          string parts = frame.header() != expected_hdr ? " header" : "";
          for (int beat = 0; beat < FLITS; beat++) begin
            if (frame.data[beat*BEAT_W+:BEAT_W] != BEAT_W'(item.wire_payload() >> (beat * BEAT_W)))
              parts = {parts, $sformatf(" beat %0d", beat)};
          end
          fail($sformatf("end %0d cell frame %0d does not hold cell %0d (given in cycle %0d%s), wrong:%s",
                         e, seq, index, sent[e][index].decide_cycle,
                         sent[e][index].doomed ? " while the lane was not up" : "", parts));
        end
        // Frames lost to a PHY down leave a gap that a replay fills
        if (tx_collect[e].gaps != gaps_seen[e]) begin
          gaps_seen[e] = tx_collect[e].gaps;
          if (index > highest_index[e]) highest_index[e] = index - 1;
        end
        if (index > highest_index[e] + 1) begin
          fail($sformatf("end %0d sent cell %0d before cell %0d", e, index, highest_index[e] + 1));
        end
        // A cell behind no other leaves in the frame that starts in the
        // cycle after its beat 0
        if (index > highest_index[e] && sent[e][index].lane_idle
            && last_replay_cycle[e] < sent[e][index].decide_cycle
            && last_phy_down[e] < sent[e][index].decide_cycle
            && frame.start_cycle != sent[e][index].decide_cycle + 1 + LANE_DELAY) begin
          fail($sformatf("end %0d sent cell %0d with flit 0 %0d cycles after its beat 0", e, index,
                         frame.start_cycle - sent[e][index].decide_cycle));
        end
        if (index > highest_index[e]) highest_index[e] = index;
      end
      if (last_seq_valid[e] && seq != (last_seq[e] + 1) % SEQ_SPAN) begin
        wire_rewinds[e]++;
        last_replay_cycle[e] = cycle;
      end
      last_seq[e] = seq;
      last_seq_valid[e] = 1;
    end
  endfunction

  // Received frames: good ones must show their live fields, bad ones none
  function automatic void check_rx_frame(int e, link_frame frame);
    if (trace) begin
      $display("cycle %0d: end %0d receives %s, CRC %s, state %0d", cycle, e, frame.describe(),
               frame.crc_good() ? "good" : "bad", lane_state[e]);
    end
    if (frame.crc_good()) begin
      live_entry_t entry;
      good_frames[e]++;
      entry.take  = frame.take();
      entry.empty = frame.empty();
      entry.kind  = frame.kind();
      // A lane that is not up may be hunting for the frame boundary, so only
      // frames that reach an up lane must show their live fields
      entry.up    = is_up(e);
      entry.cycle = cycle;
      // Inits carry no live part
      if (entry.kind != `LPPS_LINK_INIT) live_expect[e].push_back(entry);
    end else begin
      // A lane that is not up may hunt for the frame boundary, so only the
      // bad frames of an up lane are counted against its CRC errors
      if (is_up(e)) bad_frames[e]++;
    end
  endfunction

  function automatic void check_live(int e);
    // Take counts belong to the session: 0 while the lane is not up and
    // until its first live frame
    if (!is_up(e)) live_session[e] = 0;
    if (rx_m_live_valid[e] === 1'b1 && is_up(e)) live_session[e] = 1;
    if (!live_session[e] && rx_m_live_take[e] !== '0) begin
      fail($sformatf("end %0d: take counts %h %s", e, rx_m_live_take[e],
                     is_up(e) ? "before the first live frame of the session" : "while the lane is not up"));
    end
    if (rx_m_live_valid[e] === 1'b1) begin
      bit matched = 0;
      lives[e]++;
      while (live_expect[e].size() > 0 && !matched) begin
        live_entry_t entry = live_expect[e].pop_front();
        if (entry.take == rx_m_live_take[e] && entry.empty == rx_m_live_empty[e]) begin
          matched = 1;
        end else if (entry.up && is_up(e) && cycle - limit_cycle > LIVE_DELAY_MAX) begin
          fail($sformatf("end %0d: live fields of a good frame of cycle %0d not delivered", e,
                         entry.cycle));
        end
      end
      if (!matched) begin
        fail($sformatf("end %0d: live fields take %h empty %0d from no good frame", e,
                       rx_m_live_take[e], rx_m_live_empty[e]));
      end
    end
    while (live_expect[e].size() > 0 && cycle - live_expect[e][0].cycle > LIVE_DELAY_MAX) begin
      live_entry_t entry = live_expect[e].pop_front();
      if (entry.up && is_up(e) && cycle - limit_cycle > LIVE_DELAY_MAX) begin
        fail($sformatf("end %0d: live fields of the good frame of cycle %0d never delivered", e,
                       entry.cycle));
      end
    end
  endfunction

  // Delivered cells: exactly once, in order, beat 0 at the release phase,
  // nothing of an earlier session after a new bring-up
  function automatic void finish_cell(int e, link_cell seen_cell);
    int direction = 1 - e;
    int id = int'(seen_cell.payload[31:0]);
    link_cell item;
    if (id < 0 || id >= sent[direction].size()) begin
      fail($sformatf("end %0d received cell id %0d that was never sent", e, id));
      return;
    end
    item = sent[direction][id];
    if (item.wire_payload() != seen_cell.payload || item.delivered_header() != seen_cell.header) begin
      fail($sformatf("end %0d received cell %0d with wrong contents", e, id));
    end
    if (id <= last_delivered[e]) begin
      fail($sformatf("end %0d received cell %0d after cell %0d", e, id, last_delivered[e]));
      return;
    end
    if (item.doomed) begin
      fail($sformatf("end %0d received cell %0d, which was given while the lane was not up", e,
                     id));
    end
    for (int skipped = id - 1; skipped > last_delivered[e]; skipped--) begin
      if (sent[direction][skipped].epoch == item.epoch && !sent[direction][skipped].doomed) begin
        fail($sformatf("end %0d received cell %0d, cell %0d of the same session (given in cycle %0d) is missing",
                       e, id, skipped, sent[direction][skipped].decide_cycle));
        break;
      end
    end
    if (item.epoch < up_epoch[e]) begin
      fail($sformatf("end %0d received cell %0d of an earlier session after a new bring-up", e,
                     id));
    end
    last_delivered[e] = id;
    delivered[e]++;
    last_delivery_cycle[e] = cycle;
  endfunction

  function automatic void check_cells(int e);
    if (rx_beat[e] > 0) begin
      if (rx_m_valid[e] !== 1'b1 || rx_m_sop[e] !== 1'b0) begin
        fail($sformatf("end %0d: cell cut after beat %0d", e, rx_beat[e] - 1));
        rx_beat[e] = 0;
        rx_cell[e] = null;
        return;
      end
      rx_cell[e].payload[rx_beat[e]*BEAT_W+:BEAT_W] = rx_m_data[e];
      rx_beat[e]++;
      if (rx_beat[e] == FLITS) begin
        finish_cell(e, rx_cell[e]);
        rx_beat[e] = 0;
        rx_cell[e] = null;
      end
      return;
    end
    if (rx_m_valid[e] === 1'b1) begin
      if (rx_m_sop[e] !== 1'b1) begin
        fail($sformatf("end %0d: beat without sop", e));
        return;
      end
      if (int'(slot_phase[e]) != release_phase[e]) begin
        fail($sformatf("end %0d released beat 0 at phase %0d, expected %0d", e, slot_phase[e],
                       release_phase[e]));
      end
      if (empty_last[e]) fail($sformatf("end %0d: m_empty was high in the cycle before a release", e));
      rx_cell[e] = new(-1, 0, cycle);
      rx_cell[e].payload[BEAT_W-1:0] = rx_m_data[e];
      rx_cell[e].header = rx_m_hdr[e];
      rx_beat[e] = 1;
      release_cycle[e] = cycle;
      slots_busy[e]++;
      released_session[e]++;
      if (first_release[e] < 0) first_release[e] = cycle;
      last_release[e] = cycle;
    end
  endfunction

  // Lane state, strobes and room
  function automatic void check_lane(int e);
    if (rx_m_crc_err[e] === 1'b1 && state_last[e] == `LPPS_LANE_UP) crc_errors[e]++;
    if (lane_state[e] == `LPPS_LANE_DOWN && state_last[e] != `LPPS_LANE_DOWN) begin
      quiet_first[e] = cycle + 1;
      quiet_last[e]  = cycle + `LPPS_LINK_TIMER;
    end
    if (rx_m_crc_err[e] === 1'b1 && cycle >= quiet_first[e] && cycle <= quiet_last[e]) begin
      quiet_crc_errors[e]++;
      fail($sformatf("end %0d counted a CRC error in its quiet time (cycles %0d to %0d)", e,
                     quiet_first[e], quiet_last[e]));
    end

    // A CRC error is a frame with a bad CRC, and a window that the receiver
    // reads across two frames while it hunts is none
    if (rx_m_crc_err[e] === 1'b1) begin
      crc_strobes[e]++;
      if (!rx_count[e].ended || rx_count[e].ended_good) begin
        fail($sformatf("end %0d strobed a CRC error with no bad frame ending", e));
      end else if (!rx_count[e].ended_on_boundary) begin
        fail($sformatf("end %0d counted a CRC error for a window off the far end's frame boundary",
                       e));
      end
    end
    if (rx_count[e].ended && !rx_count[e].ended_good && state_last[e] != `LPPS_LANE_UP
        && (cycle < quiet_first[e] || cycle > quiet_last[e])) begin
      if (rx_count[e].ended_on_boundary) down_bad_frames[e]++;
      else down_bad_windows[e]++;
    end
    if (tx_m_replay[e] === 1'b1) begin
      replays[e]++;
      last_replay_cycle[e] = cycle;
    end
    if (tx_m_limit[e] === 1'b1) begin
      limits[e]++;
      limit_cycle = cycle;
    end
    if (tx_m_nak_sent[e] === 1'b1) naks_sent[e]++;
    // Unknown counts as reported: a real replay buffer starts with any value
    if (tx_m_ecc_uncorr[e] === 1'b1 && tx_m_ecc_corr[e] === 1'b0 && tx_m_ecc_fatal[e] === 1'b0 &&
        stored_armed(e, 0)) begin
      stored_uncorr[e]++;
    end else if (tx_m_ecc_fatal[e] === 1'b1 && tx_m_ecc_corr[e] === 1'b0 &&
                 tx_m_ecc_uncorr[e] === 1'b0 && stored_armed(e, 1)) begin
      stored_fatal[e]++;
    end else if (tx_m_ecc_corr[e] !== 1'b0 || tx_m_ecc_uncorr[e] !== 1'b0 || tx_m_ecc_fatal[e] !== 1'b0) begin
      fail($sformatf("end %0d reported a replay buffer error (corrected %b, double %b, fatal %b, lane state %0d, %0d cells given), none was injected",
                     e, tx_m_ecc_corr[e], tx_m_ecc_uncorr[e], tx_m_ecc_fatal[e], lane_state[e],
                     sent[e].size()));
    end
    if (rx_m_down[e] === 1'b1) begin
      downs[e]++;
      if (!down_expected()) fail($sformatf("end %0d: m_down with no down cause", e));
    end
    if (tx_m_room[e] === 1'b1 && state_last[e] != `LPPS_LANE_UP) begin
      fail($sformatf("end %0d offers room after a cycle not up", e));
    end
    if (hold_run[e] >= 2 && lane_state[e] != `LPPS_LANE_DOWN) begin
      fail($sformatf("end %0d not down while holding", e));
    end
    if (lane_state[e] === 2'd3 || $isunknown(lane_state[e])) begin
      fail($sformatf("end %0d lane state %b", e, lane_state[e]));
    end
    if (is_up(e) && state_last[e] != `LPPS_LANE_UP) begin
      ups[e]++;
      up_epoch[e] = epoch;
      released_session[e] = 0;
      up_since[e] = cycle;
      session_base[e] = sent[e].size();
      highest_index[e] = session_base[e] - 1;
      last_seq_valid[e] = 0;
    end
    if (!is_up(e) && state_last[e] == `LPPS_LANE_UP) begin
      epoch++;
      if (!down_expected()) fail($sformatf("end %0d lane left up with no down cause", e));
      if (e == PLANE_END) hold_left[e] = $urandom_range(8, 40);
    end
  endfunction

  // Transmitter inputs: cells at the die's send phase while there is room
  function automatic void drive_source(int e);
    tx_s_valid[e] = 1'b0;
    tx_s_sop[e]   = 1'b0;
    tx_s_data[e]  = '0;
    tx_s_hdr[e]   = '0;
    if (src_cell[e] == null && src_left[e] > 0 && tx_m_room[e] === 1'b1
        && int'(slot_phase[e]) == send_phase[e]
        && $urandom_range(0, 99) < load_pct[e]) begin
      src_cell[e] = new(sent[e].size(), epoch, cycle);
      // Room covers a cycle after a down, and such a cell is dropped
      src_cell[e].doomed = !is_up(e);
      src_cell[e].lane_idle = highest_index[e] == sent[e].size() - 1
          && cycle - last_replay_cycle[e] > 2 * `LPPS_LINK_TIMER
          && cycle - last_phy_down[e] > 2 * FLITS;
      if (late_next[e] >= 0) begin
        src_cell[e].late_beat = late_next[e];
        if (late_next[e] > 0) src_cell[e].header[`LPPS_HDR_ERR] = 1'b0;
        late_next[e] = -1;
      end
      if (stored_next[e] == STORED_HEADER) begin
        int first = $urandom_range(0, `LPPS_HDR_ERR - 1);
        int second = (first + 1 + $urandom_range(0, `LPPS_HDR_ERR - 2)) % `LPPS_HDR_ERR;
        src_cell[e].stored_header = 1;
        src_cell[e].stored_hdr_flip = '0;
        src_cell[e].stored_hdr_flip[first] = 1'b1;
        src_cell[e].stored_hdr_flip[second] = 1'b1;
        src_cell[e].header[`LPPS_HDR_ERR] = 1'b0;
        stored_next[e] = -1;
      end else if (stored_next[e] >= 0) begin
        int first = $urandom_range(0, BEAT_W - 1);
        int second = (first + 1 + $urandom_range(0, BEAT_W - 2)) % BEAT_W;
        src_cell[e].stored_beat = stored_next[e];
        src_cell[e].stored_flip = '0;
        src_cell[e].stored_flip[first] = 1'b1;
        src_cell[e].stored_flip[second] = 1'b1;
        src_cell[e].header[`LPPS_HDR_ERR] = 1'b0;
        stored_next[e] = -1;
      end
      sent[e].push_back(src_cell[e]);
      src_beat[e] = 0;
      src_left[e]--;
    end
    tx_s_beat_err[e] = 1'b0;
    if (src_cell[e] != null) begin
      tx_s_valid[e] = 1'b1;
      tx_s_sop[e]   = src_beat[e] == 0;
      tx_s_data[e]  = src_cell[e].beat(src_beat[e]);
      tx_s_beat_err[e] = src_cell[e].late_beat == src_beat[e];
      // The word is flipped at the next falling edge, after its write
      if (src_cell[e].stored_beat == src_beat[e]) begin
        flip_address[e] = ((src_cell[e].id - session_base[e]) % `LPPS_LINK_DEPTH) * FLITS + src_beat[e];
        flip_mask[e] = src_cell[e].stored_flip;
      end
      if (src_cell[e].stored_header && src_beat[e] == 0) begin
        hdr_flip_address[e] = (src_cell[e].id - session_base[e]) % `LPPS_LINK_DEPTH;
        hdr_flip_mask[e] = src_cell[e].stored_hdr_flip;
      end
      if (src_beat[e] == 0) tx_s_hdr[e] = src_cell[e].header;
      src_beat[e]++;
      if (src_beat[e] == FLITS) src_cell[e] = null;
    end
    if (e == PLANE_END) begin
      tx_s_live_take[e] = {$urandom(), $urandom()};
      tx_s_live_empty[e] = $urandom_range(0, 1);
    end else begin
      tx_s_live_take[e] = '0;
      tx_s_live_empty[e] = 1'b0;
    end
    take_history[e].push_back(tx_s_live_take[e]);
    empty_history[e].push_back(tx_s_live_empty[e]);
    live_cycles[e].push_back(cycle);
    if (take_history[e].size() > 2 * LIVE_WINDOW + FLITS) begin
      void'(take_history[e].pop_front());
      void'(empty_history[e].pop_front());
      void'(live_cycles[e].pop_front());
    end
    if (hold_left[e] > 0) begin
      hold[e] = 1'b1;
      hold_left[e]--;
    end else begin
      hold[e] = 1'b0;
    end
    hold_run[e] = hold[e] ? hold_run[e] + 1 : 0;

    // The plane has one lane pair on each die here
    plane_seen[e] = rst_n[e] && lane_state[e] != `LPPS_LANE_DOWN;
    hold_history[e][cycle%HISTORY] = hold[e];
  endfunction

  // PHY status: a lane's receiver sees a rise before its first flit, so
  // the transmitter follows a rise after a few cycles. With +PHY_RESET the
  // PHY also takes both lanes down while either die is in reset.
  function automatic bit lane_ok(int lane);
    return lane_phy[lane] && (!phy_reset || (rst_n[0] && rst_n[1]));
  endfunction

  function automatic void drive_phy(int e);
    int incoming = 1 - e;
    rx_phy_up[e] = lane_ok(incoming);
    if (!lane_ok(e)) begin
      tx_phy_up[e] = 1'b0;
      tx_phy_wait[e] = phy_delay[e];
    end else if (tx_phy_wait[e] > 0) begin
      tx_phy_wait[e]--;
    end else begin
      tx_phy_up[e] = 1'b1;
    end
  endfunction

  // One cycle of end e, at its falling edge
  function automatic void step(int e);
    flit_t flit;
    link_frame frame;
    end_cycle[e]++;
    if (flip_address[e] >= 0) begin
      flip_stored(e, flip_address[e], flip_mask[e]);
      flip_address[e] = -1;
    end
    if (hdr_flip_address[e] >= 0) begin
      flip_stored_header(e, hdr_flip_address[e], hdr_flip_mask[e]);
      hdr_flip_address[e] = -1;
    end

    // The flit that the receiver took at this clock edge
    flit.valid = rx_phy_valid[e] && rx_phy_up[e];
    flit.data  = rx_phy_data[e];
    flit.side  = rx_phy_side[e];
    flit.head  = rx_phy_head[e];
    if (rst_n[e]) begin
      rx_count[e].push(flit, state_last[e] != `LPPS_LANE_UP, rx_phy_up[e]);
    end else begin
      rx_count[e].reset();
    end

    // Lane toward the far end
    flit.valid = tx_phy_valid[e] === 1'b1;
    flit.data  = tx_phy_data[e];
    flit.side  = tx_phy_side[e];
    if (!rst_n[e] && flit.valid) fail($sformatf("end %0d sends in reset", e));
    if (!tx_phy_up[e] && flit.valid) fail($sformatf("end %0d sends while its PHY is down", e));
    // A frame that starts while the PHY is down takes no cell
    if (!tx_phy_up[e]) last_phy_down[e] = cycle;
    frame = tx_collect[e].push(flit, cycle);
    if (flit.valid && tx_collect[e].index == 1) begin
      tx_collect[e].frame.start_phase = int'(slot_phase[e]);
      tx_collect[e].frame.start_up = is_up(e) && cycle - up_since[e] > HISTORY;
      tx_collect[e].frame.start_maybe_up =
          state_history[e][(cycle - LANE_DELAY) % HISTORY] == `LPPS_LANE_UP
          || state_history[e][(cycle - LANE_DELAY - 1) % HISTORY] == `LPPS_LANE_UP;
      tx_collect[e].frame.start_hold = hold_history[e][(cycle - LANE_DELAY - 1) % HISTORY]
          && hold_history[e][(cycle - LANE_DELAY - 2) % HISTORY];
      tx_collect[e].frame.start_released = released_history[e][(cycle - LANE_DELAY - 3) % HISTORY];
    end
    if (frame != null) check_tx_frame(e, frame);
    channel[e].carry(flit);

    // Lane from the far end
    flit = channel[1-e].deliver();
    rx_phy_valid[e] = flit.valid;
    rx_phy_data[e]  = flit.data;
    rx_phy_side[e]  = flit.side;
    rx_phy_head[e]  = flit.head;
    if (flit.valid && rx_collect[e].index == 0 && flit.side[`LPPS_LF_TYPE] == `LPPS_LINK_CELL) begin
      cell_arrival[e] = cycle;
    end
    if (flit.valid) flit_since_reset[e] = 1;
    frame = rx_collect[e].push(flit, cycle);
    if (frame != null && rst_n[e] && rx_phy_up[e]) check_rx_frame(e, frame);

    if (!rst_n[e]) begin
      if (tx_m_room[e] === 1'b1 || rx_m_valid[e] === 1'b1 || rx_m_live_valid[e] === 1'b1) begin
        fail($sformatf("end %0d active in reset", e));
      end
      src_cell[e] = null;
      rx_cell[e] = null;
      rx_beat[e] = 0;
      live_expect[e].delete();
      hold_left[e] = 0;
      hold[e] = 1'b0;
      drive_source(e);
      state_last[e] = `LPPS_LANE_DOWN;
      state_history[e][cycle%HISTORY] = `LPPS_LANE_DOWN;
      flit_since_reset[e] = 0;
      reset_release[e] = cycle;
      quiet_first[e] = cycle + 2;
      quiet_last[e] = cycle + 1 + `LPPS_LINK_TIMER;
      empty_last[e] = 1'b1;
      drive_phy(e);
      return;
    end

    check_lane(e);
    check_cells(e);
    check_live(e);
    released_history[e][cycle%HISTORY] = released_session[e];
    state_history[e][cycle%HISTORY] = lane_state[e];
    empty_last[e] = rx_m_empty[e];
    if (rx_m_empty[e] === 1'b1) empty_seen[e] = 1;

    // With no cell frame on its way for a while and no cell leaving, the
    // receiver is empty: a cell is written as flit 3 arrives and leaves
    // within seven cycles
    if ((is_up(e) || !flit_since_reset[e]) && cycle - cell_arrival[e] > FLITS + 8
        && cycle - reset_release[e] > 2 && rx_beat[e] == 0 && rx_m_empty[e] !== 1'b1) begin
      fail($sformatf("end %0d: m_empty low with no cell frame since cycle %0d", e,
                     cell_arrival[e]));
    end

    // A lane that was not up in the cycle before has flushed its alignment
    // FIFO, so between cells it is empty exactly when no cell frame is
    // being collected
    if (state_last[e] != `LPPS_LANE_UP && !is_up(e) && rx_m_valid[e] !== 1'b1
        && rx_m_empty[e] !== !rx_count[e].cell_part) begin
      fail($sformatf("end %0d: m_empty %b on a lane that is not up, %s", e, rx_m_empty[e],
                     rx_count[e].cell_part ? "with part of a cell frame collected"
                                           : "with no cell and no cell frame collected"));
    end
    state_last[e] = lane_state[e];
    drive_source(e);
    drive_phy(e);
  endfunction

  function automatic int outstanding(int direction);
    int count = 0;
    for (int index = sent[direction].size() - 1; index > last_delivered[1-direction]; index--) begin
      if (sent[direction][index].epoch != epoch) break;
      if (!sent[direction][index].doomed) count++;
    end
    return count;
  endfunction

  // Both ends, in the order of their falling edges. The tests only wait
  // for cycles, so the timed code stays in this one process, which keeps
  // the Verilator build small.
  initial begin
    wait (started);
    forever begin
      @(negedge clk[0]);
      step(0);
      @(negedge clk[1]);
      step(1);
      cycle++;
      if (cycle > watchdog_cycles) begin
        $display("TEST FAILED: watchdog after %0d cycles", cycle);
        $fatal(1, "watchdog");
      end
      for (int direction = 0; direction < 2; direction++) begin
        if (outstanding(direction) > 0
            && cycle - last_delivery_cycle[1-direction] > PROGRESS_CYCLES
            && cycle - sent[direction][sent[direction].size()-1].decide_cycle > PROGRESS_CYCLES) begin
          $display("TEST FAILED: no cell delivered from end %0d for %0d cycles", direction,
                   PROGRESS_CYCLES);
          $fatal(1, "progress watchdog");
        end
      end
    end
  end

  task automatic run(int cycles);
    int target = cycle + cycles;
    wait (cycle >= target);
  endtask

  task automatic reset_end(int e, int cycles);
    if (rst_n[e]) epoch++;
    rst_n[e] = 1'b0;
    run(cycles);
    rst_n[e] = 1'b1;
  endtask

  task automatic wait_up(string what);
    int waited = 0;
    while (!(is_up(0) && is_up(1) && tx_m_room[0] === 1'b1 && tx_m_room[1] === 1'b1)) begin
      run(1);
      waited++;
      if (waited > BRINGUP_CYCLES) begin
        fail($sformatf("%s: lanes not up after %0d cycles (states %0d %0d)", what, waited,
                       lane_state[0], lane_state[1]));
        return;
      end
    end
    $display("cycle %0d: %s, lanes up after %0d cycles", cycle, what, waited);
  endtask

  // Traffic of both directions to its end: every cell given, delivered and
  // acknowledged
  task automatic drain(string what);
    int waited = 0;
    int progress = delivered[0] + delivered[1] + sent[0].size() + sent[1].size();
    while (src_left[0] > 0 || src_left[1] > 0 || outstanding(0) > 0 || outstanding(1) > 0
           || tx_m_acked[0] !== 1'b1 || tx_m_acked[1] !== 1'b1 || src_cell[0] != null
           || src_cell[1] != null) begin
      run(1);
      waited++;
      if (delivered[0] + delivered[1] + sent[0].size() + sent[1].size() != progress) begin
        progress = delivered[0] + delivered[1] + sent[0].size() + sent[1].size();
        waited = 0;
      end
      if (waited > PROGRESS_CYCLES) begin
        fail($sformatf("%s: %0d and %0d cells outstanding, acked %b %b after %0d cycles", what,
                       outstanding(0), outstanding(1), tx_m_acked[0], tx_m_acked[1], waited));
        return;
      end
    end
    run(LIVE_DELAY_MAX + 2);

    // A lane with no cell left must show empty between frames, or a drain
    // of its plane never ends
    for (int e = 0; e < 2; e++) empty_seen[e] = 0;
    run(2 * FLITS);
    for (int e = 0; e < 2; e++) begin
      if (!empty_seen[e]) fail($sformatf("%s: end %0d never empty with no cell on its lane", what, e));
    end
  endtask

  task automatic traffic(int cells, int load);
    src_left[0] = cells;
    src_left[1] = cells;
    load_pct[0] = load;
    load_pct[1] = load;
  endtask

  task automatic phy_drop(int lane, int cycles);
    $display("cycle %0d: PHY of the lane from end %0d down for %0d cycles", cycle, lane, cycles);
    lane_phy[lane] = 1'b0;
    run(cycles);
    lane_phy[lane] = 1'b1;
  endtask

  // Counts for one error at a time
  int base_replays[2];
  int base_crc[2];
  int base_naks[2];
  int base_rewinds[2];
  int base_bad[2];
  int base_poisoned[2];

  function automatic void mark();
    for (int e = 0; e < 2; e++) begin
      base_replays[e] = replays[e];
      base_crc[e] = crc_errors[e];
      base_naks[e] = wire_naks[e];
      base_rewinds[e] = wire_rewinds[e];
      base_bad[e] = bad_frames[e];
      base_poisoned[e] = wire_poisoned[e];
    end
  endfunction

  function automatic void expect_counts(string what, int direction, int replay_count,
                                        int nak_count, int crc_count);
    int far = 1 - direction;
    int seen_replays = replays[direction] - base_replays[direction];
    int seen_naks = wire_naks[far] - base_naks[far];
    int seen_crc = crc_errors[far] - base_crc[far];
    $display("cycle %0d: %s: %0d replays, %0d NAKs, %0d CRC errors", cycle, what, seen_replays,
             seen_naks, seen_crc);
    if (replay_count >= 0 && seen_replays != replay_count) begin
      fail($sformatf("%s: end %0d replayed %0d times, expected %0d", what, direction,
                     seen_replays, replay_count));
    end
    if (nak_count >= 0 && seen_naks != nak_count) begin
      fail($sformatf("%s: end %0d sent %0d NAKs, expected %0d", what, far, seen_naks,
                     nak_count));
    end
    if (crc_count >= 0 && seen_crc != crc_count) begin
      fail($sformatf("%s: end %0d counted %0d CRC errors, expected %0d", what, far, seen_crc,
                     crc_count));
    end
  endfunction

  // Tests
  task automatic bring_up(int stagger);
    $display("bring-up, stagger %0d", stagger);
    downs_allowed = 1;
    if (stagger >= 0) begin
      run(2);
      rst_n[0] = 1'b1;
      run(stagger);
      rst_n[1] = 1'b1;
    end else begin
      run(2);
      rst_n[1] = 1'b1;
      run(-stagger);
      rst_n[0] = 1'b1;
    end
    wait_up("bring-up");
    downs_allowed = 0;
  endtask

  // One cell per slot each way: the source never waits for room, and the
  // far end releases the cells in consecutive slots
  task automatic test_traffic(int cells);
    int start;
    bring_up(0);
    traffic(cells, 100);
    start = cycle;
    for (int e = 0; e < 2; e++) first_release[e] = -1;
    drain("traffic");
    $display("full load: %0d cells each way decided in %0d cycles", cells, cycle - start);
    for (int e = 0; e < 2; e++) begin
      $display("full load: end %0d released from cycle %0d to %0d", e, first_release[e],
               last_release[e]);
      if (last_release[e] - first_release[e] != 4 * (cells - 1)) begin
        fail($sformatf("full load: end %0d took %0d cycles for %0d cells", e,
                       last_release[e] - first_release[e], cells));
      end
    end
  endtask

  task automatic test_bringup(int stagger, int cells);
    bring_up(stagger);
    traffic(cells, 70);
    drain("after bring-up");
  endtask

  task automatic test_reset_alone(int cells);
    for (int round = 0; round < 4; round++) begin
      int e = round % 2;
      traffic(cells, 80);
      run($urandom_range(200, 600));
      downs_allowed = 1;
      $display("cycle %0d: reset of end %0d alone", cycle, e);
      reset_end(e, $urandom_range(2, 20));
      wait_up("after reset");
      run(50);
      downs_allowed = 0;
      traffic(cells, 80);
      drain("after reset");
    end
  endtask

  task automatic test_single(int count);
    for (int index = 0; index < count; index++) begin
      int direction = index % 2;
      traffic(200, 100);
      run($urandom_range(60, 200));
      mark();
      channel[direction].corrupt_field(FIELD_DATA, `LPPS_LINK_CELL, 0);
      drain("single error");
      run(2 * `LPPS_LINK_TIMER);
      expect_counts("one error", direction, 1, 1, 1);
      if (wire_rewinds[direction] - base_rewinds[direction] != 1) begin
        fail($sformatf("one error: %0d rewinds on the wire", wire_rewinds[direction] -
                       base_rewinds[direction]));
      end
    end
  endtask

  // Gives the next cell from end e a late error strobe on one beat and waits
  // until it is delivered
  task automatic late_cell(int e, int place);
    int first = sent[e].size();
    int index = -1;
    late_next[e] = place;
    while (late_next[e] >= 0) run(1);
    for (int candidate = first; candidate < sent[e].size(); candidate++) begin
      if (sent[e][candidate].late_beat == place) index = candidate;
    end
    if (index < 0) begin
      fail("late error: no cell took the strobe");
      return;
    end
    drain($sformatf("late error on beat %0d", place));
    run(2 * `LPPS_LINK_TIMER);
    if (last_delivered[1-e] < index) fail($sformatf("late error: cell %0d not delivered", index));
  endtask

  function automatic void expect_poisoned(string what, int e, int count);
    int seen = wire_poisoned[e] - base_poisoned[e];
    if (seen != count) begin
      fail($sformatf("%s: end %0d sent %0d poisoned frames, expected %0d", what, e, seen, count));
    end
  endfunction

  // Late error strobes from the plane die's transmitter. On beat 0 the strobe
  // changes nothing, because the plane has already flagged the header. On
  // beats 1 to 3 the frame in flight is poisoned, and the replay carries the
  // error flag. Then each place again on a cell that waits behind a replay
  // forced by a corrupted frame, so its first transmission starts after the
  // mark and carries the flag from the replay buffer.
  task automatic test_late_error();
    for (int place = 0; place < FLITS; place++) begin
      string what = $sformatf("late error on beat %0d", place);
      traffic(60, 100);
      run($urandom_range(40, 120));
      mark();
      late_cell(PLANE_END, place);
      expect_counts(what, PLANE_END, place > 0, place > 0, place > 0);
      expect_poisoned(what, PLANE_END, place > 0);
    end
    for (int place = 1; place < FLITS; place++) begin
      string what = $sformatf("late error on beat %0d behind a replay", place);
      int waited = 0;
      traffic(100, 100);
      run($urandom_range(40, 120));
      mark();
      channel[PLANE_END].corrupt_field(FIELD_DATA, `LPPS_LINK_CELL, 0);
      while (replays[PLANE_END] == base_replays[PLANE_END] && waited < PROGRESS_CYCLES) begin
        run(1);
        waited++;
      end
      late_cell(PLANE_END, place);
      expect_counts(what, PLANE_END, 1, 1, 1);
      expect_poisoned(what, PLANE_END, 0);
    end
  endtask

  // A double-bit error stored in beat 0 to 3 of one entry of the plane die's
  // replay buffer, read at every transmission of the cell. Beat 0 flags the
  // header at once. A later beat poisons the first frame only, and the replay
  // carries the flag, so the lane stays up and the cell arrives once with
  // the beat as read.
  task automatic test_stored_error();
    for (int place = 0; place < FLITS; place++) begin
      string what = $sformatf("stored error in beat %0d", place);
      int first = sent[PLANE_END].size();
      int base_uncorr = stored_uncorr[PLANE_END];
      traffic(60, 100);
      run($urandom_range(40, 120));
      mark();
      stored_next[PLANE_END] = place;
      while (stored_next[PLANE_END] >= 0) run(1);
      drain(what);
      run(2 * `LPPS_LINK_TIMER);
      expect_counts(what, PLANE_END, place > 0, place > 0, place > 0);
      expect_poisoned(what, PLANE_END, place > 0);
      if (stored_uncorr[PLANE_END] - base_uncorr != (place > 0 ? 2 : 1)) begin
        fail($sformatf("%s: %0d uncorrectable strobes, expected one per read", what,
                       stored_uncorr[PLANE_END] - base_uncorr));
      end
    end
  endtask

  // A double-bit error stored in the header of one entry of the plane die's
  // replay buffer stays fatal. Every frame of the entry leaves poisoned, so
  // its header never reaches the far end, and the lane goes down at the
  // replay limit and comes up again.
  task automatic test_stored_header();
    int base_limit = limits[PLANE_END];
    int base_fatal = stored_fatal[PLANE_END];
    int waited = 0;
    traffic(100, 100);
    run($urandom_range(40, 120));
    mark();
    downs_allowed = 1;
    stored_next[PLANE_END] = STORED_HEADER;
    while (stored_next[PLANE_END] >= 0) run(1);
    while (limits[PLANE_END] == base_limit && waited < 40 * `LPPS_LINK_TIMER) begin
      run(1);
      waited++;
    end
    $display("cycle %0d: stored header error: %0d replays, %0d fatal strobes, %0d poisoned frames",
             cycle, replays[PLANE_END] - base_replays[PLANE_END],
             stored_fatal[PLANE_END] - base_fatal,
             wire_poisoned[PLANE_END] - base_poisoned[PLANE_END]);
    if (limits[PLANE_END] == base_limit) fail("stored header error: no replay limit");
    if (replays[PLANE_END] - base_replays[PLANE_END] != `LPPS_LINK_REPLAY_LIMIT) begin
      fail($sformatf("stored header error: %0d replays before the limit, expected %0d",
                     replays[PLANE_END] - base_replays[PLANE_END], `LPPS_LINK_REPLAY_LIMIT));
    end
    if (stored_fatal[PLANE_END] - base_fatal != `LPPS_LINK_REPLAY_LIMIT + 1) begin
      fail($sformatf("stored header error: %0d fatal strobes, expected one per transmission",
                     stored_fatal[PLANE_END] - base_fatal));
    end
    run(4);
    if (is_up(PLANE_END)) fail("stored header error: lane still up after the limit");
    run(100);
    wait_up("after the stored header error");
    run(50);
    downs_allowed = 0;
    traffic(100, 80);
    drain("after the stored header error");
  endtask

  task automatic test_fields();
    field_t fields[$] = '{FIELD_DATA, FIELD_HDR, FIELD_SEQ, FIELD_ACK, FIELD_TYPE, FIELD_CRC,
                          FIELD_TAKE, FIELD_EMPTY};
    foreach (fields[index]) begin
      for (int direction = 0; direction < 2; direction++) begin
        begin
          int frame_type = fields[index] inside {FIELD_DATA, FIELD_HDR, FIELD_SEQ} ?
              `LPPS_LINK_CELL : -1;
          traffic(100, 100);
          run($urandom_range(40, 120));
          mark();
          channel[direction].corrupt_field(fields[index], frame_type, 0);
          drain($sformatf("field %s", fields[index].name()));
          run(2 * `LPPS_LINK_TIMER);
          expect_counts($sformatf("field %s from end %0d", fields[index].name(), direction),
                        direction, frame_type == `LPPS_LINK_CELL ? 1 : -1, 1, 1);
          if (replays[direction] - base_replays[direction] > 1) begin
            fail("more than one replay for one error");
          end
        end
      end
    end
  endtask

  task automatic test_lost_nak(int count);
    for (int index = 0; index < count; index++) begin
      int direction = index % 2;
      int waited;
      int lost_cycle;
      traffic(100, 100);
      run($urandom_range(60, 200));
      mark();
      channel[direction].corrupt_field(FIELD_DATA, `LPPS_LINK_CELL, 0);
      channel[1-direction].corrupt_field(FIELD_NAK, -1, 1);
      waited = 0;
      while (channel[1-direction].directed_pending != 0 && waited < 200) begin
        run(1);
        waited++;
      end
      lost_cycle = cycle;
      while (replays[direction] == base_replays[direction] && waited < 400) begin
        run(1);
        waited++;
      end
      // The NAK would have come back within a channel latency and a frame,
      // the timer fires at least 64 - 32 cycles later
      $display("cycle %0d: replay %0d cycles after the NAK was hit", cycle, cycle - lost_cycle);
      if (cycle - lost_cycle < `LPPS_LINK_TIMER / 2) begin
        fail($sformatf("lost NAK: replay %0d cycles after the NAK was hit, too early for the timer",
                       cycle - lost_cycle));
      end
      drain("lost NAK");
      run(2 * `LPPS_LINK_TIMER);
      if (channel[1-direction].directed_pending != 0) fail("lost NAK: no NAK was sent");
      expect_counts("lost NAK", direction, 1, 1, 1);
    end
  endtask

  task automatic test_lost_frame(int count);
    for (int index = 0; index < count; index++) begin
      int direction = index % 2;
      traffic(100, 100);
      run($urandom_range(60, 200));
      mark();
      channel[direction].lose_frame(-1);
      drain("lost frame");
      run(2 * `LPPS_LINK_TIMER);
      expect_counts("lost frame", direction, -1, -1, 0);
      if (replays[direction] - base_replays[direction] > 1) fail("lost frame: more than one replay");
    end
    // The last cell frame lost with nothing behind it: only the timer helps
    for (int direction = 0; direction < 2; direction++) begin
      src_left[direction] = 1;
      load_pct[direction] = 100;
      while (src_left[direction] > 0) run(1);
      mark();
      channel[direction].lose_frame(`LPPS_LINK_CELL);
      drain("last cell frame lost");
      run(2 * `LPPS_LINK_TIMER);
      if (channel[direction].lose_left != 0) fail("last cell frame lost: no cell frame was sent");
      expect_counts("last cell frame lost", direction, 1, 0, 0);
    end
  endtask

  task automatic test_bursts(int count);
    for (int index = 0; index < count; index++) begin
      int direction = $urandom_range(0, 1);
      traffic(150, 90);
      run($urandom_range(40, 200));
      channel[direction].burst_left = $urandom_range(2, 8);
      if ($urandom_range(0, 1)) channel[1-direction].burst_left = $urandom_range(1, 4);
      drain("burst");
    end
  endtask

  task automatic test_random_errors(int cells, int rate_ppm);
    channel[0].rate_ppm = rate_ppm;
    channel[1].rate_ppm = rate_ppm;
    traffic(cells, 90);
    run(4 * cells);
    channel[0].rate_ppm = 0;
    channel[1].rate_ppm = 0;
    drain("random errors");
  endtask

  task automatic test_replay_limit();
    for (int direction = 0; direction < 2; direction++) begin
      int base_limit = limits[direction];
      int waited = 0;
      traffic(200, 100);
      run($urandom_range(60, 200));
      downs_allowed = 1;
      mark();
      channel[direction].corrupt_all = 1;
      while (limits[direction] == base_limit && waited < 40 * `LPPS_LINK_TIMER) begin
        run(1);
        waited++;
      end
      if (limits[direction] == base_limit) begin
        fail($sformatf("replay limit: end %0d never reached it", direction));
      end else begin
        $display("cycle %0d: end %0d reached the replay limit after %0d replays", cycle,
                 direction, replays[direction] - base_replays[direction]);
        if (replays[direction] - base_replays[direction] != `LPPS_LINK_REPLAY_LIMIT) begin
          fail($sformatf("replay limit: %0d replays before the limit, expected %0d",
                         replays[direction] - base_replays[direction], `LPPS_LINK_REPLAY_LIMIT));
        end
      end
      run(4);
      if (is_up(direction)) fail("replay limit: lane still up");
      run(100);
      channel[direction].corrupt_all = 0;
      wait_up("after the replay limit");
      run(50);
      downs_allowed = 0;
      traffic(100, 80);
      drain("after the replay limit");
    end
  endtask

  task automatic test_phy_drop();
    for (int round = 0; round < 8; round++) begin
      traffic(200, 80);
      run($urandom_range(100, 300));
      // A lane that goes down while its receiver releases a cell
      if (round >= 6) wait_release(round % 2);
      downs_allowed = 1;
      if (round < 4 || round >= 6) begin
        phy_drop(round >= 6 ? 1 - round % 2 : round % 2, $urandom_range(1, 60));
      end else begin
        lane_phy[0] = 1'b0;
        lane_phy[1] = 1'b0;
        run($urandom_range(4, 40));
        lane_phy[0] = 1'b1;
        lane_phy[1] = 1'b1;
      end
      wait_up("after the PHY came back");
      run(50);
      downs_allowed = 0;
      traffic(100, 80);
      drain("after the PHY came back");
    end
  endtask

  // Waits for beat 0 of a cell leaving end e, so that a down falls on the
  // beats behind it
  task automatic wait_release(int e);
    int waited = 0;
    while (release_cycle[e] != cycle - 1 && waited < PROGRESS_CYCLES) begin
      run(1);
      waited++;
    end
  endtask

  // One forced down of end e, then traffic through the new session
  task automatic forced_down(int e, int base_downs);
    downs_allowed = 1;
    force_down[e] = 1'b1;
    run(1);
    force_down[e] = 1'b0;
    run(4);
    if (is_up(e)) fail($sformatf("end %0d still up after a forced down", e));
    if (downs[e] != base_downs) fail($sformatf("end %0d strobed m_down for a forced down", e));
    wait_up("after a forced down");
    run(50);
    downs_allowed = 0;
    traffic(100, 80);
    drain("after a forced down");
  endtask

  task automatic test_force_down();
    for (int round = 0; round < 8; round++) begin
      int e = round % 2;
      int base_downs = downs[e];
      traffic(200, 80);
      run($urandom_range(100, 300));
      if (round >= 4) wait_release(e);
      forced_down(e, base_downs);
    end
  endtask

  // A forced down while a released cell is still leaving the alignment
  // FIFO, from its first beat to its last
  task automatic test_force_down_leaving();
    for (int round = 0; round < 8; round++) begin
      int e = round % 2;
      int base_downs = downs[e];
      int waited = 0;
      traffic(200, 80);
      run($urandom_range(20, 60));
      while (!(rx_m_valid[e] && rx_m_sop[e]) && waited < 2000) begin
        run(1);
        waited++;
      end
      if (waited >= 2000) fail($sformatf("end %0d released no cell to cut", e));
      if (round >= 2) run(round / 2);
      forced_down(e, base_downs);
    end
  endtask

  // A forced down while a lone cell leaves the alignment FIFO, with only
  // idle frames behind it on the lane, at beats 1 to 3 and just after the
  // cell. Once the cell is out the receiver must show empty.
  task automatic test_force_down_last_cell();
    for (int round = 0; round < 8; round++) begin
      int e = round % 2;
      int base_downs = downs[e];
      int waited = 0;
      src_left[1-e] = 1;
      load_pct[1-e] = 100;
      while (!(rx_m_valid[e] && rx_m_sop[e]) && waited < 2000) begin
        run(1);
        waited++;
      end
      if (waited >= 2000) fail($sformatf("end %0d released no cell to cut", e));
      run(round / 2);
      forced_down(e, base_downs);
    end
  endtask

  // One end reset in the cycle after the other end's lane came up, while
  // the other end's last inits are still on the lane
  task automatic test_quiet_reset(int e);
    int waited = 0;
    downs_allowed = 1;
    traffic(100, 100);
    run(2);
    rst_n = 2'b11;
    while (!is_up(1 - e) && waited < BRINGUP_CYCLES) begin
      run(1);
      waited++;
    end
    $display("cycle %0d: reset of end %0d as end %0d comes up", cycle, e, 1 - e);
    reset_end(e, 2);
    wait_up("after the reset");
    run(50);
    downs_allowed = 0;
    drain("after the reset");
  endtask

  // Flit 0 of a frame that enters the channel toward end e in cycle c has
  // its flit 3 taken by the receiver of end e in cycle c + frame_transit(e)
  function automatic int frame_transit(int e);
    return channel[1-e].latency + FLITS - 1 + (e == PORT_END ? 1 : 0);
  endfunction

  // One data bit flipped in each of `count` frames toward end e, the first
  // being the frame whose flit 3 is taken in cycle `arrival` to `arrival` + 3
  task automatic hit_frames(int e, int arrival, int count);
    int start = arrival - frame_transit(e);
    if (start < cycle) begin
      fail($sformatf("frames toward end %0d cannot arrive from cycle %0d any more", e, arrival));
      return;
    end
    run(start - cycle);
    repeat (count) channel[1-e].corrupt_field(FIELD_DATA, -1, 0);
  endtask

  // The PHY of the lane from end `lane` down for two cycles in traffic, until
  // end e has gone down and started its quiet time
  task automatic down_for_quiet(int lane, int e);
    int waited = 0;
    traffic(300, 30);
    run($urandom_range(100, 300));
    downs_allowed = 1;
    phy_drop(lane, 2);
    while (lane_state[e] != `LPPS_LANE_DOWN && waited < BRINGUP_CYCLES) begin
      run(1);
      waited++;
    end
    if (lane_state[e] != `LPPS_LANE_DOWN) fail($sformatf("end %0d did not go down", e));
    $display("cycle %0d: end %0d quiet from cycle %0d to %0d", cycle, e, quiet_first[e],
             quiet_last[e]);
  endtask

  task automatic back_up(string what);
    wait_up(what);
    run(50);
    downs_allowed = 0;
    drain(what);
    run(2 * `LPPS_LINK_TIMER);
  endtask

  function automatic void expect_strobes(string what, int e, int base_near, int base_far,
                                         int count);
    $display("cycle %0d: %s: %0d CRC errors at end %0d and %0d at end %0d", cycle, what,
             crc_strobes[e] - base_near, e, crc_strobes[1-e] - base_far, 1 - e);
    if (crc_strobes[e] - base_near != count) begin
      fail($sformatf("%s: end %0d counted %0d CRC errors, expected %0d", what, e,
                     crc_strobes[e] - base_near, count));
    end
    if (crc_strobes[1-e] != base_far) begin
      fail($sformatf("%s: end %0d counted %0d CRC errors, expected 0", what, 1 - e,
                     crc_strobes[1-e] - base_far));
    end
  endfunction

  // `quiet_hits` frames hit late in the quiet time of end e, which count
  // nothing, then `hits` frames in a row from the first to end after the
  // quiet time, on the frame boundary and before the lane is up, which count
  // one CRC error each. End e is the receiver of the lane whose PHY went down
  // in the first two rounds, which learns the frame boundary again from the
  // gap before the far end's first frame after the rise, and the other end in
  // the last two, which goes down on the inits of the first with its PHY up
  // and no gap and knows the boundary from its up lane. In every round the
  // receiver knows the boundary when the hit frames arrive, so it must not
  // leave it: by the lane rules every window after them is a frame on it.
  task automatic test_after_quiet(int quiet_hits, int hits);
    for (int round = 0; round < 4; round++) begin
      int lane = round % 2;
      int e = round < 2 ? 1 - lane : lane;
      int base_near = crc_strobes[e];
      int base_far = crc_strobes[1-e];
      int base_windows = down_bad_windows[e];
      int base_frames = down_bad_frames[e];
      string what = $sformatf("%0d frames hit in the quiet time of end %0d and %0d after it",
                              quiet_hits, e, hits);
      down_for_quiet(lane, e);
      if (quiet_hits > 0) hit_frames(e, quiet_first[e] + 42, quiet_hits);
      hit_frames(e, quiet_last[e] + 1, hits);
      back_up(what);
      if (channel[1-e].directed_pending != 0) fail($sformatf("%s: not every frame was hit", what));
      $display("cycle %0d: %s: %0d windows off the boundary after the quiet time", cycle, what,
               down_bad_windows[e] - base_windows);
      if (down_bad_windows[e] != base_windows) begin
        fail($sformatf("%s: %0d windows off the boundary, which the receiver knew", what,
                       down_bad_windows[e] - base_windows));
      end
      if (down_bad_frames[e] - base_frames != hits) begin
        fail($sformatf("%s: %0d bad frames on a lane not up after the quiet time, expected %0d",
                       what, down_bad_frames[e] - base_frames, hits));
      end
      expect_strobes(what, e, base_near, base_far, hits);
    end
  endtask

  task automatic test_seen();
    // Init frames hit during bring-up
    channel[0].corrupt_field(FIELD_SEEN, `LPPS_LINK_INIT, 0);
    channel[1].corrupt_field(FIELD_SEEN, `LPPS_LINK_INIT, 0);
    channel[0].corrupt_field(FIELD_SEEN, `LPPS_LINK_INIT, 0);
    bring_up(0);
    if (channel[0].directed_pending != 0 || channel[1].directed_pending != 0) begin
      fail("seen: not every init frame was hit");
    end
    traffic(200, 90);
    drain("after init frames hit");
  endtask

  // Closing counts and checks
  task automatic report();
    for (int e = 0; e < 2; e++) begin
      $display("end %0d: %0d cells sent, %0d delivered to the far end, %0d frames sent (%0d cell, %0d init, %0d NAK, %0d rewinds), channel %0d corrupted and %0d lost",
               e, sent[e].size(), delivered[1-e], wire_frames[e], wire_cells[e], wire_inits[e],
               wire_naks[e], wire_rewinds[e], channel[e].corrupted, channel[e].lost);
      $display("end %0d: %0d good and %0d bad frames received, %0d CRC errors, %0d live strobes, %0d replays, %0d NAKs sent, %0d limits, %0d downs, %0d ups",
               e, good_frames[e], bad_frames[e], crc_errors[e], lives[e], replays[e],
               naks_sent[e], limits[e], downs[e], ups[e]);
      if (crc_errors[e] > bad_frames[e]) begin
        fail($sformatf("end %0d counted %0d CRC errors for %0d bad frames", e, crc_errors[e],
                       bad_frames[e]));
      end
      if (steady && limits[0] + limits[1] == 0) begin
        // One replay at most per hit frame of its own lane or lost NAK
        int limit = channel[e].corrupted + channel[e].lost + channel[1-e].naks_hit +
            wire_poisoned[e];
        if (replays[e] > limit) begin
          fail($sformatf("end %0d replayed %0d times for %0d errors", e, replays[e], limit));
        end
        if (crc_errors[e] != bad_frames[e]) begin
          fail($sformatf("end %0d counted %0d CRC errors for %0d bad frames", e, crc_errors[e],
                         bad_frames[e]));
        end
        if (naks_sent[e] != wire_naks[e]) begin
          fail($sformatf("end %0d strobed %0d NAKs and sent %0d", e, naks_sent[e],
                         wire_naks[e]));
        end
        if (ups[e] != 1) fail($sformatf("end %0d came up %0d times", e, ups[e]));
      end
      if (outstanding(e) != 0) fail($sformatf("end %0d: %0d cells never delivered", e,
                                               outstanding(e)));
    end
  endtask

  initial begin
    int lat[2];
    int cells;
    int rate_ppm;
    int stagger;
    int hits;

    if (!crc_self_test()) begin
      $display("TEST FAILED: CRC-32C of \"123456789\" is %h, expected e3069283",
               crc32c_string("123456789"));
      $fatal(1, "CRC self-test");
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "traffic";
    trace = $test$plusargs("TRACE");
    phy_reset = $test$plusargs("PHY_RESET");
    if (!$value$plusargs("LAT0=%d", lat[0])) lat[0] = $urandom_range(1, `LPPS_LINK_LAT_MAX);
    if (!$value$plusargs("LAT1=%d", lat[1])) lat[1] = $urandom_range(1, `LPPS_LINK_LAT_MAX);
    if (!$value$plusargs("CELLS=%d", cells)) cells = 500;
    if (!$value$plusargs("FER=%d", rate_ppm)) rate_ppm = 10000;
    if (!$value$plusargs("STAGGER=%d", stagger)) stagger = 0;
    if (!$value$plusargs("HITS=%d", hits)) hits = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 200000;
    $display("lpps_link_tb: test %s, latency %0d from the port die and %0d from the plane die, clock offset %.2f ns",
             test_name, lat[0], lat[1], clock_offset);

    for (int e = 0; e < 2; e++) begin
      channel[e] = new(lat[e]);
      tx_collect[e] = new();
      rx_collect[e] = new();
      rx_count[e] = new();
      last_delivered[e] = -1;
      last_replay_cycle[e] = -1000;
      last_phy_down[e] = -1000;
      cell_arrival[e] = -1000;
      highest_index[e] = -1;
      lane_phy[e] = 1'b1;
      phy_delay[e] = $urandom_range(1, 4);
      tx_phy_up[e] = 1'b1;
      rx_phy_up[e] = 1'b1;
      hold[e] = 1'b0;
      plane_seen[e] = 1'b0;
      force_down[e] = 1'b0;
      state_last[e] = `LPPS_LANE_DOWN;
      state_history[e][cycle%HISTORY] = `LPPS_LANE_DOWN;
      empty_last[e] = 1'b1;
      frame_phase[e] = e == PORT_END ? FRAME_PHASE_PORT : FRAME_PHASE_PLANE;
      send_phase[e] = (frame_phase[e] + 3) % 4;
      release_phase[e] = e == PORT_END ? RELEASE_PHASE_PORT : RELEASE_PHASE_PLANE;
      drive_source(e);
    end
    rx_phy_valid = '{1'b0, 1'b0};
    rx_phy_data = '{'0, '0};
    rx_phy_side = '{'0, '0};
    rx_phy_head = '{1'b0, 1'b0};
    rst_n = 2'b00;
    steady = 1;
    started = 1;

    case (test_name)
      "traffic": test_traffic(cells);
      "bringup": test_bringup(stagger, cells);
      "reset_alone": begin
        bring_up(stagger);
        test_reset_alone(cells);
        steady = 0;
      end
      "single": begin
        bring_up(stagger);
        test_single(6);
      end
      "late_error": begin
        bring_up(stagger);
        test_late_error();
      end
      "stored_error": begin
        bring_up(stagger);
        test_stored_error();
      end
      "stored_header": begin
        bring_up(stagger);
        test_stored_header();
        steady = 0;
      end
      "fields": begin
        bring_up(stagger);
        test_fields();
      end
      "lost_nak": begin
        bring_up(stagger);
        test_lost_nak(4);
      end
      "lost_frame": begin
        bring_up(stagger);
        test_lost_frame(6);
      end
      "bursts": begin
        bring_up(stagger);
        test_bursts(12);
      end
      "errors": begin
        bring_up(stagger);
        test_random_errors(cells, rate_ppm);
      end
      "seen": test_seen();
      "quiet_slip": begin
        bring_up(stagger);
        test_after_quiet(4, 1);
        steady = 0;
      end
      "error_after_quiet": begin
        bring_up(stagger);
        test_after_quiet(0, hits);
        steady = 0;
      end
      "quiet_reset": begin
        test_quiet_reset(stagger >= 0 ? PORT_END : PLANE_END);
        steady = 0;
      end
      "replay_limit": begin
        bring_up(stagger);
        test_replay_limit();
        steady = 0;
      end
      "phy_drop": begin
        bring_up(stagger);
        test_phy_drop();
        steady = 0;
      end
      "force_down": begin
        bring_up(stagger);
        test_force_down();
        steady = 0;
      end
      "force_down_leaving": begin
        bring_up(stagger);
        test_force_down_leaving();
        steady = 0;
      end
      "force_down_last_cell": begin
        bring_up(stagger);
        test_force_down_last_cell();
        steady = 0;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    report();
    if (errors == 0 && delivered[0] > 0 && delivered[1] > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
