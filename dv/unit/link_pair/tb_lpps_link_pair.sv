// Two lane pairs joined by a channel model: bring-up, traffic and bit errors
`include "lpps_defs.vh"

package link_pair_pkg;

  function automatic logic [`LPPS_BEAT_W-1:0] cell_beat(int die, int index, int beat);
    logic [`LPPS_BEAT_W-1:0] word;
    for (int part = 0; part < `LPPS_BEAT_W / 32; part++) begin
      word[32*part+:32] = 32'(die * 32'h9E3779B9) ^ 32'(index * 32'h85EBCA6B) ^ 32'(beat * 32'hC2B2AE35) ^
          32'(part * 32'h27D4EB2F);
    end
    return word;
  endfunction

  function automatic logic [`LPPS_HDR_W-1:0] cell_header(int die, int index);
    logic [`LPPS_HDR_W-1:0] hdr;
    hdr = '0;
    hdr[`LPPS_HDR_SEQ] = 12'(index);
    hdr[`LPPS_HDR_SRC] = 4'(die);
    hdr[`LPPS_HDR_LEN] = 8'(index >> 12);
    return hdr;
  endfunction

  // Cycle in which beat 0 of each cell reached its transmitter, per die
  longint sent_cycle[2][int];

endpackage

module lpps_link_channel #(
    parameter int MAX_LAT = 16
) (
    input     logic                         clk,
    input     int                           latency,
    input var real                          flip_rate,
    input     logic                         s_valid,
    input     logic [     `LPPS_BEAT_W-1:0] s_data,
    input     logic [`LPPS_LINK_SIDE_W-1:0] s_side,
    output    logic                         m_valid,
    output    logic [     `LPPS_BEAT_W-1:0] m_data,
    output    logic [`LPPS_LINK_SIDE_W-1:0] m_side,
    output    int                           flips
);

  localparam int FLIT_W = `LPPS_BEAT_W + `LPPS_LINK_SIDE_W;

  logic              line_valid[MAX_LAT];
  logic [FLIT_W-1:0] line_flit [MAX_LAT];

  initial begin
    flips = 0;
    for (int stage = 0; stage < MAX_LAT; stage++) line_valid[stage] = 1'b0;
  end

  always @(posedge clk) begin
    logic [FLIT_W-1:0] flit;
    flit = {s_side, s_data};
    if (s_valid && flip_rate > 0.0 && ($urandom_range(
            1_000_000
        ) < int'(flip_rate * 1_000_000.0))) begin
      flit[$urandom_range(FLIT_W-1)] ^= 1'b1;
      flips <= flips + 1;
    end
    line_valid[0] <= s_valid;
    line_flit[0]  <= flit;
    for (int stage = 1; stage < MAX_LAT; stage++) begin
      line_valid[stage] <= line_valid[stage-1];
      line_flit[stage]  <= line_flit[stage-1];
    end
  end

  assign m_valid = line_valid[latency-1];
  assign {m_side, m_data} = line_flit[latency-1];

endmodule

module lpps_link_end #(
    parameter int FRAME_PHASE   = 0,
    parameter int RELEASE_PHASE = 0,
    parameter int CARRY_LIVE    = 0,
    parameter int DIE           = 0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic   [     `LPPS_PHASE_W-1:0] slot_phase,
    input  logic                            phy_up,
    input  logic                            send_enable,
    output logic                            tx_valid,
    output logic   [      `LPPS_BEAT_W-1:0] tx_data,
    output logic   [ `LPPS_LINK_SIDE_W-1:0] tx_side,
    input  logic                            rx_valid,
    input  logic   [      `LPPS_BEAT_W-1:0] rx_data,
    input  logic   [ `LPPS_LINK_SIDE_W-1:0] rx_side,
    output logic                            m_valid,
    output logic                            m_sop,
    output logic   [      `LPPS_BEAT_W-1:0] m_data,
    output logic   [       `LPPS_HDR_W-1:0] m_hdr,
    output logic   [`LPPS_LANE_STATE_W-1:0] lane_state,
    output logic                            room,
    output logic                            acked,
    output int                              sent_cells,
    output int                              replays,
    output int                              crc_errors,
    output int                              downs,
    input  int                              cells_to_send,
    input  int                              cell_gap,
    input  longint                          cycle
);

  logic                         s_valid;
  logic                         s_sop;
  logic [     `LPPS_BEAT_W-1:0] s_data;
  logic [      `LPPS_HDR_W-1:0] s_hdr;
  logic [ `LPPS_LINK_SEQ_W-1:0] rx_expect;
  logic                         rx_nak;
  logic                         far_valid;
  logic [ `LPPS_LINK_SEQ_W-1:0] far_ack;
  logic                         far_nak;
  logic                         limit;
  logic                         replay;
  logic                         nak_sent;
  logic                         ecc_corr;
  logic                         ecc_uncorr;
  logic                         ecc_fatal;
  logic                         live_valid;
  logic [`LPPS_LINK_TAKE_W-1:0] live_take;
  logic                         live_empty;
  logic                         down;
  logic                         crc_err;
  logic                         empty;
  logic                         plane_seen;

  // One lane pair per die, so the plane is seen when this pair is
  assign plane_seen = (lane_state != `LPPS_LANE_DOWN);

  lpps_link_tx #(
      .FRAME_PHASE(FRAME_PHASE),
      .CARRY_LIVE (CARRY_LIVE)
  ) u_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_valid),
      .s_sop       (s_sop),
      .s_data      (s_data),
      .s_hdr       (s_hdr),
      .s_beat_err  (1'b0),
      .m_room      (room),
      .s_live_take ('0),
      .s_live_empty(1'b0),
      .s_lane_state(lane_state),
      .s_hold      (1'b0),
      .s_plane_seen(plane_seen),
      .s_rx_expect (rx_expect),
      .s_rx_nak    (rx_nak),
      .s_far_valid (far_valid),
      .s_far_ack   (far_ack),
      .s_far_nak   (far_nak),
      .m_acked     (acked),
      .m_limit     (limit),
      .m_replay    (replay),
      .m_nak_sent  (nak_sent),
      .m_ecc_corr  (ecc_corr),
      .m_ecc_uncorr(ecc_uncorr),
      .m_ecc_fatal (ecc_fatal),
      .s_phy_up    (phy_up),
      .m_phy_valid (tx_valid),
      .m_phy_data  (tx_data),
      .m_phy_side  (tx_side)
  );

  lpps_link_rx #(
      .RELEASE_PHASE(RELEASE_PHASE),
      .CARRY_LIVE   (CARRY_LIVE)
  ) u_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_phase  (slot_phase),
      .s_phy_up    (phy_up),
      .s_phy_valid (rx_valid),
      .s_phy_data  (rx_data),
      .s_phy_side  (rx_side),
      .m_valid     (m_valid),
      .m_sop       (m_sop),
      .m_data      (m_data),
      .m_hdr       (m_hdr),
      .m_live_valid(live_valid),
      .m_live_take (live_take),
      .m_live_empty(live_empty),
      .m_lane_state(lane_state),
      .m_rx_expect (rx_expect),
      .m_rx_nak    (rx_nak),
      .m_far_valid (far_valid),
      .m_far_ack   (far_ack),
      .m_far_nak   (far_nak),
      .s_tx_limit  (limit),
      .s_force_down(1'b0),
      .s_hold      (1'b0),
      .s_plane_seen(plane_seen),
      .m_down      (down),
      .m_crc_err   (crc_err),
      .m_empty     (empty)
  );

  // Counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replays    <= 0;
      crc_errors <= 0;
      downs      <= 0;
    end else begin
      replays    <= replays + int'(replay);
      crc_errors <= crc_errors + int'(crc_err);
      downs      <= downs + int'(down);
    end
  end

  // One cell per slot at most, started only while the lane has room
  initial begin
    s_valid    = 1'b0;
    s_sop      = 1'b0;
    s_data     = '0;
    s_hdr      = '0;
    sent_cells = 0;
    forever begin
      @(negedge clk);
      s_valid = 1'b0;
      s_sop   = 1'b0;
      // Spaced cells start where the die's plane port would, one cycle before a frame
      if (cell_gap > 0) begin
        while (slot_phase != `LPPS_PHASE_W'(FRAME_PHASE - 1)) @(negedge clk);
      end
      if (rst_n && send_enable && room && sent_cells < cells_to_send && $urandom_range(
              3
          ) != 0) begin
        link_pair_pkg::sent_cycle[DIE][sent_cells] = cycle;
        for (int beat_index = 0; beat_index < `LPPS_BEATS_PER_CELL; beat_index++) begin
          s_valid = 1'b1;
          s_sop   = (beat_index == 0);
          s_data  = link_pair_pkg::cell_beat(DIE, sent_cells, beat_index);
          s_hdr   = link_pair_pkg::cell_header(DIE, sent_cells);
          if (beat_index != `LPPS_BEATS_PER_CELL - 1) @(negedge clk);
        end
        sent_cells++;
        repeat (cell_gap) @(negedge clk);
      end
    end
  end

endmodule

module tb_lpps_link_pair;

  localparam int MAX_CYCLES = 400000;

  logic clk;
  logic rst_n_a;
  logic rst_n_b;
  logic [`LPPS_PHASE_W-1:0] phase_a;
  logic [`LPPS_PHASE_W-1:0] phase_b;
  logic phy_up;
  logic send_enable;
  int latency_ab;
  int latency_ba;
  real flip_rate;
  int cells;
  int cycles;
  int reset_skew;
  int reset_len;
  int cell_gap;
  longint cycle;
  int latency_min[2];
  int latency_max[2];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic note_latency(input int die, input int index);
    int latency;
    latency = int'(cycle - link_pair_pkg::sent_cycle[die][index]);
    if (latency < latency_min[die]) latency_min[die] = latency;
    if (latency > latency_max[die]) latency_max[die] = latency;
  endtask

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Slot phases of the two dies, each counted from its own reset
  always_ff @(posedge clk) begin
    phase_a <= rst_n_a ? phase_a + 1'b1 : '0;
    phase_b <= rst_n_b ? phase_b + 1'b1 : '0;
  end

  logic ab_valid_tx, ab_valid_rx, ba_valid_tx, ba_valid_rx;
  logic [`LPPS_BEAT_W-1:0] ab_data_tx, ab_data_rx, ba_data_tx, ba_data_rx;
  logic [`LPPS_LINK_SIDE_W-1:0] ab_side_tx, ab_side_rx, ba_side_tx, ba_side_rx;
  int flips_ab, flips_ba;

  lpps_link_channel u_ab (
      .clk      (clk),
      .latency  (latency_ab),
      .flip_rate(flip_rate),
      .s_valid  (ab_valid_tx),
      .s_data   (ab_data_tx),
      .s_side   (ab_side_tx),
      .m_valid  (ab_valid_rx),
      .m_data   (ab_data_rx),
      .m_side   (ab_side_rx),
      .flips    (flips_ab)
  );

  lpps_link_channel u_ba (
      .clk      (clk),
      .latency  (latency_ba),
      .flip_rate(flip_rate),
      .s_valid  (ba_valid_tx),
      .s_data   (ba_data_tx),
      .s_side   (ba_side_tx),
      .m_valid  (ba_valid_rx),
      .m_data   (ba_data_rx),
      .m_side   (ba_side_rx),
      .flips    (flips_ba)
  );

  logic valid_a, valid_b, sop_a, sop_b;
  logic [`LPPS_BEAT_W-1:0] data_a, data_b;
  logic [`LPPS_HDR_W-1:0] hdr_a, hdr_b;
  logic [`LPPS_LANE_STATE_W-1:0] state_a, state_b;
  logic room_a, room_b, acked_a, acked_b;
  int sent_a, sent_b, replays_a, replays_b, crc_a, crc_b, downs_a, downs_b;

  lpps_link_end #(
      .FRAME_PHASE  (0),
      .RELEASE_PHASE(1),
      .CARRY_LIVE   (0),
      .DIE          (0)
  ) u_a (
      .clk          (clk),
      .rst_n        (rst_n_a),
      .slot_phase   (phase_a),
      .phy_up       (phy_up),
      .send_enable  (send_enable),
      .tx_valid     (ab_valid_tx),
      .tx_data      (ab_data_tx),
      .tx_side      (ab_side_tx),
      .rx_valid     (ba_valid_rx),
      .rx_data      (ba_data_rx),
      .rx_side      (ba_side_rx),
      .m_valid      (valid_a),
      .m_sop        (sop_a),
      .m_data       (data_a),
      .m_hdr        (hdr_a),
      .lane_state   (state_a),
      .room         (room_a),
      .acked        (acked_a),
      .sent_cells   (sent_a),
      .replays      (replays_a),
      .crc_errors   (crc_a),
      .downs        (downs_a),
      .cells_to_send(cells),
      .cell_gap     (cell_gap),
      .cycle        (cycle)
  );

  lpps_link_end #(
      .FRAME_PHASE  (2),
      .RELEASE_PHASE(3),
      .CARRY_LIVE   (1),
      .DIE          (1)
  ) u_b (
      .clk          (clk),
      .rst_n        (rst_n_b),
      .slot_phase   (phase_b),
      .phy_up       (phy_up),
      .send_enable  (send_enable),
      .tx_valid     (ba_valid_tx),
      .tx_data      (ba_data_tx),
      .tx_side      (ba_side_tx),
      .rx_valid     (ab_valid_rx),
      .rx_data      (ab_data_rx),
      .rx_side      (ab_side_rx),
      .m_valid      (valid_b),
      .m_sop        (sop_b),
      .m_data       (data_b),
      .m_hdr        (hdr_b),
      .lane_state   (state_b),
      .room         (room_b),
      .acked        (acked_b),
      .sent_cells   (sent_b),
      .replays      (replays_b),
      .crc_errors   (crc_b),
      .downs        (downs_b),
      .cells_to_send(cells),
      .cell_gap     (cell_gap),
      .cycle        (cycle)
  );

  // Double-bit error on one read of beat 2 from die A's replay buffer
  int flagged_cells;
  int uncorrectable_a;
  logic [136:0] held_code;

  always @(posedge clk) begin
    if (u_a.u_tx.m_ecc_uncorr) uncorrectable_a <= uncorrectable_a + 1;
  end

  task automatic flip_beat_read();
    repeat (600) @(posedge clk);
    @(negedge clk);
    while (!(u_a.u_tx.u_store.read_en && u_a.u_tx.u_store.rd_beat == 2)) @(negedge clk);
    @(posedge clk);
    #1;
    held_code = u_a.u_tx.u_store.read_beat_code;
    force u_a.u_tx.u_store.read_beat_code = held_code ^ 137'h30;
    @(posedge clk);
    #1 release u_a.u_tx.u_store.read_beat_code;
  endtask

  // Delivered cells against the sender's sequence
  int errors;
  int got_a, got_b, beat_a, beat_b;

  task automatic check_beat(input string where, input int die, input int index, inout int beat,
                            input logic sop, input logic [`LPPS_BEAT_W-1:0] data,
                            input logic [`LPPS_HDR_W-1:0] hdr, input logic [1:0] phase,
                            input int release_phase);
    if (sop !== (beat == 0)) begin
      errors++;
      $error("%s: sop %b at beat %0d of cell %0d", where, sop, beat, index);
    end
    if (sop && phase != 2'(release_phase)) begin
      errors++;
      $error("%s: beat 0 at phase %0d, expected %0d", where, phase, release_phase);
    end
    if (sop && hdr === (link_pair_pkg::cell_header(
            die, index
        ) | (`LPPS_HDR_W'(1) << `LPPS_HDR_ERR))) begin
      flagged_cells++;
    end else if (sop && hdr !== link_pair_pkg::cell_header(die, index)) begin
      errors++;
      $error("%s: cell %0d header %h, expected %h", where, index, hdr, link_pair_pkg::cell_header(
             die, index));
    end
    if (data !== link_pair_pkg::cell_beat(die, index, beat)) begin
      errors++;
      if (errors < 20)
        $error(
            "%s: cell %0d beat %0d data %h, expected %h",
            where,
            index,
            beat,
            data,
            link_pair_pkg::cell_beat(
                die, index, beat
            )
        );
    end
    beat = (beat + 1) % 4;
  endtask

  always @(posedge clk) begin
    if (valid_a && sop_a) note_latency(1, got_a);
    if (valid_b && sop_b) note_latency(0, got_b);
    if (valid_a) begin
      check_beat("die A", 1, got_a, beat_a, sop_a, data_a, hdr_a, phase_a, 1);
      if (beat_a == 0) got_a <= got_a + 1;
    end
    if (valid_b) begin
      check_beat("die B", 0, got_b, beat_b, sop_b, data_b, hdr_b, phase_b, 3);
      if (beat_b == 0) got_b <= got_b + 1;
    end
  end

  initial begin
    string test;
    bit reset_done;
    reset_done = 1'b0;
    flagged_cells = 0;
    uncorrectable_a = 0;
    cycle = 0;
    errors = 0;
    got_a = 0;
    got_b = 0;
    beat_a = 0;
    beat_b = 0;
    rst_n_a = 1'b0;
    rst_n_b = 1'b0;
    phy_up = 1'b0;
    send_enable = 1'b0;
    if (!$value$plusargs("LAT_AB=%d", latency_ab)) latency_ab = `LPPS_LINK_LAT_MAX;
    if (!$value$plusargs("LAT_BA=%d", latency_ba)) latency_ba = 3;
    if (!$value$plusargs("CELLS=%d", cells)) cells = 2000;
    if (!$value$plusargs("FLIP=%f", flip_rate)) flip_rate = 0.0;
    if (!$value$plusargs("TEST=%s", test)) test = "traffic";
    if (!$value$plusargs("RESET_SKEW=%d", reset_skew)) reset_skew = 1;
    if (!$value$plusargs("GAP=%d", cell_gap)) cell_gap = 0;
    if (!$value$plusargs("RESET_LEN=%d", reset_len)) reset_len = 10;
    latency_min = '{1000000, 1000000};
    latency_max = '{0, 0};

    repeat (5) @(posedge clk);
    rst_n_a <= 1'b1;
    repeat (reset_skew) @(posedge clk);
    rst_n_b <= 1'b1;
    repeat (3) @(posedge clk);
    phy_up <= 1'b1;

    // Bring-up
    cycles = 0;
    while (!(state_a == `LPPS_LANE_UP && state_b == `LPPS_LANE_UP) && cycles < 500) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= 500) begin
      errors++;
      $error("lanes not up after 500 cycles: A %0d, B %0d", state_a, state_b);
    end else begin
      $display("lanes up %0d cycles after the PHY", cycles);
    end

    if (test == "ecc")
      fork
        flip_beat_read();
      join_none

    // Traffic both ways; a reset test stops halfway, resets one die alone
    // with nothing in flight and checks that the lanes come back
    send_enable <= 1'b1;
    cycles = 0;
    while ((got_a < cells || got_b < cells) && cycles < MAX_CYCLES - 1000) begin
      @(posedge clk);
      cycles++;
      if (state_a != `LPPS_LANE_UP || state_b != `LPPS_LANE_UP) begin
        errors++;
        $error("lane went down in traffic: A %0d, B %0d", state_a, state_b);
        break;
      end
      if ((test == "reset_a" || test == "reset_b") && got_a >= cells / 2 && got_b >= cells / 2 &&
          !reset_done) begin
        reset_done = 1'b1;
        send_enable <= 1'b0;
        while (!(acked_a && acked_b && got_b == sent_a && got_a == sent_b)) @(posedge clk);
        repeat (20) @(posedge clk);
        if (test == "reset_a") rst_n_a <= 1'b0;
        else rst_n_b <= 1'b0;
        repeat (reset_len) @(posedge clk);
        rst_n_a <= 1'b1;
        rst_n_b <= 1'b1;
        cycles = 0;
        while (!(state_a == `LPPS_LANE_UP && state_b == `LPPS_LANE_UP) && cycles < 500) begin
          @(posedge clk);
          cycles++;
        end
        $display("lanes up again %0d cycles after the reset, %0d and %0d down strobes", cycles,
                 downs_a, downs_b);
        if (cycles >= 500 || downs_a + downs_b != 1) begin
          errors++;
          $error("after the reset: A %0d, B %0d, %0d and %0d downs", state_a, state_b, downs_a,
                 downs_b);
        end
        repeat (200) @(posedge clk);
        if (state_a != `LPPS_LANE_UP || state_b != `LPPS_LANE_UP || downs_a + downs_b != 1) begin
          errors++;
          $error("lanes did not stay up after the reset");
        end
        send_enable <= 1'b1;
      end
    end
    repeat (100) @(posedge clk);
    $display(
        "cells %0d and %0d delivered of %0d in %0d cycles, flips %0d and %0d, CRC errors %0d and %0d, replays %0d and %0d",
        got_b, got_a, cells, cycles, flips_ab, flips_ba, crc_b, crc_a, replays_a, replays_b);
    if (got_a != cells || got_b != cells) begin
      errors++;
      $error("delivered %0d and %0d, expected %0d", got_b, got_a, cells);
    end
    if (!acked_a || !acked_b) begin
      errors++;
      $error("transmitters not fully acknowledged at the end");
    end
    if (flip_rate > 0.0 && (crc_a + crc_b == 0 || replays_a + replays_b == 0)) begin
      errors++;
      $error("bit errors gave no CRC error or no replay");
    end
    if (flip_rate == 0.0 && test != "ecc" && (replays_a + replays_b != 0)) begin
      errors++;
      $error("replays without bit errors");
    end
    // One double-bit error in beat 2 of a read: that frame is discarded by its
    // CRC, replayed, and its cell delivered once with the error flag
    if (test == "ecc") begin
      $display(
          "ECC test: %0d uncorrectable strobes, %0d CRC errors, %0d replays, %0d flagged cells",
          uncorrectable_a, crc_b, replays_a, flagged_cells);
      if (uncorrectable_a != 1 || crc_b != 1 || replays_a != 1 || flagged_cells != 1) begin
        errors++;
        $error("double-bit error in a stored beat not handled as expected");
      end
    end else if (flagged_cells != 0) begin
      errors++;
      $error("%0d cells with the error flag", flagged_cells);
    end
    $display("beat 0 to beat 0 across A to B: %0d to %0d cycles at a channel latency of %0d",
             latency_min[0], latency_max[0], latency_ab);
    $display("beat 0 to beat 0 across B to A: %0d to %0d cycles at a channel latency of %0d",
             latency_min[1], latency_max[1], latency_ba);
    // Unloaded cells must meet the hop budget of the link: L + 7 to L + 10
    if (cell_gap > 0 && (latency_max[0] > latency_ab + 10 || latency_max[1] > latency_ba + 10)) begin
      errors++;
      $error("unloaded latency above the channel latency + 10");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
    $fatal(1, "watchdog");
  end

endmodule
