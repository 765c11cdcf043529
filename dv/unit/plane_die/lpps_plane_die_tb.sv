// Plane die against a port-side model: link endpoints, a delay line per lane,
// a cell source with take-count credits and an in-order sink
`include "lpps_defs.vh"

module lpps_plane_die_tb;

  localparam int NP = `LPPS_NUM_PORTS;
  localparam int PLANE_INDEX = 1;
  localparam int XP_CELLS = `LPPS_XP_CELLS_DIE;
  localparam int MAX_LAT = `LPPS_LINK_LAT_MAX;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int FLIT_W = `LPPS_BEAT_W + `LPPS_LINK_SIDE_W;

  // Crosspoint words of the deep plane: beat and check bits, then the header
  // and its check bits
  localparam int ECC_SOURCE = 1;
  localparam int ECC_TARGET = 2;
  localparam int WORD_DATA_W = `LPPS_BEAT_W + 9;
  localparam int WORD_W = WORD_DATA_W + `LPPS_HDR_W + 7;

  // Port-side phases of plane p, as the link endpoints' phase table gives them
  localparam logic [`LPPS_PHASE_W-1:0] PORT_FRAME = `LPPS_PHASE_W'(PLANE_INDEX % 4);
  localparam logic [`LPPS_PHASE_W-1:0] PORT_RELEASE = `LPPS_PHASE_W'((PLANE_INDEX + 1) % 4);
  localparam logic [`LPPS_PHASE_W-1:0] DECIDE_PHASE = `LPPS_PHASE_W'(PLANE_INDEX % 4);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic port_rst_n = 1'b0;

  always #5 clk = !clk;

  // Plane die
  logic                            psel = 1'b0;
  logic                            penable = 1'b0;
  logic                            pwrite = 1'b0;
  logic [                    11:0] paddr = '0;
  logic [                    31:0] pwdata = '0;
  logic [                    31:0] prdata;
  logic                            pready;
  logic                            pslverr;
  logic                            irq;
  logic [                  NP-1:0] phy_up;
  logic [                  NP-1:0] up_valid;
  logic [     NP*`LPPS_BEAT_W-1:0] up_data;
  logic [NP*`LPPS_LINK_SIDE_W-1:0] up_side;
  logic [                  NP-1:0] down_valid;
  logic [     NP*`LPPS_BEAT_W-1:0] down_data;
  logic [NP*`LPPS_LINK_SIDE_W-1:0] down_side;

  // Port side of the lanes, before and after the channel
  logic [                  NP-1:0] port_tx_valid;
  logic [     NP*`LPPS_BEAT_W-1:0] port_tx_data;
  logic [NP*`LPPS_LINK_SIDE_W-1:0] port_tx_side;
  logic [                  NP-1:0] die_tx_valid;
  logic [     NP*`LPPS_BEAT_W-1:0] die_tx_data;
  logic [NP*`LPPS_LINK_SIDE_W-1:0] die_tx_side;

  lpps_plane_die #(
      .NUM_PORTS  (NP),
      .PLANE_INDEX(PLANE_INDEX)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (psel),
      .s_apb_penable(penable),
      .s_apb_pwrite (pwrite),
      .s_apb_paddr  (paddr),
      .s_apb_pwdata (pwdata),
      .s_apb_pstrb  (4'hF),
      .s_apb_pprot  (3'b000),
      .s_apb_prdata (prdata),
      .s_apb_pready (pready),
      .s_apb_pslverr(pslverr),
      .irq          (irq),
      .s_rx_phy_up  (phy_up),
      .s_rx_valid   (up_valid),
      .s_rx_data    (up_data),
      .s_rx_side    (up_side),
      .s_tx_phy_up  (phy_up),
      .m_tx_valid   (die_tx_valid),
      .m_tx_data    (die_tx_data),
      .m_tx_side    (die_tx_side)
  );

  // Channel: a fixed delay per lane and direction
  int latency_up[NP];
  int latency_down[NP];
  logic [FLIT_W:0] line_up[NP][MAX_LAT];
  logic [FLIT_W:0] line_down[NP][MAX_LAT];

  always @(posedge clk) begin
    for (int lane = 0; lane < NP; lane++) begin
      for (int stage = MAX_LAT - 1; stage > 0; stage--) begin
        line_up[lane][stage]   <= line_up[lane][stage-1];
        line_down[lane][stage] <= line_down[lane][stage-1];
      end
      line_up[lane][0] <= {
        port_tx_valid[lane],
        port_tx_side[lane*`LPPS_LINK_SIDE_W+:`LPPS_LINK_SIDE_W],
        port_tx_data[lane*`LPPS_BEAT_W+:`LPPS_BEAT_W]
      };
      line_down[lane][0] <= {
        die_tx_valid[lane],
        die_tx_side[lane*`LPPS_LINK_SIDE_W+:`LPPS_LINK_SIDE_W],
        die_tx_data[lane*`LPPS_BEAT_W+:`LPPS_BEAT_W]
      };
    end
  end

  always_comb begin
    for (int lane = 0; lane < NP; lane++) begin
      logic [FLIT_W:0] flit_up;
      logic [FLIT_W:0] flit_down;
      flit_up = line_up[lane][latency_up[lane]-1];
      flit_down = line_down[lane][latency_down[lane]-1];
      up_valid[lane] = flit_up[FLIT_W] === 1'b1;
      up_data[lane*`LPPS_BEAT_W+:`LPPS_BEAT_W] = flit_up[`LPPS_BEAT_W-1:0];
      up_side[lane*`LPPS_LINK_SIDE_W+:`LPPS_LINK_SIDE_W] = flit_up[FLIT_W-1:`LPPS_BEAT_W];
      down_valid[lane] = flit_down[FLIT_W] === 1'b1;
      down_data[lane*`LPPS_BEAT_W+:`LPPS_BEAT_W] = flit_down[`LPPS_BEAT_W-1:0];
      down_side[lane*`LPPS_LINK_SIDE_W+:`LPPS_LINK_SIDE_W] = flit_down[FLIT_W-1:`LPPS_BEAT_W];
    end
  end

  // Port-side link endpoints
  logic [        `LPPS_PHASE_W-1:0] port_phase;
  logic [                   NP-1:0] cell_valid;
  logic [                   NP-1:0] cell_sop;
  logic [      NP*`LPPS_BEAT_W-1:0] cell_data;
  logic [       NP*`LPPS_HDR_W-1:0] cell_hdr;
  logic [                   NP-1:0] room;
  logic [                   NP-1:0] out_valid;
  logic [                   NP-1:0] out_sop;
  logic [      NP*`LPPS_BEAT_W-1:0] out_data;
  logic [       NP*`LPPS_HDR_W-1:0] out_hdr;
  logic [                   NP-1:0] live_valid;
  logic [ NP*`LPPS_LINK_TAKE_W-1:0] live_take;
  logic [                   NP-1:0] live_empty;
  logic [NP*`LPPS_LANE_STATE_W-1:0] port_state;

  logic [                   NP-1:0] port_crc_err;

  // The port side's plane is seen when none of its lane pairs is down
  logic                             port_plane_seen;

  always @(posedge clk) begin
    if (!port_rst_n) begin
      port_plane_seen <= 1'b0;
    end else begin
      port_plane_seen <= 1'b1;
      for (int lane = 0; lane < NP; lane++) begin
        if (port_state[lane*`LPPS_LANE_STATE_W+:`LPPS_LANE_STATE_W] == `LPPS_LANE_DOWN) begin
          port_plane_seen <= 1'b0;
        end
      end
    end
  end

  lpps_slot_phase u_port_phase (
      .clk       (clk),
      .rst_n     (port_rst_n),
      .slot_phase(port_phase)
  );

  for (genvar lane = 0; lane < NP; lane++) begin : g_port
    logic [`LPPS_LINK_SEQ_W-1:0] rx_expect;
    logic                        rx_nak;
    logic                        far_valid;
    logic [`LPPS_LINK_SEQ_W-1:0] far_ack;
    logic                        far_nak;
    logic                        tx_limit;

    lpps_link_tx #(
        .FRAME_PHASE(PORT_FRAME),
        .CARRY_LIVE (0)
    ) u_tx (
        .clk         (clk),
        .rst_n       (port_rst_n),
        .s_valid     (cell_valid[lane]),
        .s_sop       (cell_sop[lane]),
        .s_data      (cell_data[lane*`LPPS_BEAT_W+:`LPPS_BEAT_W]),
        .s_hdr       (cell_hdr[lane*`LPPS_HDR_W+:`LPPS_HDR_W]),
        .s_beat_err  (1'b0),
        .m_room      (room[lane]),
        .s_live_take ('0),
        .s_live_empty(1'b0),
        .s_lane_state(port_state[lane*`LPPS_LANE_STATE_W+:`LPPS_LANE_STATE_W]),
        .s_hold      (1'b0),
        .s_plane_seen(port_plane_seen),
        .s_rx_expect (rx_expect),
        .s_rx_nak    (rx_nak),
        .s_far_valid (far_valid),
        .s_far_ack   (far_ack),
        .s_far_nak   (far_nak),
        .m_acked     (),
        .m_limit     (tx_limit),
        .m_replay    (),
        .m_nak_sent  (),
        .m_ecc_corr  (),
        .m_ecc_uncorr(),
        .m_ecc_fatal (),
        .s_phy_up    (phy_up[lane]),
        .m_phy_valid (port_tx_valid[lane]),
        .m_phy_data  (port_tx_data[lane*`LPPS_BEAT_W+:`LPPS_BEAT_W]),
        .m_phy_side  (port_tx_side[lane*`LPPS_LINK_SIDE_W+:`LPPS_LINK_SIDE_W])
    );

    lpps_link_rx #(
        .RELEASE_PHASE(PORT_RELEASE),
        .CARRY_LIVE   (1)
    ) u_rx (
        .clk         (clk),
        .rst_n       (port_rst_n),
        .slot_phase  (port_phase),
        .s_phy_up    (phy_up[lane]),
        .s_phy_valid (down_valid[lane]),
        .s_phy_data  (down_data[lane*`LPPS_BEAT_W+:`LPPS_BEAT_W]),
        .s_phy_side  (down_side[lane*`LPPS_LINK_SIDE_W+:`LPPS_LINK_SIDE_W]),
        .m_valid     (out_valid[lane]),
        .m_sop       (out_sop[lane]),
        .m_data      (out_data[lane*`LPPS_BEAT_W+:`LPPS_BEAT_W]),
        .m_hdr       (out_hdr[lane*`LPPS_HDR_W+:`LPPS_HDR_W]),
        .m_live_valid(live_valid[lane]),
        .m_live_take (live_take[lane*`LPPS_LINK_TAKE_W+:`LPPS_LINK_TAKE_W]),
        .m_live_empty(live_empty[lane]),
        .m_lane_state(port_state[lane*`LPPS_LANE_STATE_W+:`LPPS_LANE_STATE_W]),
        .m_rx_expect (rx_expect),
        .m_rx_nak    (rx_nak),
        .m_far_valid (far_valid),
        .m_far_ack   (far_ack),
        .m_far_nak   (far_nak),
        .s_tx_limit  (tx_limit),
        .s_force_down(1'b0),
        .s_hold      (1'b0),
        .s_plane_seen(port_plane_seen),
        .m_down      (),
        .m_crc_err   (port_crc_err[lane]),
        .m_empty     ()
    );
  end

  // Test state
  int                       cycle;
  int                       errors;
  int                       session;
  string                    test_name;

  // Source: per input a count of cells to send, a send count per output,
  // and the latest take counts
  int                       cells_left     [NP];
  int                       sent           [NP]  [NP];
  int                       taken          [NP]  [NP];
  int                       next_seq       [NP]  [NP];
  int                       expect_seq     [NP]  [NP];
  int                       generated;
  int                       delivered;
  int                       driving_target [NP];
  int                       driving_beat   [NP];
  int                       driving_seq    [NP];
  int                       sink_source    [NP];
  int                       sink_seq       [NP];
  int                       sink_beat      [NP];
  int                       crc_errors;

  // Errors planted in crosspoint (ECC_SOURCE, ECC_TARGET), by cell number:
  // the header bits flipped, the error flag and the beat left as read
  int                       plant_beat     [int];
  logic  [ `LPPS_HDR_W-1:0] plant_hdr_flip [int];
  logic  [`LPPS_BEAT_W-1:0] plant_beat_flip[int];
  bit                       plant_flag     [int];

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [`LPPS_BEAT_W-1:0] payload(int source, int target, int seq, int beat);
    logic [`LPPS_BEAT_W-1:0] word;
    for (int part = 0; part < `LPPS_BEAT_W / 32; part++) begin
      word[32*part+:32] = 32'(source * 32'h9E3779B9) ^ 32'(target * 32'h85EBCA6B) ^
          32'(seq * 32'hC2B2AE35) ^ 32'(beat * 32'h27D4EB2F) ^ 32'(part * 32'h165667B1) ^
          32'(session * 32'hD3A2646C);
    end
    return word;
  endfunction

  function automatic logic [`LPPS_HDR_W-1:0] header(int source, int target, int seq);
    logic [`LPPS_HDR_W-1:0] hdr = '0;
    hdr[`LPPS_HDR_DEST] = `LPPS_PORT_W'(target);
    hdr[`LPPS_HDR_SRC]  = `LPPS_PORT_W'(source);
    hdr[`LPPS_HDR_SEQ]  = `LPPS_SEQ_W'(seq);
    hdr[`LPPS_HDR_LEN]  = `LPPS_LEN_W'(session);
    return hdr;
  endfunction

  // A planted double-bit error leaves its beat or header as read
  function automatic bit planted(int source, int target, int seq);
    return source == ECC_SOURCE && target == ECC_TARGET && plant_beat.exists(seq);
  endfunction

  function automatic logic [`LPPS_HDR_W-1:0] expected_header(int source, int target, int seq);
    logic [`LPPS_HDR_W-1:0] hdr = header(source, target, seq);
    if (planted(source, target, seq)) begin
      hdr = hdr ^ plant_hdr_flip[seq];
      if (plant_flag[seq]) hdr[`LPPS_HDR_ERR] = 1'b1;
    end
    return hdr;
  endfunction

  function automatic logic [`LPPS_BEAT_W-1:0] expected_beat(int source, int target, int seq,
                                                            int beat);
    logic [`LPPS_BEAT_W-1:0] word = payload(source, target, seq, beat);
    if (planted(source, target, seq) && plant_beat[seq] == beat) word = word ^ plant_beat_flip[seq];
    return word;
  endfunction

  function automatic bit lane_up(int lane);
    return port_state[lane*`LPPS_LANE_STATE_W+:`LPPS_LANE_STATE_W] == `LPPS_LANE_UP;
  endfunction

  function automatic bit all_up();
    for (int lane = 0; lane < NP; lane++) begin
      if (!lane_up(lane) || !dut.lane_up[lane]) return 0;
    end
    return 1;
  endfunction

  // Port-side session start: counts from zero
  function automatic void new_session();
    session++;
    foreach (sent[source, target]) begin
      sent[source][target] = 0;
      taken[source][target] = 0;
      next_seq[source][target] = 0;
      expect_seq[source][target] = 0;
    end
    foreach (driving_target[lane]) begin
      driving_target[lane] = -1;
      sink_source[lane] = -1;
    end
  endfunction

  // Inputs of the next cycle, at the falling edge
  task automatic drive();
    cell_valid = '0;
    cell_sop   = '0;
    for (int source = 0; source < NP; source++) begin
      // Take counts from every frame with live fields
      if (live_valid[source]) begin
        for (int target = 0; target < NP; target++) begin
          taken[source][target] = int'(live_take[source*`LPPS_LINK_TAKE_W+4*target+:4]);
        end
      end

      // One decision per slot, beat 0 three cycles later
      if (port_phase == DECIDE_PHASE && driving_target[source] < 0 && cells_left[source] > 0 &&
          room[source] && lane_up(
              source
          )) begin
        int target = $urandom_range(NP - 1);
        if ((sent[source][target] - taken[source][target] + 16) % 16 < XP_CELLS) begin
          sent[source][target] = (sent[source][target] + 1) % 16;
          driving_target[source] = target;
          driving_seq[source] = next_seq[source][target];
          driving_beat[source] = -3;
          next_seq[source][target]++;
          cells_left[source]--;
          generated++;
        end
      end

      if (driving_target[source] >= 0) begin
        int target = driving_target[source];
        if (driving_beat[source] >= 0) begin
          cell_valid[source] = 1'b1;
          cell_sop[source] = driving_beat[source] == 0;
          cell_data[source*`LPPS_BEAT_W+:`LPPS_BEAT_W] =
              payload(source, target, driving_seq[source], driving_beat[source]);
          cell_hdr[source*`LPPS_HDR_W+:`LPPS_HDR_W] = header(source, target, driving_seq[source]);
        end
        driving_beat[source]++;
        if (driving_beat[source] == `LPPS_BEATS_PER_CELL) driving_target[source] = -1;
      end
    end
  endtask

  // Cells delivered on the port side, in order per (input, output)
  task automatic check_sink();
    for (int target = 0; target < NP; target++) begin
      if (!out_valid[target]) continue;
      if (out_sop[target]) begin
        logic [`LPPS_HDR_W-1:0] hdr = out_hdr[target*`LPPS_HDR_W+:`LPPS_HDR_W];
        int source = int'(hdr[`LPPS_HDR_SRC]);
        int seq = int'(hdr[`LPPS_HDR_SEQ]);
        if (int'(hdr[`LPPS_HDR_DEST]) != target || int'(hdr[`LPPS_HDR_LEN]) != session % 256) begin
          fail($sformatf(
               "output %0d: cell for %0d of session %0d",
               target,
               int'(hdr[`LPPS_HDR_DEST]),
               int'(hdr[`LPPS_HDR_LEN])
               ));
        end else if (seq != expect_seq[source][target] % 4096) begin
          fail($sformatf(
               "output %0d: cell %0d from input %0d, expected %0d",
               target,
               seq,
               source,
               expect_seq[source][target]
               ));
        end
        if (hdr !== expected_header(source, target, seq)) begin
          fail($sformatf(
               "output %0d: cell %0d from input %0d header %h, expected %h",
               target,
               seq,
               source,
               hdr,
               expected_header(
                   source, target, seq
               )
               ));
        end
        expect_seq[source][target]++;
        sink_source[target] = source;
        sink_seq[target] = seq;
        sink_beat[target] = 0;
      end
      if (sink_source[target] >= 0) begin
        if (out_data[target*`LPPS_BEAT_W+:`LPPS_BEAT_W] !== expected_beat(
                sink_source[target], target, sink_seq[target], sink_beat[target]
            )) begin
          fail($sformatf(
               "output %0d: beat %0d of cell %0d from input %0d corrupted",
               target,
               sink_beat[target],
               sink_seq[target],
               sink_source[target]
               ));
        end
        sink_beat[target]++;
        if (sink_beat[target] == `LPPS_BEATS_PER_CELL) begin
          delivered++;
          sink_source[target] = -1;
        end
      end
    end
  endtask

  // Planting: the next cell written into the crosspoint gets one error in
  // the word of its chosen beat (-1 for the header beside beat 0). The bits
  // are flipped at the falling edge after the write, before the reader, one
  // beat behind the writer, can read the word.
  int plant_place;
  bit plant_double;
  bit plant_armed;
  bit plant_active;
  int plant_seq;
  int plant_slot;
  int flip_address = -1;
  int flip_bits[$];

  task automatic flip_word_bit(int address, int bit_index);
    case (bit_index / 64)
      0:
      dut.u_plane.g_in[ECC_SOURCE].g_out[ECC_TARGET].u_xpoint.g_ram.u_ram.g_macros.g_row[0].g_col[0].g_regfile.u_macro.mem[address][bit_index%64] =
          ~dut.u_plane.g_in[ECC_SOURCE].g_out[ECC_TARGET].u_xpoint.g_ram.u_ram.g_macros.g_row[0].g_col[0].g_regfile.u_macro.mem[address][bit_index%64];
      1:
      dut.u_plane.g_in[ECC_SOURCE].g_out[ECC_TARGET].u_xpoint.g_ram.u_ram.g_macros.g_row[0].g_col[1].g_regfile.u_macro.mem[address][bit_index%64] =
          ~dut.u_plane.g_in[ECC_SOURCE].g_out[ECC_TARGET].u_xpoint.g_ram.u_ram.g_macros.g_row[0].g_col[1].g_regfile.u_macro.mem[address][bit_index%64];
      default:
      dut.u_plane.g_in[ECC_SOURCE].g_out[ECC_TARGET].u_xpoint.g_ram.u_ram.g_macros.g_row[0].g_col[2].g_regfile.u_macro.mem[address][bit_index%64] =
          ~dut.u_plane.g_in[ECC_SOURCE].g_out[ECC_TARGET].u_xpoint.g_ram.u_ram.g_macros.g_row[0].g_col[2].g_regfile.u_macro.mem[address][bit_index%64];
    endcase
  endtask

  // Two distinct bits of a mask
  function automatic void two_bits(logic [`LPPS_BEAT_W-1:0] mask, output int first,
                                   output int second);
    int candidates[$];
    for (int index = 0; index < `LPPS_BEAT_W; index++) if (mask[index]) candidates.push_back(index);
    candidates.shuffle();
    first  = candidates[0];
    second = candidates[1];
  endfunction

  task automatic plant_step();
    logic [`LPPS_HDR_W-1:0] row_hdr;
    logic [`LPPS_HDR_W-1:0] field;
    int first;
    int second;
    if (flip_address >= 0) begin
      foreach (flip_bits[index]) flip_word_bit(flip_address, flip_bits[index]);
      flip_address = -1;
      flip_bits.delete();
    end
    if (!rst_n || !dut.u_plane.g_in[ECC_SOURCE].g_out[ECC_TARGET].u_xpoint.s_valid) return;
    if (plant_armed && dut.u_plane.g_in[ECC_SOURCE].g_out[ECC_TARGET].u_xpoint.s_sop) begin
      row_hdr = dut.u_plane.input_hdr[ECC_SOURCE];
      plant_seq = int'(row_hdr[`LPPS_HDR_SEQ]);
      plant_slot = int'(dut.u_plane.g_in[ECC_SOURCE].g_out[ECC_TARGET].u_xpoint.g_ram.write_slot_reg);
      plant_armed = 0;
      plant_active = 1;
    end
    if (!plant_active ||
        int'(dut.u_plane.g_in[ECC_SOURCE].g_out[ECC_TARGET].u_xpoint.s_beat) != (plant_place < 0 ? 0 : plant_place))
      return;
    plant_active = 0;
    plant_beat[plant_seq] = plant_place;
    plant_hdr_flip[plant_seq] = '0;
    plant_beat_flip[plant_seq] = '0;
    plant_flag[plant_seq] = 0;
    flip_address = plant_slot * `LPPS_BEATS_PER_CELL + (plant_place < 0 ? 0 : plant_place);
    if (!plant_double && plant_place < 0) begin
      flip_bits.push_back(WORD_DATA_W + $urandom_range(WORD_W - WORD_DATA_W - 1));
    end else if (!plant_double) begin
      flip_bits.push_back($urandom_range(WORD_DATA_W - 1));
    end else if (plant_place < 0) begin
      // Two bits of the byte count, which the sink does not route by
      field = '0;
      field[`LPPS_HDR_BCNT] = '1;
      two_bits(`LPPS_BEAT_W'(field), first, second);
      flip_bits.push_back(WORD_DATA_W + first);
      flip_bits.push_back(WORD_DATA_W + second);
      plant_hdr_flip[plant_seq][first] = 1'b1;
      plant_hdr_flip[plant_seq][second] = 1'b1;
      plant_flag[plant_seq] = 1;
    end else begin
      two_bits('1, first, second);
      flip_bits.push_back(first);
      flip_bits.push_back(second);
      plant_beat_flip[plant_seq][first] = 1'b1;
      plant_beat_flip[plant_seq][second] = 1'b1;
      plant_flag[plant_seq] = 1;
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    for (int lane = 0; lane < NP; lane++) begin
      if (port_crc_err[lane] === 1'b1 && lane_up(lane)) crc_errors++;
    end
    plant_step();
    check_sink();
    drive();
  endtask

  task automatic apb_read(bit [11:0] address, output bit [31:0] data);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    step();
    penable = 1'b1;

    // The access completes at the next edge with pready high
    while (!pready) step();
    data = prdata;
    if (pslverr) fail($sformatf("read of %h failed", address));
    step();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wait_up(string what);
    int limit = cycle + 2000;
    while (!all_up()) begin
      step();
      if (cycle > limit) begin
        fail($sformatf("%s: lanes not up after 2,000 cycles", what));
        return;
      end
    end
    $display("cycle %0d: %s, every lane up", cycle, what);
  endtask

  task automatic run_traffic(int cells_per_input);
    int limit;
    foreach (cells_left[source]) cells_left[source] = cells_per_input;
    limit = cycle + 40 * cells_per_input * NP + 4000;
    while (delivered < generated || cells_left.sum() > 0) begin
      step();
      if (cycle > limit) begin
        fail($sformatf("traffic: %0d of %0d cells delivered", delivered, generated));
        return;
      end
    end
  endtask

  task automatic expect_empty();
    bit [31:0] status;
    repeat (100) step();
    apb_read(12'h010, status);
    if (status[0] !== 1'b1 || status[2] !== 1'b1) begin
      fail($sformatf("STATUS %h after traffic, expected empty and every lane up", status));
    end
  endtask

  // Bring-up, traffic from every input to random outputs, registers
  task automatic test_smoke();
    bit [31:0] value;
    wait_up("bring-up");
    apb_read(12'h000, value);
    if (value !== 32'h4C505044) fail($sformatf("ID %h", value));
    run_traffic(NP > 4 ? 60 : 200);
    expect_empty();
  endtask

  // A lane PHY drops in traffic: the plane die takes every lane down and
  // flushes, the port side is reset as the core would be, and the next
  // session must see none of the old cells
  task automatic test_down();
    bit [31:0] value;
    int lane = $urandom_range(NP - 1);
    wait_up("bring-up");
    foreach (cells_left[source]) cells_left[source] = 1000;
    repeat ($urandom_range(300, 600)) step();
    $display("cycle %0d: PHY of lane %0d down", cycle, lane);
    phy_up[lane] = 1'b0;
    repeat (20) step();
    if (dut.lane_up != '0) fail("plane die lanes still up after a PHY down");

    // The port side is reset alone, as the core would be after the fatal
    // status of a down in use
    port_rst_n = 1'b0;
    repeat (3) step();
    phy_up[lane] = 1'b1;
    foreach (cells_left[source]) cells_left[source] = 0;
    generated = 0;
    delivered = 0;
    new_session();
    port_rst_n = 1'b1;
    wait_up("after the down");
    apb_read(12'h1C0 + 12'(4 * lane), value);
    if (value < 1) fail($sformatf("DOWN_COUNT[%0d] reads %0d", lane, value));
    run_traffic(NP > 4 ? 40 : 120);
    expect_empty();
  endtask

  task automatic expect_register(string name, bit [11:0] address, int expected);
    bit [31:0] value;
    apb_read(address, value);
    $display("cycle %0d: %s reads %0d, expected %0d", cycle, name, value, expected);
    if (value != expected) fail($sformatf("%s reads %0d, expected %0d", name, value, expected));
  endtask

  task automatic expect_interrupts(bit [4:0] mask, bit [4:0] expected);
    bit [31:0] value;
    apb_read(12'h020, value);
    if ((value[4:0] & mask) !== expected) begin
      fail($sformatf("INT_STATUS %h, expected bits %b under mask %b", value, expected, mask));
    end
  endtask

  // Plants one error and waits until its cell has left the port side and
  // any replay of it is over
  task automatic plant(int place, bit double_bit);
    int limit = cycle + 20000;
    plant_place  = place;
    plant_double = double_bit;
    plant_armed  = 1;
    while (plant_armed || plant_active || flip_address >= 0 ||
           expect_seq[ECC_SOURCE][ECC_TARGET] % 4096 <= plant_seq) begin
      step();
      if (cycle > limit) begin
        fail($sformatf("ecc: error in place %0d never delivered", place));
        return;
      end
    end
    $display("cycle %0d: cell %0d of crosspoint (%0d, %0d) delivered with a %s error in %s", cycle,
             plant_seq, ECC_SOURCE, ECC_TARGET, double_bit ? "double-bit" : "single-bit",
             place < 0 ? "the header" : $sformatf("beat %0d", place));
    repeat (200) step();
  endtask

  // Errors in crosspoint (1, 2) under traffic, one cell at a time, in the
  // header and in beats 0 to 3. Single-bit errors are corrected and counted.
  // A double-bit error in a beat flags the cell and counts as uncorrectable,
  // and one in beats 1 to 3 costs its lane one poisoned frame and one replay.
  // Only the header error is fatal, so it comes last.
  task automatic test_ecc(bit double_bit);
    int places[$] = double_bit ? '{1, 2, 3, 0, -1} : '{-1, 0, 1, 2, 3};
    int late = double_bit ? 3 : 0;
    wait_up("bring-up");
    foreach (cells_left[source]) cells_left[source] = 100000;
    repeat (200) step();
    for (int index = 0; index < 4; index++) plant(places[index], double_bit);
    if (double_bit) begin
      expect_interrupts(5'b11100, 5'b01000);
      if (irq !== 1'b1) fail("irq low after uncorrectable crosspoint errors");
      expect_register("XP_ECC_FATAL_COUNT", 12'h048, 0);
      expect_register("XP_ECC_UNCORR_COUNT", 12'h044, 4);
    end
    plant(places[4], double_bit);
    foreach (cells_left[source]) cells_left[source] = 0;
    run_traffic(0);
    expect_empty();
    expect_interrupts(5'b11100, double_bit ? 5'b11000 : 5'b00100);
    expect_register("XP_ECC_CORR_COUNT", 12'h040, double_bit ? 0 : 5);
    expect_register("XP_ECC_UNCORR_COUNT", 12'h044, double_bit ? 4 : 0);
    expect_register("XP_ECC_FATAL_COUNT", 12'h048, double_bit ? 1 : 0);
    expect_register("REPLAY_ECC_UNCORR_COUNT", 12'h050, 0);
    expect_register("REPLAY_ECC_FATAL_COUNT", 12'h054, 0);
    for (int lane = 0; lane < NP; lane++) begin
      expect_register($sformatf("REPLAY_COUNT[%0d]", lane), 12'h180 + 12'(4 * lane),
                      lane == ECC_TARGET ? late : 0);
    end
    if (crc_errors != late)
      fail($sformatf("port side saw %0d CRC errors, expected %0d", crc_errors, late));
  endtask

  initial begin
    phy_up = '1;
    foreach (latency_up[lane]) begin
      latency_up[lane]   = $urandom_range(1, MAX_LAT);
      latency_down[lane] = $urandom_range(1, MAX_LAT);
    end
    foreach (line_up[lane, stage]) begin
      line_up[lane][stage]   = '0;
      line_down[lane][stage] = '0;
    end
    cell_valid = '0;
    cell_sop = '0;
    cell_data = '0;
    cell_hdr = '0;
    session = 0;
    new_session();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    $display("lpps_plane_die_tb: test %s, %0d lanes, plane %0d", test_name, NP, PLANE_INDEX);

    // The dies leave reset a few cycles apart, so their phases differ
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat ($urandom_range(0, 3)) @(negedge clk);
    port_rst_n = 1'b1;

    case (test_name)
      "smoke": test_smoke();
      "down": test_down();
      "ecc_single": test_ecc(0);
      "ecc_double": test_ecc(1);
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    $display("%0d cells delivered of %0d in %0d cycles", delivered, generated, cycle);
    if (errors == 0 && delivered > 0 && delivered == generated) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
