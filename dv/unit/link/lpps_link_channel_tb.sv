// Self-test of the link testbench's CRC-32C and channel model, no RTL
`include "lpps_defs.vh"

module lpps_link_channel_tb;

  import lpps_link_tb_pkg::*;

  int errors;
  int latency;
  int frames_total;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic link_frame random_frame(int kind, bit nak);
    link_frame frame = new();
    for (int word = 0; word < FLITS * BEAT_W / 32; word++) frame.data[word*32+:32] = $urandom();
    for (int word = 0; word < 5; word++) frame.side[word*32+:32] = $urandom();
    frame.side[`LPPS_LF_TYPE] = kind;
    frame.side[`LPPS_LF_NAK]  = nak;
    frame.side[`LPPS_LF_CRC]  = frame_crc(frame.data, frame.side);
    return frame;
  endfunction

  function automatic flit_t flit_of(link_frame frame, int index);
    flit_t flit;
    flit.valid = 1'b1;
    flit.data  = frame.data[index*BEAT_W+:BEAT_W];
    flit.side  = frame.side[index*SIDE_W+:SIDE_W];
    return flit;
  endfunction

  // Bits of each field in the frame sideband
  function automatic bit in_field(field_t field, int side_index);
    case (field)
      FIELD_HDR: return side_index >= 22 && side_index <= 60;
      FIELD_SEQ: return side_index >= 14 && side_index <= 21;
      FIELD_ACK: return side_index >= 3 && side_index <= 10;
      FIELD_NAK: return side_index == 11;
      FIELD_TYPE: return side_index <= 1;
      FIELD_SEEN: return side_index == 2;
      FIELD_CRC: return side_index >= 128;
      FIELD_EMPTY: return side_index == 12;
      FIELD_TAKE: return side_index >= 61 && side_index <= 124;
      default: return 0;
    endcase
  endfunction

  // Frames back to back through one channel, with a gap of idle flits
  // before the first; returns the frames as the receiver collects them
  task automatic pass(link_channel channel, link_frame frames[$], ref link_frame received[$]);
    frame_collector collector = new();
    flit_t idle = '0;
    flit_t sent[$];
    foreach (frames[index]) begin
      for (int flit = 0; flit < FLITS; flit++) sent.push_back(flit_of(frames[index], flit));
    end
    repeat (latency + FLITS) sent.push_back(idle);
    foreach (sent[index]) begin
      flit_t out;
      link_frame frame;
      channel.carry(sent[index]);
      out = channel.deliver();
      // A flit carried in step i leaves in step i + latency - 1
      if (index < latency - 1 && out.valid) fail("flit before the latency");
      frame = collector.push(out, index);
      if (frame != null) received.push_back(frame);
    end
  endtask

  task automatic test_clean();
    link_channel channel = new(latency);
    link_frame frames[$];
    link_frame received[$];
    repeat (50) frames.push_back(random_frame($urandom_range(0, 2), 0));
    pass(channel, frames, received);
    if (received.size() != frames.size()) fail("clean: frames missing");
    foreach (received[index]) begin
      if (index < frames.size()) begin
        if (received[index].data != frames[index].data || received[index].side != frames[index].side)
          fail($sformatf("clean: frame %0d changed", index));
        if (!received[index].crc_good()) fail($sformatf("clean: frame %0d fails its CRC", index));
      end
    end
    frames_total += frames.size();
  endtask

  task automatic test_directed();
    field_t fields[$] = '{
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
    };
    foreach (fields[field_index]) begin
      link_channel channel = new(latency);
      link_frame frames[$];
      link_frame received[$];
      int target;
      repeat (6) frames.push_back(random_frame(`LPPS_LINK_IDLE, 0));
      frames.push_back(random_frame(`LPPS_LINK_CELL, fields[field_index] == FIELD_NAK));
      repeat (6) frames.push_back(random_frame(`LPPS_LINK_CELL, 0));
      target = 6;
      channel.corrupt_field(fields[field_index], `LPPS_LINK_CELL, fields[field_index] == FIELD_NAK);
      pass(channel, frames, received);
      if (received.size() != frames.size()) fail("directed: frames missing");
      foreach (received[index]) begin
        bit [`LPPS_LINK_FRAME_SIDE_W-1:0] side_diff = received[index].side ^ frames[index].side;
        bit [FLITS*BEAT_W-1:0] data_diff = received[index].data ^ frames[index].data;
        int flips = $countones(side_diff) + $countones(data_diff);
        if (index != target) begin
          if (flips != 0)
            fail($sformatf("directed %s: frame %0d hit", fields[field_index].name(), index));
        end else begin
          if (flips != 1)
            fail($sformatf("directed %s: %0d bits flipped", fields[field_index].name(), flips));
          if (received[index].crc_good())
            fail($sformatf("directed %s: CRC still good", fields[field_index].name()));
          if (fields[field_index] == FIELD_DATA) begin
            if (data_diff == '0) fail("directed data: no data bit flipped");
          end else begin
            for (int side_index = 0; side_index < `LPPS_LINK_FRAME_SIDE_W; side_index++) begin
              if (side_diff[side_index] && !in_field(fields[field_index], side_index))
                fail($sformatf(
                     "directed %s: sideband bit %0d flipped", fields[field_index].name(), side_index
                     ));
            end
            if (side_diff == '0)
              fail($sformatf("directed %s: no sideband bit flipped", fields[field_index].name()));
          end
        end
      end
      if (channel.corrupted != 1 || channel.directed_pending != 0) fail("directed: count");
      if (fields[field_index] == FIELD_NAK && channel.naks_hit != 1) fail("directed: NAK count");
      frames_total += frames.size();
    end
  endtask

  task automatic test_rate();
    link_channel channel = new(latency);
    link_frame frames[$];
    link_frame received[$];
    int bad = 0;
    channel.rate_ppm = 100000;
    repeat (2000) frames.push_back(random_frame(`LPPS_LINK_CELL, 0));
    pass(channel, frames, received);
    if (received.size() != frames.size()) fail("rate: frames missing");
    foreach (received[index]) begin
      bit changed = received[index].data != frames[index].data
          || received[index].side != frames[index].side;
      if (changed == received[index].crc_good())
        fail($sformatf("rate: frame %0d CRC verdict", index));
      if (changed) bad++;
    end
    $display("rate: %0d of %0d frames hit, %0d counted", bad, frames.size(), channel.corrupted);
    if (bad != channel.corrupted || bad < 140 || bad > 260) fail("rate: count out of range");
    frames_total += frames.size();
  endtask

  task automatic test_burst_and_loss();
    link_channel channel = new(latency);
    link_frame frames[$];
    link_frame received[$];
    int bad = 0;
    repeat (40) frames.push_back(random_frame(`LPPS_LINK_IDLE, 0));
    channel.burst_left = 5;
    pass(channel, frames, received);
    foreach (received[index]) begin
      if (received[index].crc_good() != (index >= 5)) fail($sformatf("burst: frame %0d", index));
    end
    received.delete();
    channel.lose_frame(-1);
    channel.lose_frame(-1);
    pass(channel, frames, received);
    // Two frames lost leave a gap of eight flits, and the collector
    // restarts after it
    if (received.size() != frames.size() - 2 || channel.lost != 2) begin
      fail($sformatf("loss: %0d frames of %0d", received.size(), frames.size()));
    end
    foreach (received[index]) begin
      if (received[index].side != frames[index+2].side) fail("loss: wrong frame kept");
    end
    received.delete();
    channel.corrupt_all = 1;
    pass(channel, frames, received);
    foreach (received[index]) begin
      if (received[index].crc_good()) bad++;
    end
    if (bad != 0) fail("corrupt all: a good frame passed");
    frames_total += 3 * frames.size();
  endtask

  initial begin
    if (!$value$plusargs("LAT=%d", latency)) latency = $urandom_range(1, `LPPS_LINK_LAT_MAX);
    $display("lpps_link_channel_tb: latency %0d", latency);
    if (!crc_self_test()) begin
      fail($sformatf("CRC-32C of \"123456789\" is %h, expected e3069283", crc32c_string("123456789")
           ));
    end
    if (crc32c_string("") != 32'h0) fail("CRC-32C of the empty string");
    test_clean();
    test_directed();
    test_rate();
    test_burst_and_loss();
    $display("%0d frames through the channel", frames_total);
    if (errors == 0 && frames_total > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
