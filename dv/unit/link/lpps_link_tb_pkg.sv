// Cells, frames, CRC-32C and channel model of the link testbench
`include "lpps_defs.vh"

package lpps_link_tb_pkg;

  localparam int FLITS = `LPPS_LINK_FLITS;
  localparam int BEAT_W = `LPPS_BEAT_W;
  localparam int SIDE_W = `LPPS_LINK_SIDE_W;
  localparam int FLIT_W = BEAT_W + SIDE_W;
  localparam int FLIT_BYTES = FLIT_W / 8;
  localparam int FRAME_W = FLITS * FLIT_W;

  typedef bit [BEAT_W-1:0] beat_t;
  typedef bit [SIDE_W-1:0] side_t;
  typedef bit [`LPPS_HDR_W-1:0] hdr_t;
  typedef bit [FLITS*BEAT_W-1:0] frame_data_t;
  typedef bit [`LPPS_LINK_FRAME_SIDE_W-1:0] frame_side_t;

  // A flit, and whether it is flit 0 of a frame as its transmitter sent it
  typedef struct packed {
    bit    valid;
    beat_t data;
    side_t side;
    bit    head;
  } flit_t;

  // Error kinds of the channel
  typedef enum int {
    FIELD_ANY,
    FIELD_DATA,
    FIELD_HDR,
    FIELD_SEQ,
    FIELD_ACK,
    FIELD_NAK,
    FIELD_TYPE,
    FIELD_SEEN,
    FIELD_CRC,
    FIELD_EMPTY,
    FIELD_TAKE
  } field_t;

  // Bitwise CRC-32C, reflected, with the polynomial bit-reversed here
  function automatic bit [31:0] crc32c_poly_reflected();
    bit [31:0] poly = 32'h1EDC6F41;
    bit [31:0] reflected;
    for (int index = 0; index < 32; index++) reflected[31-index] = poly[index];
    return reflected;
  endfunction

  function automatic bit [31:0] crc32c_byte(bit [31:0] crc, bit [7:0] value);
    bit [31:0] poly = crc32c_poly_reflected();
    crc ^= {24'd0, value};
    for (int index = 0; index < 8; index++) crc = crc[0] ? (crc >> 1) ^ poly : crc >> 1;
    return crc;
  endfunction

  function automatic bit [31:0] crc32c_string(string text);
    bit [31:0] crc = 32'hFFFFFFFF;
    for (int index = 0; index < text.len(); index++) crc = crc32c_byte(crc, text[index]);
    return ~crc;
  endfunction

  // Frame CRC over the 84 bytes in flit order, data bytes before sideband
  // bytes in each flit, with the CRC field read as zero
  function automatic bit [31:0] frame_crc(frame_data_t data, frame_side_t side);
    bit [31:0] crc = 32'hFFFFFFFF;
    side[`LPPS_LF_CRC] = '0;
    for (int flit = 0; flit < FLITS; flit++) begin
      bit [FLIT_W-1:0] word = {side[flit*SIDE_W+:SIDE_W], data[flit*BEAT_W+:BEAT_W]};
      for (int index = 0; index < FLIT_BYTES; index++) crc = crc32c_byte(crc, word[8*index+:8]);
    end
    return ~crc;
  endfunction

  function automatic bit crc_self_test();
    return crc32c_string("123456789") == 32'hE3069283;
  endfunction

  // Frame as the channel and the monitors see it
  class link_frame;
    frame_data_t data;
    frame_side_t side;
    int          start_cycle;
    int          start_phase;
    bit          start_up;
    bit          start_maybe_up;
    bit          start_hold;
    int          start_released;

    function void set_flit(int index, flit_t flit);
      data[index*BEAT_W+:BEAT_W] = flit.data;
      side[index*SIDE_W+:SIDE_W] = flit.side;
    endfunction

    function bit crc_good();
      return frame_crc(data, side) == side[`LPPS_LF_CRC];
    endfunction

    function int kind();
      return int'(side[`LPPS_LF_TYPE]);
    endfunction

    function int seq();
      return int'(side[`LPPS_LF_SEQ]);
    endfunction

    function int ack();
      return int'(side[`LPPS_LF_ACK]);
    endfunction

    function bit nak();
      return side[`LPPS_LF_NAK];
    endfunction

    function bit seen();
      return side[`LPPS_LF_SEEN];
    endfunction

    function bit empty();
      return side[`LPPS_LF_EMPTY];
    endfunction

    function bit [`LPPS_LINK_TAKE_W-1:0] take();
      return side[`LPPS_LF_TAKE];
    endfunction

    function hdr_t header();
      return side[`LPPS_LF_HDR];
    endfunction

    function string describe();
      return $sformatf("type %0d seen %0d ack %0d nak %0d seq %0d", kind(), seen(), ack(), nak(),
                       seq());
    endfunction
  endclass

  // Frames counted from the first flit with valid high, as the receiver
  // counts them
  class frame_collector;
    int        index;
    link_frame frame;

    int        gaps;

    function link_frame push(flit_t flit, int cycle);
      if (!flit.valid) begin
        gaps++;
        index = 0;
        return null;
      end
      if (index == 0) begin
        frame = new();
        frame.start_cycle = cycle;
      end
      frame.set_flit(index, flit);
      index++;
      if (index == FLITS) begin
        index = 0;
        return frame;
      end
      return null;
    endfunction
  endclass

  // The frame a receiver is collecting, from the lane rules: flits counted
  // from the first one with valid high (and the PHY up), and while the lane
  // is not up and the frame boundary is not known, one flit skipped after two
  // bad frames in a row. The boundary is known after a good frame, a cycle
  // with the lane up or a gap with the PHY up, and forgotten only while the
  // PHY is down and at reset. It tells whether part of a cell frame has
  // arrived, which m_empty must show, and whether the four flits that ended
  // at an edge began at flit 0 of a frame as the far end sent it.
  class rx_count_model;
    int        index;
    bit        skip;
    bit        bad;
    bit        known;
    bit        cell_part;
    link_frame frame;
    bit        head;

    // Window that ended at the last edge
    bit        ended;
    bit        ended_good;
    bit        ended_on_boundary;

    function void reset();
      index = 0;
      skip = 0;
      bad = 0;
      known = 0;
      cell_part = 0;
      ended = 0;
    endfunction

    // One receiver clock edge: the flit it samples (valid only with the PHY
    // up), whether its lane was not up in the cycle before, and the PHY status
    function void push(flit_t flit, bit hunt, bit phy_up);
      bit slip = 0;
      bit was_known = known;
      ended = 0;
      if (!phy_up) known = 0;
      else if (!hunt || !flit.valid) known = 1;
      if (!flit.valid) begin
        index = 0;
        cell_part = 0;
        if (!hunt) begin
          skip = 0;
          bad  = 0;
        end
        return;
      end
      if (skip) begin
        index = 0;
        cell_part = 0;
        skip = 0;
        if (!hunt) bad = 0;
        return;
      end
      if (index == 0) begin
        frame = new();
        cell_part = flit.side[`LPPS_LF_TYPE] == `LPPS_LINK_CELL;
        head = flit.head;
      end
      frame.set_flit(index, flit);
      index++;
      if (index == FLITS) begin
        index = 0;
        cell_part = 0;
        ended = 1;
        ended_good = frame.crc_good();
        ended_on_boundary = head;
        if (ended_good) known = 1;
        if (hunt) begin
          slip = !ended_good && bad && !was_known;
          bad  = !ended_good && !bad && !was_known;
        end
      end
      if (!hunt) begin
        bad  = 0;
        slip = 0;
      end
      skip = slip;
    endfunction
  endclass

  // Cell with its payload filled from $urandom, which is far cheaper than
  // randomize() in Verilator
  class link_cell;
    bit    [`LPPS_CELL_W-1:0] payload;
    hdr_t                     header;
    int                       id;
    int                       epoch;
    int                       decide_cycle;
    bit                       doomed;
    bit                       lane_idle;
    // Beat given with a late error strobe, or -1
    int                       late_beat        = -1;
    // Beat stored with a double-bit error in the replay buffer, or -1, the
    // bits flipped and the transmissions seen
    int                       stored_beat      = -1;
    beat_t                    stored_flip;
    int                       sends;
    // Header stored with a double-bit error, and its bits flipped
    bit                       stored_header;
    hdr_t                     stored_hdr_flip;

    function new(int id, int epoch, int decide_cycle);
      this.id           = id;
      this.epoch        = epoch;
      this.decide_cycle = decide_cycle;
      for (int word = 0; word < `LPPS_CELL_W / 32; word++) payload[word*32+:32] = $urandom();
      payload[31:0] = id;
      // Assigned whole and truncated, because Verilator keeps the bits of an
      // out-of-range part-select write above the header's width
      header = {$urandom(), $urandom()};
    endfunction

    function beat_t beat(int index);
      return payload[index*BEAT_W+:BEAT_W];
    endfunction

    // A late error on beats 1 to 3 marks the cell, and a transmission that
    // starts after the errored beat was written carries the error flag. A
    // transmission that started earlier is poisoned unless its header
    // already had the flag.
    function bit marked_at(int start_cycle);
      return late_beat > 0 && start_cycle > decide_cycle + late_beat;
    endfunction

    function bit poisoned_at(int start_cycle);
      return late_beat > 0 && !header[`LPPS_HDR_ERR] && !marked_at(start_cycle);
    endfunction

    function hdr_t sent_header(int start_cycle);
      hdr_t flagged = header;
      if (marked_at(start_cycle)) flagged[`LPPS_HDR_ERR] = 1'b1;
      return flagged;
    endfunction

    function hdr_t delivered_header();
      hdr_t flagged = header;
      if (late_beat > 0 || stored_beat >= 0) flagged[`LPPS_HDR_ERR] = 1'b1;
      return flagged;
    endfunction

    // A stored double-bit error leaves its beat as read
    function bit [`LPPS_CELL_W-1:0] wire_payload();
      bit [`LPPS_CELL_W-1:0] data = payload;
      if (stored_beat >= 0) data[stored_beat*BEAT_W+:BEAT_W] ^= stored_flip;
      return data;
    endfunction
  endclass

  // Bit positions of a field in the 4-flit frame, counted over
  // {side, data} of each flit
  function automatic int side_bit(int frame_bit);
    return (frame_bit / SIDE_W) * FLIT_W + BEAT_W + frame_bit % SIDE_W;
  endfunction

  function automatic int field_bit(field_t field);
    case (field)
      FIELD_DATA: return $urandom_range(0, FLITS - 1) * FLIT_W + $urandom_range(0, BEAT_W - 1);
      FIELD_HDR: return side_bit($urandom_range(22, 60));
      FIELD_SEQ: return side_bit($urandom_range(14, 21));
      FIELD_ACK: return side_bit($urandom_range(3, 10));
      FIELD_NAK: return side_bit(11);
      FIELD_TYPE: return side_bit($urandom_range(0, 1));
      FIELD_SEEN: return side_bit(2);
      FIELD_CRC: return side_bit($urandom_range(128, 159));
      FIELD_EMPTY: return side_bit(12);
      FIELD_TAKE: return side_bit($urandom_range(61, 124));
      default: return $urandom_range(0, FRAME_W - 1);
    endcase
  endfunction

  // One direction of the PHY: a fixed latency in receiver cycles, bit flips
  // at a rate or at directed fields, bursts, lost frames and a mode that
  // corrupts every frame. The transmitter side calls carry() once per
  // transmitter cycle and the receiver side deliver() once per receiver
  // cycle, alternately.
  class link_channel;
    int                   latency;
    flit_t                line              [$];
    flit_t                mailbox;

    // Error settings
    int                   rate_ppm;
    int                   burst_left;
    bit                   corrupt_all;
    int                   lose_left;
    int                   lose_type;
    field_t               directed_field;
    int                   directed_type;
    bit                   directed_nak_only;
    int                   directed_pending;

    // Frame being carried
    int                   flit_index;
    bit     [FRAME_W-1:0] mask;
    bit                   frame_lost;
    bit                   frame_nak;

    // Counts
    int                   frames;
    int                   corrupted;
    int                   lost;
    int                   naks_hit;
    int                   directed_done;

    function new(int latency);
      flit_t idle = '0;
      this.latency = latency;
      for (int index = 1; index < latency; index++) line.push_back(idle);
      mailbox = idle;
    endfunction

    function void lose_frame(int frame_type);
      lose_type = frame_type;
      lose_left++;
    endfunction

    function void corrupt_field(field_t field, int frame_type, bit nak_only);
      directed_field    = field;
      directed_type     = frame_type;
      directed_nak_only = nak_only;
      directed_pending++;
    endfunction

    // Decides the fate of a frame from its first flit
    function void start_frame(flit_t flit);
      int frame_type = int'(flit.side[`LPPS_LF_TYPE]);
      bit hit = 1'b0;
      mask       = '0;
      frame_lost = 1'b0;
      frame_nak  = flit.side[`LPPS_LF_NAK];
      frames++;
      if (lose_left > 0 && (lose_type < 0 || lose_type == frame_type)) begin
        lose_left--;
        frame_lost = 1'b1;
        lost++;
        if (frame_nak) naks_hit++;
        return;
      end
      if (directed_pending > 0 && (directed_type < 0 || directed_type == frame_type)
          && (!directed_nak_only || frame_nak)) begin
        directed_pending--;
        directed_done++;
        mask[field_bit(directed_field)] = 1'b1;
        hit = 1'b1;
      end else if (corrupt_all || burst_left > 0 || (rate_ppm > 0 && $urandom_range(
              0, 999999
          ) < rate_ppm)) begin
        int flips = $urandom_range(1, 3);
        if (burst_left > 0) burst_left--;
        for (int index = 0; index < flips; index++) mask[$urandom_range(0, FRAME_W-1)] = 1'b1;
        hit = 1'b1;
      end
      if (hit) begin
        corrupted++;
        if (frame_nak) naks_hit++;
      end
    endfunction

    // Transmitter cycle: the flit on the lane, counted into frames as the
    // receiver counts them
    function void carry(flit_t flit);
      flit_t out = flit;
      if (!flit.valid) begin
        flit_index = 0;
        mailbox = '0;
        return;
      end
      if (flit_index == 0) start_frame(flit);
      out.head = flit_index == 0;
      if (frame_lost) begin
        out = '0;
      end else begin
        bit [FLIT_W-1:0] flip = mask[flit_index*FLIT_W+:FLIT_W];
        out.data = flit.data ^ flip[BEAT_W-1:0];
        out.side = flit.side ^ flip[FLIT_W-1:BEAT_W];
      end
      flit_index = (flit_index + 1) % FLITS;
      mailbox = out;
    endfunction

    // Receiver cycle
    function flit_t deliver();
      line.push_back(mailbox);
      mailbox = '0;
      return line.pop_front();
    endfunction
  endclass

endpackage
