// Tests of the port die registers, included in the CSR testbench module

localparam bit [15:0] ALL_LANES = 16'((32'd1 << NP) - 1);

// A down of a plane's lanes, with the lanes that left up by a cause of
// their own. It is strobed in the cycle after the request.
task automatic request_down(int plane, bit [15:0] own);
  down_request[plane]   = NP'(own);
  down_requested[plane] = 1;
  step();
  step();
endtask

// A down with the lanes held down after it, until its events are in the
// registers
task automatic down_quiet(int plane, bit [15:0] own);
  bring_up_percent = 0;
  request_down(plane, own);
  repeat (4) step();
endtask

task automatic bring_up(int plane);
  int waited = 0;
  bring_up_percent = 100;
  while (!s_plane_avail[plane] && waited < 2 * NP + 8) begin
    step();
    waited++;
  end
  if (!s_plane_avail[plane]) fail($sformatf("plane %0d did not come up", plane));
  repeat (4) step();
endtask

task automatic clear_int_status();
  bit error;
  apb_write(INT_STATUS, 32'hFF, 4'h1, error);
endtask

function automatic apb_op link_events(int plane, int kind, bit [15:0] lanes);
  apb_op op = no_events();
  case (kind)
    LINK_CRC: op.link_crc[plane] = lanes;
    LINK_NAK: op.link_nak[plane] = lanes;
    default:  op.link_replay[plane] = lanes;
  endcase
  return op;
endfunction

function automatic bit [11:0] link_counter(int plane, int kind);
  return CRC_ERR_COUNT + 12'(16 * kind + 4 * plane);
endfunction

// Effective enable: PLANE_EN and every lane of the plane up, clear after
// a down until the lanes came up again, PLANE_EN timing kept with the
// lanes up
task automatic test_die_enable();
  bit error;
  int avail_rise;
  int enable_rise;
  event_percent = 0;
  gap_max = 0;
  expect_read(PLANE_STATUS, 32'(((1 << NK) - 1) << 4), "PLANE_STATUS with every lane up");

  // PLANE_EN with the lanes up: seen in the cycle after the access phase
  apb_write(PLANE_EN, 32'h6, 4'h1, error);
  if (cfg_plane_enable !== 4'hF) fail("enables moved in the access phase of PLANE_EN");
  step();
  if (cfg_plane_enable !== 4'h6) fail($sformatf("enables %b after PLANE_EN 6", cfg_plane_enable));
  apb_write(PLANE_EN, 32'hF, 4'h1, error);
  step();
  if (cfg_plane_enable !== 4'hF) fail("enables not back after PLANE_EN F");
  repeat (8) step();
  clear_int_status();

  // A down of plane 2. s_plane_avail is still high for a cycle after the
  // strobe, and the enable must stay clear through it.
  bring_up_percent = 0;
  request_down(2, 16'h0008);
  step();
  if (cfg_plane_enable[2] !== 1'b0) fail("plane 2 enabled in the cycle after its down");
  if (s_plane_avail[2] !== 1'b1) fail("stand-in: s_plane_avail did not outlast the down");
  step();
  if (cfg_plane_enable[2] !== 1'b0) fail("plane 2 enabled while its lanes were still seen up");
  repeat (20) step();
  if (cfg_plane_enable !== 4'hB) fail($sformatf("enables %b with plane 2 down", cfg_plane_enable));
  expect_read(PLANE_STATUS, 32'hB0, "PLANE_STATUS with plane 2 down");
  expect_read(PLANE_EN, 32'hF, "PLANE_EN with plane 2 down");

  // Half the lanes up: still clear
  bring_up_percent = 100;
  repeat (NP / 2) step();
  bring_up_percent = 0;
  repeat (10) step();
  if (cfg_plane_enable[2] !== 1'b0) fail("plane 2 enabled with half its lanes up");
  expect_read(PLANE_STATUS, 32'hB0, "PLANE_STATUS with plane 2 half up");

  // The rest: the enable rises in the cycle after s_plane_avail
  bring_up_percent = 100;
  avail_rise = 0;
  enable_rise = 0;
  repeat (NP + 4) begin
    step();
    if (s_plane_avail[2] && avail_rise == 0) avail_rise = cycle;
    if (cfg_plane_enable[2] && enable_rise == 0) enable_rise = cycle;
  end
  if (avail_rise == 0 || enable_rise != avail_rise + 1) begin
    fail($sformatf("plane 2 came up in cycle %0d, enabled in %0d", avail_rise, enable_rise));
  end
  repeat (4) step();
  expect_read(INT_STATUS, 32'h80 | 32'h40 | 32'h10, "INT_STATUS after the down and up of plane 2");

  // Lanes coming up with PLANE_EN clear: no enable until the write
  clear_int_status();
  apb_write(PLANE_EN, 32'h7, 4'h1, error);
  request_down(3, 16'h0000);
  repeat (NP + 10) step();
  if (!s_plane_avail[3]) fail("stand-in: plane 3 not up again");
  if (cfg_plane_enable[3] !== 1'b0) fail("plane 3 enabled against PLANE_EN");
  expect_read(PLANE_STATUS, 32'h78, "PLANE_STATUS with plane 3 up, disabled and drained");
  apb_write(PLANE_EN, 32'hF, 4'h1, error);
  step();
  if (cfg_plane_enable !== 4'hF) fail("plane 3 not enabled in the cycle after PLANE_EN");

  // A down with PLANE_EN clear, and a down in the middle of a bring-up
  apb_write(PLANE_EN, 32'hE, 4'h1, error);
  request_down(0, 16'h0001);
  bring_up_percent = 100;
  repeat (NP / 2) step();
  request_down(0, 16'hFFFF);
  if (cfg_plane_enable[0] !== 1'b0) fail("plane 0 enabled against PLANE_EN");
  repeat (NP + 10) step();
  apb_write(PLANE_EN, 32'hF, 4'h1, error);
  step();
  if (cfg_plane_enable !== 4'hF) fail("plane 0 not enabled after its lanes came up");
endtask

// FATAL: a down of a plane in use, and not a down during bring-up or after
// a completed drain
task automatic test_die_fatal();
  bit error;
  bit [31:0] status;
  int polls;
  event_percent = 0;
  gap_max = 1;
  clear_int_status();

  // Planes came up enabled at the start, so they are in use
  down_quiet(0, 16'h0002);
  expect_read(INT_STATUS, 32'h50, "INT_STATUS after a down of a plane in use");
  if (irq !== 1'b1) fail("irq low with FATAL set");
  bring_up(0);

  // Enabled, then drained: a down after DRAINED reads 1 is not fatal
  apb_write(PLANE_EN, 32'hD, 4'h1, error);
  polls = 0;
  do begin
    apb_read(PLANE_STATUS, status, error);
    polls++;
  end while (!status[1] && polls < 20);
  if (!status[1]) fail("plane 1 did not drain");
  clear_int_status();
  down_quiet(1, 16'h0004);
  expect_read(INT_STATUS, 32'h40, "INT_STATUS after a down following a completed drain");

  // Down during bring-up with PLANE_EN set and some lanes up
  apb_write(PLANE_EN, 32'hF, 4'h1, error);
  clear_int_status();
  bring_up_percent = 100;
  repeat (NP / 2) step();
  if (cfg_plane_enable[1] !== 1'b0) fail("plane 1 enabled with half its lanes up");
  down_quiet(1, ALL_LANES);
  expect_read(INT_STATUS, 32'h40, "INT_STATUS after a down during bring-up");

  // The lanes up with PLANE_EN clear, so no rise: not in use
  apb_write(PLANE_EN, 32'hD, 4'h1, error);
  bring_up(1);
  clear_int_status();
  down_quiet(1, 16'h0001);
  expect_read(INT_STATUS, 32'h40, "INT_STATUS after a down of an up plane never enabled");
  bring_up(1);

  // Enabled, drain not complete: fatal
  apb_write(PLANE_EN, 32'hF, 4'h1, error);
  repeat (4) step();
  hold_ibuf_busy[0][1] = 1;
  apb_write(PLANE_EN, 32'hD, 4'h1, error);
  repeat (10) step();
  expect_read(PLANE_STATUS, 32'hD0, "PLANE_STATUS with plane 1 still busy");
  clear_int_status();
  down_quiet(1, 16'h0000);
  expect_read(INT_STATUS, 32'h10, "INT_STATUS after a down during a drain");
  hold_ibuf_busy[0][1] = 0;
  bring_up(1);

  // Drained, enabled again and so in use again: fatal
  apb_write(PLANE_EN, 32'hF, 4'h1, error);
  repeat (4) step();
  clear_int_status();
  down_quiet(1, 16'h0001);
  expect_read(INT_STATUS, 32'h50, "INT_STATUS after a down of a plane enabled again");
  bring_up(1);

  // A double-bit error in a stored header is fatal, in a cell body not
  clear_int_status();
  event_next = no_events();
  event_next.link_uncorr[3][0] = 1;
  step();
  repeat (4) step();
  expect_read(INT_STATUS, 32'h08, "INT_STATUS after a cell body error");
  event_next = no_events();
  event_next.link_fatal[2][NP-1] = 1;
  step();
  repeat (4) step();
  expect_read(INT_STATUS, 32'h18, "INT_STATUS after a stored header error");
  expect_read(ERRLOG0, 32'h0, "ERRLOG0 after replay buffer errors");
endtask

// LANE_UP shows the cycle before the access phase, LANE_DOWN holds the
// lanes that went down by a cause of their own, and LINKS_UP follows a
// whole plane coming up
task automatic test_die_lanes();
  apb_op op;
  bit error;
  bit [NP-1:0] lanes_before;
  int strobe_cycle;
  event_percent = 0;
  gap_max = 0;
  for (int plane = 0; plane < NK; plane++) begin
    expect_read(LANE_UP + 12'(4 * plane), 32'(ALL_LANES), "LANE_UP with every lane up");
    expect_read(LANE_DOWN + 12'(4 * plane), 32'h0, "LANE_DOWN before any down");
  end

  // Reads while lanes come up one a cycle, each against the lanes of its
  // setup phase
  down_quiet(3, 16'h0000);
  clear_int_status();
  bring_up_percent = 100;
  repeat (NP) begin
    op = no_events();
    op.address = LANE_UP + 12'hC;
    apb_queue.push_back(op);
    gap_left = 0;
    step();
    lanes_before = s_lane_up[3*NP+:NP];
    while (!op.done) step();
    if (op.read_data !== 32'(lanes_before)) begin
      fail($sformatf("LANE_UP[3] read %h, lanes in its setup phase %h", op.read_data, lanes_before
           ));
    end
  end
  repeat (6) step();
  expect_read(INT_STATUS, 32'h80, "INT_STATUS after plane 3 came up");

  // Lanes down by their own cause
  down_quiet(1, 16'h0005);
  expect_read(LANE_DOWN + 12'h4, 32'h5, "LANE_DOWN[1] after two lanes went down");
  expect_read(LANE_UP + 12'h4, 32'h0, "LANE_UP[1] after the down");
  expect_read(LANE_DOWN, 32'h0, "LANE_DOWN[0] after a down of plane 1");
  apb_write(LANE_DOWN + 12'h4, 32'h1, 4'h2, error);
  expect_read(LANE_DOWN + 12'h4, 32'h5, "LANE_DOWN[1] after a write with its lane off");
  apb_write(LANE_DOWN + 12'h4, 32'hFFFF_0001, 4'hF, error);
  expect_read(LANE_DOWN + 12'h4, 32'h4, "LANE_DOWN[1] after clearing bit 0");
  expect_write_error(LANE_UP + 12'h4, 32'h0, 4'hF, 1, "LANE_UP is read only");
  if (NP > 8) begin
    down_quiet(2, 16'h8001);
    expect_read(LANE_DOWN + 12'h8, 32'h8001, "LANE_DOWN[2] in both bytes");
    apb_write(LANE_DOWN + 12'h8, 32'h8001, 4'h2, error);
    expect_read(LANE_DOWN + 12'h8, 32'h0001, "LANE_DOWN[2] after clearing the upper byte");
    bring_up(2);
  end

  // A clear in the cycle the same lane's down reaches the register: the
  // down stays. The strobe comes two cycles ahead of the access phase.
  bring_up(1);
  apb_write(LANE_DOWN + 12'h4, 32'hFFFF, 4'h3, error);
  expect_read(LANE_DOWN + 12'h4, 32'h0, "LANE_DOWN[1] cleared");
  down_request[1]   = NP'(16'h0002);
  down_requested[1] = 1;
  step();
  step();
  strobe_cycle = cycle;
  if (s_link_down[NP+1] !== 1'b1) fail("stand-in: no down strobe on lane (1, 1)");
  op = no_events();
  op.write = 1;
  op.address = LANE_DOWN + 12'h4;
  op.data = 32'h2;
  op.strobe = 4'h1;
  apb_queue.push_back(op);
  gap_left = 0;
  while (!op.done) step();
  if (op.done_cycle != strobe_cycle + 2) fail("clear of LANE_DOWN not two cycles after the strobe");
  expect_read(LANE_DOWN + 12'h4, 32'h2, "LANE_DOWN[1] cleared in the cycle of its down");
  bring_up(1);
endtask

// Link counters: every event of a cycle, per plane, clear and read
// meeting an event, saturation
task automatic test_die_counters();
  apb_op op;
  bit error;
  bit [31:0] expected[4][4];
  event_percent = 0;
  gap_max = 1;
  foreach (expected[plane, kind]) expected[plane][kind] = 0;

  // Strobes of known counts, up to every lane of a plane in one cycle
  for (int round = 0; round < 6; round++) begin
    for (int plane = 0; plane < NK; plane++) begin
      for (int kind = 0; kind < 3; kind++) begin
        bit [15:0] lanes = (round == 0) ? ALL_LANES : (16'($urandom()) & ALL_LANES);
        event_next = link_events(plane, kind, lanes);
        expected[plane][kind] += $countones(lanes);
        step();
      end
    end
  end
  request_down(2, 16'h0003 & ALL_LANES);
  expected[2][LINK_DOWN] += (NP > 1) ? 2 : 1;
  repeat (4) step();
  for (int plane = 0; plane < NK; plane++) begin
    for (int kind = 0; kind < 4; kind++) begin
      expect_read(link_counter(plane, kind), expected[plane][kind], "link counter");
    end
  end
  bring_up(2);

  // A read returns the value before the events that reach the counter in
  // its access phase, and a clearing write keeps them
  for (int kind = 0; kind < 3; kind++) begin
    int plane = kind % NK;
    event_next = link_events(plane, kind, ALL_LANES);
    step();
    op = no_events();
    op.address = link_counter(plane, kind);
    apb_queue.push_back(op);
    gap_left = 0;
    while (!op.done) step();
    if (op.read_data !== expected[plane][kind]) begin
      fail($sformatf(
           "counter %h read %h with events in its access phase, expected %h",
           op.address,
           op.read_data,
           expected[plane][kind]
           ));
    end
    expected[plane][kind] += $countones(ALL_LANES);
    expect_read(op.address, expected[plane][kind], "counter after a read with events");

    event_next = link_events(plane, kind, 16'h0005 & ALL_LANES);
    step();
    op = no_events();
    op.write = 1;
    op.address = link_counter(plane, kind);
    op.data = $urandom();
    op.strobe = 4'($urandom());
    apb_queue.push_back(op);
    gap_left = 0;
    while (!op.done) step();
    expected[plane][kind] = $countones(16'h0005 & ALL_LANES);
    expect_read(op.address, expected[plane][kind], "counter cleared in the cycle of events");
  end

  // Saturation and the carry out of the low bits, from loaded counters
`ifdef LPPS_CSR_TB_DIE_BUILD
  dut.g_link.u_link.g_plane[0].g_kind[LINK_CRC].u_counter.count_reg = 32'hFFFF_FFF8;
  dut.g_link.u_link.g_plane[1].g_kind[LINK_NAK].u_counter.count_reg = 32'h0000_003E;
  dut.g_link.u_link.g_plane[NK-1].g_kind[LINK_REPLAY].u_counter.count_reg = 32'h7FFF_FFFF;
`endif
  model.link_count[0][LINK_CRC] = 32'hFFFF_FFF8;
  model.link_count[1][LINK_NAK] = 32'h0000_003E;
  model.link_count[NK-1][LINK_REPLAY] = 32'h7FFF_FFFF;
  repeat (2) begin
    op = no_events();
    op.link_crc[0] = ALL_LANES;
    op.link_nak[1] = ALL_LANES;
    op.link_replay[NK-1] = ALL_LANES;
    event_next = op;
    step();
  end
  repeat (4) step();
  expect_read(link_counter(0, LINK_CRC), 32'hFFFF_FFFF, "CRC_ERR_COUNT saturated");
  expect_read(link_counter(1, LINK_NAK), 32'h3E + 2 * $countones(ALL_LANES),
              "NAK_COUNT past its low bits");
  expect_read(link_counter(NK - 1, LINK_REPLAY), 32'h7FFF_FFFF + 2 * $countones(ALL_LANES),
              "REPLAY_COUNT past bit 30");
  event_next = link_events(0, LINK_CRC, 16'h0001);
  step();
  op = no_events();
  op.write = 1;
  op.address = link_counter(0, LINK_CRC);
  apb_queue.push_back(op);
  gap_left = 0;
  while (!op.done) step();
  expect_read(op.address, 32'h1, "saturated CRC_ERR_COUNT cleared with an event");
endtask

// Replay buffer errors in the memory error counters, added to the core's
// own errors of the same cycles, and saturation
task automatic test_die_ecc();
  apb_op op;
  bit [31:0] corr_expected;
  bit [31:0] uncorr_expected;
  event_percent = 0;
  gap_max = 1;
  clear_int_status();

  // Every lane and every core source at once
  op = no_events();
  for (int plane = 0; plane < NK; plane++) begin
    op.link_corr[plane]   = ALL_LANES;
    op.link_uncorr[plane] = ALL_LANES;
    op.link_fatal[plane]  = ALL_LANES;
  end
  for (int port = 0; port < NP; port++) begin
    op.ibuf_corr[port] = 2'b11;
    op.ebuf_corr[port] = 2'b11;
    op.eseq_corr[port] = 1;
  end
  event_next = op;
  step();
  repeat (4) step();
  corr_expected   = 5 * NP + NK * NP;
  uncorr_expected = 2 * NK * NP;
  expect_read(ECC_CORR_COUNT, corr_expected, "ECC_CORR_COUNT after every source at once");
  expect_read(ECC_UNCORR_COUNT, uncorr_expected, "ECC_UNCORR_COUNT after every lane at once");
  expect_read(INT_STATUS, 32'h1C, "INT_STATUS after replay buffer errors");
  expect_read(ERRLOG0, 32'h0, "ERRLOG0 after replay buffer errors alone");

  // A clear meeting link errors, then saturation
  event_next = no_events();
  event_next.link_corr[1][0] = 1;
  step();
  op = no_events();
  op.write = 1;
  op.address = ECC_CORR_COUNT;
  apb_queue.push_back(op);
  gap_left = 0;
  while (!op.done) step();
  expect_read(ECC_CORR_COUNT, 32'h1, "ECC_CORR_COUNT cleared in the cycle of a replay error");
`ifdef LPPS_CSR_TB_DIE_BUILD
  $assertoff(0, dut.u_csr_chk.a_ecc_counters);
  dut.u_counters.u_ecc_corr.count_reg = 32'hFFFF_FFD0;
`endif
  model.ecc_corr_count = 32'hFFFF_FFD0;
  step();
  step();
  $asserton(0, dut.u_csr_chk.a_ecc_counters);
  op = no_events();
  for (int plane = 0; plane < NK; plane++) op.link_corr[plane] = ALL_LANES;
  event_next = op;
  step();
  repeat (4) step();
  expect_read(ECC_CORR_COUNT, (NK * NP >= 48) ? 32'hFFFF_FFFF : 32'hFFFF_FFD0 + NK * NP,
              "ECC_CORR_COUNT at its top");
endtask

// Reset: enables clear from the first cycle, lanes down, and the access
// rules of the first cycle after reset
task automatic test_die_reset();
  apb_op op;
  event_percent = 0;
  gap_max = 0;
  if (cfg_plane_enable !== 4'hF) fail("planes not enabled before the reset");
  bring_up_percent = 0;
  reset_left = 2;
  step();
  step();
  op = no_events();
  op.address = PLANE_STATUS;
  apb_queue.push_back(op);
  step();
  if (cfg_plane_enable !== 4'h0) fail("planes enabled in the first cycle after reset");
  if (cycles_out_of_reset != 1 || !s_apb_psel || s_apb_penable) begin
    fail("setup phase not in the first cycle after reset");
  end
  step();
  if (!op.done || op.done_after_reset != 2 || op.read_data !== 32'h0) begin
    fail($sformatf(
         "PLANE_STATUS set up in the first cycle after reset: %h, done %0d",
         op.read_data,
         op.done_after_reset
         ));
  end
  expect_read(LANE_UP, 32'h0, "LANE_UP after reset");
  expect_read(INT_ENABLE, 32'h7B, "INT_ENABLE after reset");
  expect_read(INT_STATUS, 32'h0, "INT_STATUS after reset");

  // A down in the first bring-up after reset is not fatal
  bring_up_percent = 100;
  repeat (NP / 2) step();
  down_quiet(0, ALL_LANES);
  expect_read(INT_STATUS, 32'h40, "INT_STATUS after a down in the first bring-up");
  clear_int_status();
  bring_up_percent = 100;
  repeat (NP + 8) step();
  expect_read(PLANE_STATUS, 32'(((1 << NK) - 1) << 4), "PLANE_STATUS after bring-up");
  expect_read(INT_STATUS, 32'h80, "INT_STATUS after bring-up");
endtask

// Link strobes, downs and bring-ups at random with the rest of the random test
task automatic test_die_random();
  link_percent = 3;
  fork
    begin
      test_random();
    end
    begin
      forever begin
        @(negedge clk);
        if ($urandom_range(999) < 4) begin
          int plane = $urandom_range(NK - 1);
          down_request[plane]   = NP'($urandom());
          down_requested[plane] = 1;
        end
        bring_up_percent = $urandom_range(20, 100);
      end
    end
  join_any
  disable fork;
endtask
