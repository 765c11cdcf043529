// Tests of the die build, included in lpps_die_tb after the shared tests

// What a test allows at its end
bit die_downs_allowed;

// Lane pairs up before the test's traffic, unless it starts from the first cycle after reset
task automatic die_start();
  $display(
      "figure: channel latency %0d to %0d cycles%s, plane die clock phases %.3f %.3f %.3f %.3f ns",
      min_latency(), max_latency(), (lat_setting > 0) ? "" : " (spread over the lanes)",
      plane_phase[0], plane_phase[1], plane_phase[2%NUM_PLANES], plane_phase[3%NUM_PLANES]);
  if (error_rate > 0.0) $display("figure: frame error rate %.1e on every lane", error_rate);
  if ($test$plusargs("FROM_RESET")) return;
  wait_planes('1, 5000, "bring-up after reset");
  expect_lanes_up("after bring-up");
  clear_link_counters();
endtask

// Link registers of both dies against the PHY models
task automatic die_finish();
  longint port_total[4];
  longint plane_total[4];
  longint flips[2];

  // Errors stop before the counters are read, so every hit frame is counted by then
  foreach (phy_error_rate[d, l]) phy_error_rate[d][l] = 0.0;
  wait_cycles(300);
  expect_lanes_up("at the end");
  read_link_counters();
  foreach (port_total[k]) begin
    port_total[k]  = 0;
    plane_total[k] = 0;
  end
  flips = '{0, 0};
  for (int p = 0; p < NUM_PLANES; p++) begin
    longint to_port;
    to_port = 0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      int lane;
      lane = p * NUM_PORTS + i;
      to_port += flips_since_clear(TO_PORT, lane);
      flips[TO_PLANE] += flips_since_clear(TO_PLANE, lane);
      for (int k = 0; k < 4; k++) plane_total[k] += plane_link[k][p][i];
      if (!die_downs_allowed) begin
        if (plane_link[LINK_DOWN][p][i] != 0)
          env.fail($sformatf("plane die %0d: DOWN_COUNT[%0d] %0d", p, i, plane_link[LINK_DOWN][p][i]
                   ));
        if (plane_link[LINK_CRC][p][i] > flips_since_clear(TO_PLANE, lane))
          env.fail($sformatf(
                   "plane die %0d: CRC_ERR_COUNT[%0d] %0d with %0d frames hit",
                   p,
                   i,
                   plane_link[LINK_CRC][p][i],
                   flips_since_clear(
                       TO_PLANE, lane
                   )
                   ));
        if (plane_link[LINK_NAK][p][i] > plane_link[LINK_CRC][p][i])
          env.fail($sformatf(
                   "plane die %0d: NAK_COUNT[%0d] %0d above its CRC_ERR_COUNT %0d",
                   p,
                   i,
                   plane_link[LINK_NAK][p][i],
                   plane_link[LINK_CRC][p][i]
                   ));
      end
    end
    flips[TO_PORT] += to_port;
    for (int k = 0; k < 4; k++) port_total[k] += port_link[k][p];
    if (!die_downs_allowed) begin
      if (port_link[LINK_DOWN][p] != 0)
        env.fail($sformatf("port die: DOWN_COUNT[%0d] %0d", p, port_link[LINK_DOWN][p]));
      if (port_link[LINK_CRC][p] > to_port)
        env.fail($sformatf(
                 "port die: CRC_ERR_COUNT[%0d] %0d with %0d frames hit",
                 p,
                 port_link[LINK_CRC][p],
                 to_port
                 ));
      if (port_link[LINK_NAK][p] > port_link[LINK_CRC][p])
        env.fail($sformatf(
                 "port die: NAK_COUNT[%0d] %0d above its CRC_ERR_COUNT %0d",
                 p,
                 port_link[LINK_NAK][p],
                 port_link[LINK_CRC][p]
                 ));
    end
  end
  if ($test$plusargs("LINK_DETAIL")) begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      $display("link: port die plane %0d: CRC %0d NAK %0d replay %0d down %0d", p, port_link[0][p],
               port_link[1][p], port_link[2][p], port_link[3][p]);
      for (int i = 0; i < NUM_PORTS; i++)
      $display(
          "link: plane die %0d lane %0d: hits in %0d out %0d, CRC %0d NAK %0d replay %0d down %0d",
          p,
          i,
          flips_since_clear(
              TO_PLANE, p * NUM_PORTS + i
          ),
          flips_since_clear(
              TO_PORT, p * NUM_PORTS + i
          ),
          plane_link[0][p][i],
          plane_link[1][p][i],
          plane_link[2][p][i],
          plane_link[3][p][i]
      );
    end
  end
  if (frame_check) begin
    expect_bad_frames(-1, -1, 0, -1, 0, "to the end of the test");
    $display("figure: %0d frames checked against their CRC at the receive pins",
             frames_checked_total());
  end
  $display("figure: frames hit toward the planes %0d, toward the port die %0d", flips[TO_PLANE],
           flips[TO_PORT]);
  $display("figure: port die CRC errors %0d, NAKs %0d, replays %0d, downs %0d", port_total[0],
           port_total[1], port_total[2], port_total[3]);
  $display("figure: plane dies CRC errors %0d, NAKs %0d, replays %0d, downs %0d", plane_total[0],
           plane_total[1], plane_total[2], plane_total[3]);

  // Under a frame error rate both directions must have seen errors and replayed
  if (error_rate > 0.0 && !die_downs_allowed) begin
    if (flips[TO_PLANE] == 0 || flips[TO_PORT] == 0)
      env.fail("the PHY models hit no frame under a frame error rate");
    if (plane_total[LINK_CRC] == 0 || port_total[LINK_CRC] == 0)
      env.fail("no CRC error counted under a frame error rate");
    if (plane_total[LINK_REPLAY] == 0 || port_total[LINK_REPLAY] == 0)
      env.fail("no replay counted under a frame error rate");
  end
endtask

// Lanes that must go up once and stay up, with traffic (DL-1)
task automatic test_die_bringup();
  logic [31:0] data;
  bit slverr;
  foreach (enable_rises[p])
    if (enable_rises[p] != 1 || enable_falls[p] != 0)
      env.fail($sformatf(
               "plane %0d: effective enable rose %0d and fell %0d times in bring-up",
               p,
               enable_rises[p],
               enable_falls[p]
               ));
  random_setup(run_load, 0);
  wait_cycles(run_cycles);
  foreach (enable_rises[p])
    if (enable_rises[p] != 1 || enable_falls[p] != 0)
      env.fail($sformatf(
               "plane %0d: effective enable rose %0d and fell %0d times",
               p,
               enable_rises[p],
               enable_falls[p]
               ));
  apb_read(ADDR_INT_STATUS, data);
  if (data[6] !== 1'b0 || data[4] !== 1'b0 || data[7] !== 1'b1)
    env.fail($sformatf("port die INT_STATUS %h after bring-up, expected LINKS_UP alone", data));
  for (int p = 0; p < NUM_PLANES; p++) begin
    plane_expect(p, PD_LANE_DOWN, 0, "LANE_DOWN after bring-up");
    plane_read(p, PD_INT_STATUS, data, slverr);
    if (data[0] !== 1'b0 || data[1] !== 1'b1 || data[4] !== 1'b0)
      env.fail($sformatf("plane die %0d: INT_STATUS %h after bring-up", p, data));
  end
  for (int p = 0; p < NUM_PLANES; p++)
    apb_expect(ADDR_LANE_DOWN + 4 * p, 0, $sformatf("LANE_DOWN[%0d] after bring-up", p));
endtask

// One corrupted cell frame in each direction: one CRC error, one NAK, one replay (DL-2)
task automatic one_error(int direction, int lane);
  longint start;
  int p, i;
  p = lane / NUM_PORTS;
  i = lane % NUM_PORTS;
  clear_link_counters();
  phy_hit_requests[direction][lane]++;
  start = env.cycle;
  while (phy_hits_done[direction][lane] < phy_hit_requests[direction][lane] &&
         env.cycle - start < 20000)
    @(ticked);
  if (phy_hits_done[direction][lane] < phy_hit_requests[direction][lane]) begin
    env.fail($sformatf("%s carried no cell frame to hit", lane_name(direction, lane)));
    return;
  end
  $display("figure: cell frame hit on %s (latency %0d) in cycle %0d", lane_name(direction, lane),
           phy_latency[direction][lane], env.cycle);
  wait_cycles(400);
  read_link_counters();
  foreach (plane_link[k, q, j]) begin
    longint expected;
    expected = 0;
    if (q == p && j == i) begin
      if (direction == TO_PLANE && (k == LINK_CRC || k == LINK_NAK)) expected = 1;
      if (direction == TO_PORT && k == LINK_REPLAY) expected = 1;
    end
    if (plane_link[k][q][j] != expected)
      env.fail($sformatf(
               "plane die %0d: %s[%0d] %0d after one error on %s, expected %0d",
               q,
               LINK_NAMES[k],
               j,
               plane_link[k][q][j],
               lane_name(
                   direction, lane
               ),
               expected
               ));
  end
  foreach (port_link[k, q]) begin
    longint expected;
    expected = 0;
    if (q == p) begin
      if (direction == TO_PORT && (k == LINK_CRC || k == LINK_NAK)) expected = 1;
      if (direction == TO_PLANE && k == LINK_REPLAY) expected = 1;
    end
    if (port_link[k][q] != expected)
      env.fail($sformatf(
               "port die: %s[%0d] %0d after one error on %s, expected %0d",
               LINK_NAMES[k],
               q,
               port_link[k][q],
               lane_name(
                   direction, lane
               ),
               expected
               ));
  end
endtask

task automatic test_die_one_error();
  foreach (env.source[s]) start_traffic(s, 0.3, LEN_ONE);
  wait_cycles(500);
  one_error(TO_PLANE, 2 * NUM_PORTS + 1);
  one_error(TO_PORT, 1 * NUM_PORTS + NUM_PORTS - 1);
  one_error(TO_PLANE, 0);
  one_error(TO_PORT, 3 * NUM_PORTS);
  clear_link_counters();
endtask

// Counts of one event on one lane, as a range per kind: the receiving die counts CRC errors
// and NAKs on the lane and the transmitting die its replays. Every other counter stays 0, and
// neither die reports a down.
typedef struct {
  longint crc_min;
  longint crc_max;
  longint nak_min;
  longint nak_max;
  longint replay_min;
  longint replay_max;
} link_counts_t;

task automatic expect_link_counts(int direction, int lane, link_counts_t want, string what);
  logic [31:0] data;
  bit slverr;
  int p, i;
  p = lane / NUM_PORTS;
  i = lane % NUM_PORTS;
  read_link_counters();
  for (int k = 0; k < 4; k++) begin
    for (int q = 0; q < NUM_PLANES; q++) begin
      longint low, high, seen;
      bit receiving;

      // Plane die lane
      for (int j = 0; j < NUM_PORTS; j++) begin
        low = 0;
        high = 0;
        receiving = (direction == TO_PLANE);
        if (q == p && j == i) begin
          if (receiving && k == LINK_CRC) {low, high} = {want.crc_min, want.crc_max};
          if (receiving && k == LINK_NAK) {low, high} = {want.nak_min, want.nak_max};
          if (!receiving && k == LINK_REPLAY) {low, high} = {want.replay_min, want.replay_max};
        end
        seen = plane_link[k][q][j];
        if (seen < low || seen > high)
          env.fail($sformatf(
                   "plane die %0d: %s[%0d] %0d after %s on %s, expected %0d to %0d",
                   q,
                   LINK_NAMES[k],
                   j,
                   seen,
                   what,
                   lane_name(
                       direction, lane
                   ),
                   low,
                   high
                   ));
      end

      // Port die plane
      low = 0;
      high = 0;
      receiving = (direction == TO_PORT);
      if (q == p) begin
        if (receiving && k == LINK_CRC) {low, high} = {want.crc_min, want.crc_max};
        if (receiving && k == LINK_NAK) {low, high} = {want.nak_min, want.nak_max};
        if (!receiving && k == LINK_REPLAY) {low, high} = {want.replay_min, want.replay_max};
      end
      seen = port_link[k][q];
      if (seen < low || seen > high)
        env.fail($sformatf(
                 "port die: %s[%0d] %0d after %s on %s, expected %0d to %0d",
                 LINK_NAMES[k],
                 q,
                 seen,
                 what,
                 lane_name(
                     direction, lane
                 ),
                 low,
                 high
                 ));
    end
  end
  $display("figure: %s on %s (latency %0d): CRC errors %0d, NAKs %0d, replays %0d", what,
           lane_name(direction, lane), phy_latency[direction][lane],
           (direction == TO_PLANE) ? plane_link[LINK_CRC][p][i] : port_link[LINK_CRC][p],
           (direction == TO_PLANE) ? plane_link[LINK_NAK][p][i] : port_link[LINK_NAK][p],
           (direction == TO_PLANE) ? port_link[LINK_REPLAY][p] : plane_link[LINK_REPLAY][p][i]);

  apb_expect(ADDR_ERRLOG0, 0, $sformatf("ERRLOG0 after %s", what));
  apb_read(ADDR_INT_STATUS, data);
  if (data[6] !== 1'b0 || data[4] !== 1'b0)
    env.fail($sformatf(
             "port die: INT_STATUS %h after %s, expected no LINK_DOWN or FATAL", data, what));
  for (int q = 0; q < NUM_PLANES; q++) begin
    plane_read(q, PD_INT_STATUS, data, slverr);
    if (data[0] !== 1'b0 || data[4] !== 1'b0)
      env.fail($sformatf("plane die %0d: INT_STATUS %h after %s", q, data, what));
  end
endtask

function automatic bit phy_pending(int direction, int lane, bit drops);
  if (drops) return phy_drops_done[direction][lane] < phy_drop_requests[direction][lane];
  return phy_hits_done[direction][lane] < phy_hit_requests[direction][lane];
endfunction

// Waits until the PHY model of a lane has taken every requested drop, or every requested hit
task automatic wait_phy(int direction, int lane, bit drops, string what);
  longint start;
  start = env.cycle;
  while (phy_pending(direction, lane, drops) && env.cycle - start < 20000) @(ticked);
  if (phy_pending(direction, lane, drops))
    env.fail($sformatf("%s: %s carried no cell frame", what, lane_name(direction, lane)));
endtask

// One cell frame lost on a lane from flit `from` on. A frame lost whole leaves a gap that the
// receiver cannot see, so the replay comes from the next cell frame's NAK or from the timer,
// and both can happen for one loss. A frame cut short is not good, which is a NAK at once.
task automatic lose_frame(int direction, int lane, int from);
  link_counts_t want;
  string what;
  what = (from == 0) ? "a cell frame lost" : $sformatf("a cell frame cut after flit %0d", from - 1);
  clear_link_counters();
  phy_drop_from[direction][lane] = from;
  phy_drop_requests[direction][lane]++;
  wait_phy(direction, lane, 1, what);
  wait_cycles(400);
  if (from == 0) want = '{0, 0, 0, 1, 1, 2};
  else want = '{0, 1, 1, 1, 1, 1};
  expect_link_counts(direction, lane, want, what);
endtask

task automatic test_die_frame_drops();
  foreach (env.source[s]) start_traffic(s, 0.3, LEN_MIX);
  wait_cycles(500);
  lose_frame(TO_PLANE, 2 * NUM_PORTS + 1, 0);
  lose_frame(TO_PORT, 1 * NUM_PORTS + NUM_PORTS - 1, 0);
  lose_frame(TO_PLANE, 3 * NUM_PORTS, 2);
  lose_frame(TO_PORT, 0, 2);
  lose_frame(TO_PLANE, NUM_PORTS + 2 % NUM_PORTS, 1);
  lose_frame(TO_PORT, 3 * NUM_PORTS + 1, 3);
  clear_link_counters();
endtask

// A burst of hit frames on one lane from a cell frame on. Every frame of it is a CRC error of
// its own, the episode costs one NAK, and a replay that falls into the burst is covered by the
// timer, within the replay limit.
task automatic frame_burst(int direction, int lane, int length);
  link_counts_t want;
  string what;
  longint hit;
  what = $sformatf("a burst of %0d hit frames", length);
  clear_link_counters();
  phy_burst_length[direction][lane] = length;
  phy_hit_requests[direction][lane]++;
  wait_phy(direction, lane, 0, what);
  wait_cycles(4 * length + 600);
  hit = flips_since_clear(direction, lane);
  if (hit != length) env.fail($sformatf("%s: the PHY model hit %0d frames", what, hit));
  want = '{hit, hit, 1, 1, 1, 3};
  expect_link_counts(direction, lane, want, what);
  phy_burst_length[direction][lane] = 1;
endtask

task automatic test_die_frame_burst();
  int length;
  if (!$value$plusargs("BURST=%d", length)) length = 6;
  foreach (env.source[s]) start_traffic(s, 0.5, LEN_MIX);
  wait_cycles(500);
  frame_burst(TO_PLANE, 1 * NUM_PORTS + 1, length);
  frame_burst(TO_PORT, 2 * NUM_PORTS, length);
  frame_burst(TO_PLANE, 3 * NUM_PORTS + NUM_PORTS - 1, length);
  frame_burst(TO_PORT, NUM_PORTS - 1, length);
  clear_link_counters();
endtask

// The port die reset alone in traffic; the plane dies flush and the lanes come back (DL-3)
task automatic test_die_port_reset();
  longint start;
  random_setup(0.6, 0);
  wait_cycles(2000 + $urandom_range(300));
  plane_follow_port = 0;
  clear_enable_history();
  env.request_reset(6);
  while (env.rst_now) @(ticked);
  while (!env.rst_now) @(ticked);
  start = env.cycle;
  $display("figure: port die reset alone released in cycle %0d with traffic", start);
  wait_planes('1, 5000, "return after the port die reset");
  foreach (enable_rises[p])
    if (enable_rises[p] != 1 || enable_falls[p] != 0)
      env.fail($sformatf(
               "plane %0d: effective enable rose %0d and fell %0d times after the reset",
               p,
               enable_rises[p],
               enable_falls[p]
               ));
  wait_cycles(run_cycles);
  die_downs_allowed = 1;
endtask

// Drain of plane 2 with unequal lane latencies, then its die reset alone (DL-4)
task automatic drain_plane(int plane, output longint drained_at, input int enables = 'hF);
  logic [31:0] data;
  longint start;
  apb_write(ADDR_PLANE_EN, enables & ~(1 << plane));
  start = env.cycle;
  data  = 0;
  while (data[plane] == 0 && env.cycle - start < 20000) apb_read(ADDR_PLANE_STATUS, data);
  drained_at = env.cycle;
  $display("figure: plane %0d drained %0d cycles after its enable was cleared", plane,
           env.cycle - start);
  if (data[plane] !== 1'b1 || data[4+plane] !== 1'b0)
    env.fail($sformatf("PLANE_STATUS %h with plane %0d disabled", data, plane));
endtask

task automatic reset_plane_die(int plane, int cycles);
  plane_hold[plane] = 1;
  wait_cycles(cycles);
  plane_hold[plane] = 0;
  while (plane_rst_n[plane] !== 1'b1) @(ticked);
endtask

task automatic test_die_drain_reset();
  logic [31:0] data;
  longint drained_at, released;
  foreach (env.source[s]) begin
    uniform_classes(s);
    start_traffic(s, run_load, LEN_MIX);
  end
  wait_cycles(2000);
  drain_plane(2, drained_at);

  // The plane die of a drained, disabled plane may be reset alone
  clear_enable_history();
  reset_plane_die(2, 10);
  released = env.cycle;
  wait_cycles(400);
  apb_read(ADDR_INT_STATUS, data);
  if (data[4] !== 1'b0)
    env.fail($sformatf("FATAL after the reset of drained plane die 2 (%h)", data));
  apb_write(ADDR_PLANE_EN, 'hF);
  wait_planes('1, 5000, "plane 2 back after its die reset");
  if (enable_falls[2] != 0 || enable_rises[2] != 1)
    env.fail(
        $sformatf(
        "plane 2: effective enable rose %0d and fell %0d times", enable_rises[2], enable_falls[2]));
  $display("figure: plane die 2 reset alone, plane back in use %0d cycles after its release",
           enable_changed[2] - released);
  wait_cycles(3000);
  apb_read(ADDR_INT_STATUS, data);
  if (data[4] !== 1'b0) env.fail($sformatf("FATAL after plane 2 returned (%h)", data));
  die_downs_allowed = 1;
endtask

// Traffic from the first cycle after reset with one plane die held in reset, then a
// re-enable written before the lanes of a reset plane die are back (DL-5)
task automatic test_die_held_plane();
  logic [31:0] data;
  longint drained_at, released, written;
  foreach (env.source[s]) begin
    uniform_classes(s);
    start_traffic(s, run_load, LEN_MIX);
  end
  while (env.cycle < 3000) begin
    if (env.plane_enable[2] !== 1'b0)
      env.fail("plane 2 in use on the port die while its die is held in reset");
    @(ticked);
  end
  plane_hold[2] = 0;
  wait_planes('1, 5000, "plane die 2 released");
  wait_cycles(2000);

  // Re-enable written after the port die saw the lanes of a reset plane die go down, and
  // before they are back
  drain_plane(1, drained_at);
  clear_enable_history();
  reset_plane_die(1, 10);
  released = env.cycle;
  data = LANE_MASK;
  while (data != 0 && env.cycle - released < 2000) apb_read(ADDR_LANE_UP + 4, data);
  if (data != 0) env.fail($sformatf("port die LANE_UP[1] %h after plane die 1 was reset", data));
  apb_write(ADDR_PLANE_EN, 'hF);
  written = env.cycle;
  while (env.plane_enable[1] !== 1'b1 && env.cycle - released < 5000) @(ticked);
  if (env.plane_enable[1] !== 1'b1) env.fail("plane 1 never came back after its die reset");
  else if (env.cycle - released < 64)
    env.fail($sformatf(
             "plane 1 in use %0d cycles after its die left reset, inside the quiet time",
             env.cycle - released
             ));
  if (enable_rises[1] != 1 || enable_falls[1] != 0)
    env.fail(
        $sformatf(
        "plane 1: effective enable rose %0d and fell %0d times", enable_rises[1], enable_falls[1]));
  $display(
      "figure: PLANE_EN written %0d cycles after plane die 1 left reset, plane in use %0d cycles after the write",
      written - released, env.cycle - written);
  wait_cycles(3000);
  apb_read(ADDR_INT_STATUS, data);
  if (data[4] !== 1'b0) env.fail($sformatf("FATAL in the held-plane test (%h)", data));
  die_downs_allowed = 1;
endtask

// A plane die reset alone while its plane is in use: fatal status and interrupt
task automatic test_die_plane_fatal();
  logic [31:0] data;
  longint start;
  random_setup(0.5, 0);
  wait_cycles(2000);
  $assertoff(0, dut);
  env.muted = 1;
  reset_plane_die(1, 10);
  start = env.cycle;
  data  = 0;
  while (data[4] !== 1'b1 && env.cycle - start < 3000) apb_read(ADDR_INT_STATUS, data);
  $display("figure: port die INT_STATUS %h %0d cycles after plane die 1 left reset in use", data,
           env.cycle - start);
  if (data[4] !== 1'b1) test_fail("no FATAL after a plane die reset in use");
  if (data[6] !== 1'b1) test_fail("no LINK_DOWN after a plane die reset in use");
  if (irq !== 1'b1) test_fail("irq low with FATAL");
  apb_read(ADDR_LANE_DOWN + 4, data);
  if (data == 0) test_fail("LANE_DOWN[1] empty after the plane die reset");
  wait_cycles(4 * `LPPS_LINK_TIMER);
  apb_read(ADDR_LANE_UP + 4, data);
  if (data != 0)
    test_fail($sformatf(
              "LANE_UP[1] %h after the plane die reset in use, expected the plane held down", data
              ));

  // Both dies reset, then traffic is checked again from the first cycle
  plane_follow_port = 1;
  env.request_reset(6);
  while (env.rst_now) @(ticked);
  while (!env.rst_now) @(ticked);
  env.muted = 0;
  $asserton(0, dut);
  $display("figure: %0d traffic checks muted between the plane die reset and the core reset",
           env.muted_count);
  env.muted_count = 0;
  wait_cycles(2);
  apb_expect(ADDR_INT_STATUS, 0, "after the reset that follows FATAL");
  wait_planes('1, 5000, "bring-up after the reset that follows FATAL");
  clear_link_counters();
  random_setup(0.5, 0);
  wait_cycles(3000);
endtask

// Registers of both dies, and a PHY down on a drained plane
task automatic test_die_registers();
  logic [31:0] data;
  bit slverr;
  longint drained_at;
  int lane;
  test_registers();
  apb_read(ADDR_BUILD, data);
  if (data[19] !== 1'b1) env.fail($sformatf("port die BUILD %h without bit 19", data));
  for (int p = 0; p < NUM_PLANES; p++) begin
    plane_expect(p, PD_ID, PD_ID_VALUE, "ID");
    plane_expect(p, PD_BUILD, NUM_PORTS | (p << 8) | (`LPPS_XP_CELLS_DIE << 12) | (1 << 24),
                 "BUILD");
    plane_expect(p, PD_STATUS, 'h5, "STATUS with every lane up and the plane empty");
    plane_expect(p, PD_INT_ENABLE, PD_INT_ENABLE_RESET, "INT_ENABLE");
    plane_expect(p, PD_INT_STATUS, 'h2, "INT_STATUS after bring-up");
    for (int a = PD_XP_ECC_CORR; a <= PD_REPLAY_ECC_FATAL; a += 4)
    plane_expect(p, a, 0, $sformatf("counter %03h", a));

    // Refused accesses read 0 and change nothing
    plane_write(p, PD_ID, 0, slverr);
    if (!slverr) env.fail($sformatf("plane die %0d: write to ID not refused", p));
    plane_write(p, PD_STATUS, 0, slverr);
    if (!slverr) env.fail($sformatf("plane die %0d: write to STATUS not refused", p));
    plane_read(p, 'h0FC, data, slverr);
    if (!slverr || data !== 0)
      env.fail($sformatf("plane die %0d: read outside the map gave %h, pslverr %0d", p, data, slverr
               ));
    plane_write(p, 'h200, 1, slverr);
    if (!slverr) env.fail($sformatf("plane die %0d: write outside the map not refused", p));

    // Interrupt follows INT_STATUS and INT_ENABLE
    if (plane_irq[p] !== 1'b0) env.fail($sformatf("plane die %0d: irq high after bring-up", p));
    plane_write(p, PD_INT_ENABLE, 'h1F, slverr);
    wait_cycles(3);
    if (plane_irq[p] !== 1'b1)
      env.fail($sformatf("plane die %0d: irq low with LANES_UP enabled", p));
    plane_write(p, PD_INT_STATUS, 'h2, slverr);
    wait_cycles(3);
    if (plane_irq[p] !== 1'b0) env.fail($sformatf("plane die %0d: irq high after the W1C", p));
    plane_expect(p, PD_INT_STATUS, 0, "INT_STATUS after the W1C");
    plane_write(p, PD_INT_ENABLE, PD_INT_ENABLE_RESET, slverr);
  end

  // A PHY down on a lane of drained plane 3: counted on both dies, not fatal, lanes back
  foreach (env.source[s]) start_traffic(s, 0.4, LEN_ONE);
  wait_cycles(500);
  clear_link_counters();
  drain_plane(NUM_PLANES - 1, drained_at);
  lane = (NUM_PLANES - 1) * NUM_PORTS + 1;
  phy_up[TO_PLANE][lane] = 0;
  wait_cycles(200);
  plane_read(NUM_PLANES - 1, PD_LANE_DOWN, data, slverr);
  if (data[1] !== 1'b1)
    env.fail($sformatf("plane die 3: LANE_DOWN %h after the PHY of lane 1 went down", data));
  plane_read(NUM_PLANES - 1, PD_INT_STATUS, data, slverr);
  if (data[0] !== 1'b1) env.fail($sformatf("plane die 3: INT_STATUS %h without LANE_DOWN", data));
  if (plane_irq[NUM_PLANES-1] !== 1'b1) env.fail("plane die 3: irq low with LANE_DOWN");
  apb_read(ADDR_INT_STATUS, data);
  if (data[6] !== 1'b1 || data[4] !== 1'b0)
    env.fail($sformatf("port die INT_STATUS %h after a down of a drained plane", data));
  apb_read(ADDR_LANE_UP + 4 * (NUM_PLANES - 1), data);
  if (data != 0) env.fail($sformatf("port die LANE_UP[3] %h with a PHY down", data));
  phy_up[TO_PLANE][lane] = 1;
  apb_write(ADDR_PLANE_EN, 'hF);
  wait_planes('1, 5000, "plane 3 after its PHY came back");
  read_link_counters();
  if (plane_link[LINK_DOWN][NUM_PLANES-1][1] != 1)
    env.fail(
        $sformatf(
        "plane die 3: DOWN_COUNT[1] %0d after one PHY down", plane_link[LINK_DOWN][NUM_PLANES-1][1]
        ));
  for (int i = 0; i < NUM_PORTS; i++)
    if (i != 1 && plane_link[LINK_DOWN][NUM_PLANES-1][i] != 0)
      env.fail($sformatf(
               "plane die 3: DOWN_COUNT[%0d] %0d, its lane went down with lane 1",
               i,
               plane_link[LINK_DOWN][NUM_PLANES-1][i]
               ));
  apb_read(ADDR_LANE_DOWN + 4 * (NUM_PLANES - 1), data);
  $display(
      "figure: after one PHY down on lane 1 of plane 3 the port die counts %0d downs, LANE_DOWN[3] %h",
      port_link[LINK_DOWN][NUM_PLANES-1], data);

  // More than one lane may count a down of its own: the plane die's lanes can start their
  // inits at different frame boundaries, so two of them can arrive in one cycle
  if (port_link[LINK_DOWN][NUM_PLANES-1] == 0 || $countones(
          data
      ) == 0 || port_link[LINK_DOWN][NUM_PLANES-1] != $countones(
          data
      ))
    env.fail($sformatf(
             "port die: DOWN_COUNT[3] %0d and LANE_DOWN[3] %h after the plane's down",
             port_link[LINK_DOWN][NUM_PLANES-1],
             data
             ));
  apb_write(ADDR_INT_STATUS, 'hC0);
  for (int p = 0; p < NUM_PLANES; p++) begin
    apb_write(ADDR_LANE_DOWN + 4 * p, LANE_MASK);
    apb_expect(ADDR_LANE_DOWN + 4 * p, 0, "LANE_DOWN after its W1C");
    plane_write(p, PD_LANE_DOWN, 'hFFFF_FFFF, slverr);
    plane_write(p, PD_INT_STATUS, 'h1F, slverr);
    plane_expect(p, PD_LANE_DOWN, 0, "LANE_DOWN after its W1C");
  end
  clear_link_counters();
  wait_cycles(1000);
endtask

// One flow at full rate on plane 0 alone at a channel latency of 8: one cell per slot
task automatic test_die_plane_port();
  longint drained_at, start, cells, voq_sum, voq_min;
  // Class 0 admits up to eight times the free space, so the flow's VOQ stays backlogged
  set_class(0, 0, 7);
  for (int p = 1; p < NUM_PLANES; p++) drain_plane(p, drained_at, 'hF & ~((1 << p) - 2));
  for (int k = 0; k < 9000; k++) void'(send(0, 1, 0, 1));
  wait_cycles(1000);
  start   = env.cycle;
  cells   = 0;
  voq_sum = 0;
  voq_min = -1;
  while (env.cycle - start < 4000) begin
    @(ticked);
    if (env.pin_valid[0] === 1'b1 && env.pin_sop[0] === 1'b1) cells++;
    voq_sum += env.voq_cells;
    if (voq_min < 0 || env.voq_cells < voq_min) voq_min = env.voq_cells;
  end
  $display(
      "figure: one flow on plane 0 at latency %0d: %0d cells in %0d slots (%.4f per slot), VOQ mean %.1f and least %0d cells",
      max_latency(), cells, 1000, real'(cells) / 1000.0, real'(voq_sum) / 4000.0, voq_min);
  if (voq_min == 0)
    env.fail("the flow's VOQ ran empty, so the window does not measure the plane port");
  if (cells < 990) env.fail($sformatf("plane port carried %0d cells in 1000 slots", cells));
  wait_delivered(20000);
  apb_write(ADDR_PLANE_EN, 'hF);
  wait_planes('1, 5000, "planes back");
endtask

// Unloaded latency of single-cell packets, with the channel latency beside it
task automatic test_die_latency();
  int budget_die;
  env.stats.open_window(0);
  for (int k = 0; k < 64; k++) begin
    void'(send(k % NUM_PORTS, (k * 7 + 1) % NUM_PORTS, k % NUM_CLASSES, 1));
    wait_delivered(2000);
    wait_cycles(20);
  end
  budget_die = 48 + 2 * (max_latency() + 10);
  $display(
      "figure: die build unloaded latency mean %.1f max %0d cycles at channel latency %0d to %0d (single-die limit 48, die budget %0d)",
      real'(env.stats.latency_sum) / env.stats.latency_count, env.stats.latency_max, min_latency(),
      max_latency(), budget_die);
  if (env.stats.latency_max > budget_die)
    env.fail(
        $sformatf(
        "unloaded latency %0d cycles over the die budget of %0d", env.stats.latency_max, budget_die
        ));
endtask

// Uniform single cells with delivery judged and occupancy only printed, for runs under frame
// errors, where the stability rule belongs to the use case runs
task automatic test_die_load();
  longint warm, offered, delivered;
  longint windows[$];
  warm = run_cycles / 10;
  windows = '{run_cycles / 8, run_cycles / 4, run_cycles / 2, run_cycles};
  foreach (env.source[i]) begin
    env.source[i].set_dest_model(DEST_UNIFORM, 0.0, 0);
    start_traffic(i, run_load, LEN_ONE);
  end
  env.stats.set_voq_windows(env.cycle, windows);
  env.stats.open_window(env.cycle + warm, env.cycle + run_cycles);
  wait_cycles(run_cycles + SETTLE_CYCLES);
  offered   = env.stats.sum_offered();
  delivered = env.stats.sum_delivered();
  $display("figure: uniform single cells at load %.2f, run length %0d cycles", run_load,
           run_cycles);
  $display("figure: delivered/offered after %0d cycles of warm-up %.4f (%0d of %0d cells)", warm,
           ratio(delivered, offered), delivered, offered);
  if (ratio(delivered, offered) < 0.99) env.fail("delivered load below 99% of offered");
  void'(voq_growing(windows));
endtask

// Build without drain: traffic offered from the first cycle after reset while plane die 2 is
// held in reset, then the port die reset alone in traffic (DL-5)
task automatic test_die_ingress_hold();
  if (HAS_DRAIN) begin
    env.fail("die_ingress_hold needs a build without drain");
    return;
  end
  foreach (env.source[s]) begin
    uniform_classes(s);
    start_traffic(s, run_load, LEN_MIX);
  end
  while (env.cycle < 3000) begin
    if (env.plane_enable[2] !== 1'b0)
      env.fail("plane 2 in use on the port die while its die is held in reset");
    @(ticked);
  end
  if (!ingress_holding || hold_offered == 0)
    env.fail("the ingress hold was not seen with a beat offered and plane die 2 in reset");
  plane_hold[2] = 0;
  wait_planes('1, 5000, "plane die 2 released");
  wait_cycles(2000);
  if (tready_all_up < 0) env.fail("s_axis_tready never high on every input after bring-up");

  plane_follow_port = 0;
  clear_enable_history();
  env.request_reset(6);
  while (env.rst_now) @(ticked);
  while (!env.rst_now) @(ticked);
  wait_planes('1, 5000, "return after the port die reset");
  if (hold_ended < env.t_release) env.fail("no ingress hold was seen after the port die reset");
  foreach (enable_rises[p])
    if (enable_rises[p] != 1 || enable_falls[p] != 0)
      env.fail($sformatf(
               "plane %0d: effective enable rose %0d and fell %0d times after the reset",
               p,
               enable_rises[p],
               enable_falls[p]
               ));
  wait_cycles(run_cycles);
  die_downs_allowed = 1;
endtask

// Reset values read from the port die while its lanes are still in their quiet time. CRC
// errors are not read on either die here.
task automatic port_reset_values(string when);
  apb_expect(ADDR_INT_STATUS, 0, when);
  apb_expect(ADDR_PLANE_STATUS, 0, when);
  for (int p = 0; p < NUM_PLANES; p++) apb_expect(ADDR_LANE_UP + 4 * p, 0, when);
  apb_expect(ADDR_INT_ENABLE, 'h7B, when);
  for (int p = 0; p < NUM_PLANES; p++) apb_expect(ADDR_DOWN_COUNT + 4 * p, 0, when);
endtask

task automatic plane_reset_values(int p, string when);
  plane_expect(p, PD_INT_STATUS, 0, $sformatf("INT_STATUS %s", when));
  plane_expect(p, PD_LANE_UP, 0, $sformatf("LANE_UP %s", when));
  plane_expect(p, PD_LANE_DOWN, 0, $sformatf("LANE_DOWN %s", when));
  plane_expect(p, PD_INT_ENABLE, PD_INT_ENABLE_RESET, $sformatf("INT_ENABLE %s", when));
  plane_expect(p, PD_XP_ECC_CORR, 0, $sformatf("XP_ECC_CORR_COUNT %s", when));
  plane_expect(p, PD_REPLAY_ECC_FATAL, 0, $sformatf("REPLAY_ECC_FATAL_COUNT %s", when));
  plane_expect(p, PD_NAK_COUNT, 0, $sformatf("NAK_COUNT[0] %s", when));
  plane_expect(p, PD_REPLAY_COUNT, 0, $sformatf("REPLAY_COUNT[0] %s", when));
  plane_expect(p, PD_DOWN_COUNT, 0, $sformatf("DOWN_COUNT[0] %s", when));
  if (plane_irq[p] !== 1'b0) env.fail($sformatf("plane die %0d: irq high %s", p, when));
endtask

// A read set up in the first cycle after a plane die's reset completes in the second
function automatic lpps_apb_request plane_read_on_release(int p);
  plane_host[p].start_on_release = 1;
  return plane_host[p].start(0, PD_ID);
endfunction

task automatic check_plane_release_read(int p, lpps_apb_request request);
  while (!request.done) @(ticked);
  if (request.t_done != plane_host[p].release_edge + 2 || request.rdata !== PD_ID_VALUE ||
      request.slverr)
    env.fail($sformatf(
             "plane die %0d: read of ID set up in the first cycle after reset ended %0d cycles after it with %h, pslverr %0d",
             p,
             request.t_done - plane_host[p].release_edge - 1,
             request.rdata,
             request.slverr
             ));
  plane_reset_values(p, "after its reset");
endtask

int checks_open;

// Port die reset in traffic, with a read of ID set up in the first cycle after it, and the
// plane dies reset with it when they follow the port die
task automatic reset_with_reads(string when);
  lpps_apb_request first;
  lpps_apb_request plane_first[NUM_PLANES];
  env.request_reset(6);
  env.hold_apb_in_reset = 1;
  first = env.apb_start(0, ADDR_ID);
  if (plane_follow_port) foreach (plane_host[p]) plane_first[p] = plane_read_on_release(p);
  while (!first.done) @(ticked);
  env.hold_apb_in_reset = 0;
  if (first.t_done != env.t_release + 1 || first.rdata !== 32'h4C50_5053)
    env.fail($sformatf(
             "port die: read of ID ended in cycle %0d with %h, reset ended in cycle %0d",
             first.t_done,
             first.rdata,
             env.t_release
             ));

  // Every die is read at once, so that each read of LANE_UP falls in the quiet time
  checks_open = 1;
  fork
    begin
      port_reset_values(when);
      checks_open--;
    end
  join_none
  if (plane_follow_port) begin
    foreach (plane_host[p]) begin
      automatic int plane = p;
      checks_open++;
      fork
        begin
          check_plane_release_read(plane, plane_first[plane]);
          checks_open--;
        end
      join_none
    end
  end
  while (checks_open > 0) @(ticked);
endtask

task automatic test_die_reset_port_apb();
  random_setup(0.5, 0);
  wait_cycles(2000 + $urandom_range(300));
  plane_follow_port = 0;
  clear_enable_history();
  reset_with_reads("after the port die's reset");
  wait_planes('1, 5000, "return after the port die reset");
  wait_cycles(run_cycles);
  die_downs_allowed = 1;
endtask

task automatic test_die_reset_both_apb();
  random_setup(0.5, 0);
  wait_cycles(2000 + $urandom_range(300));
  clear_enable_history();
  reset_with_reads("after the reset of both dies");
  wait_planes('1, 5000, "bring-up after the reset of both dies");
  foreach (enable_rises[p])
    if (enable_rises[p] != 1 || enable_falls[p] != 0)
      env.fail($sformatf(
               "plane %0d: effective enable rose %0d and fell %0d times after the reset",
               p,
               enable_rises[p],
               enable_falls[p]
               ));
  clear_link_counters();
  wait_cycles(run_cycles);
endtask

// Plane die 1 reset alone while the other planes carry traffic
task automatic test_die_reset_plane_apb();
  lpps_apb_request first;
  logic [31:0] data;
  longint drained_at;
  foreach (env.source[s]) begin
    uniform_classes(s);
    start_traffic(s, run_load, LEN_MIX);
  end
  wait_cycles(2000);
  drain_plane(1, drained_at);
  clear_enable_history();
  first = plane_read_on_release(1);
  reset_plane_die(1, 10);
  check_plane_release_read(1, first);
  apb_read(ADDR_INT_STATUS, data);
  if (data[4] !== 1'b0)
    env.fail($sformatf("port die: FATAL after the reset of drained plane die 1 (%h)", data));
  apb_write(ADDR_PLANE_EN, 'hF);
  wait_planes('1, 5000, "plane 1 back after its die reset");
  wait_cycles(3000);
  apb_read(ADDR_INT_STATUS, data);
  if (data[4] !== 1'b0) env.fail($sformatf("port die: FATAL after plane 1 returned (%h)", data));
  die_downs_allowed = 1;
endtask

// Transmit lanes over a die reset

// Every transmit lane of a die in reset keeps valid low from the first cycle of its reset.
// The watch samples each die in its own clock and counts the lanes that were sending in the
// cycle before, so a test can show that the check met lanes it had to stop.
bit valid_watch;
int valid_resets[NUM_PLANES+1];
int valid_busy[NUM_PLANES+1];

bit port_low_before;
int port_low_cycles;
logic [LANES-1:0] port_valid_last;

always @(ticked) begin
  if (valid_watch) begin
    if (!env.rst_now) begin
      if (!port_low_before) begin
        port_low_cycles = 0;
        valid_resets[NUM_PLANES]++;
        if (port_valid_last != '0) valid_busy[NUM_PLANES]++;
      end
      port_low_cycles++;
      if (port_tx_valid !== '0)
        env.fail(
            $sformatf(
            "port die: transmit valid %h in cycle %0d of its reset", port_tx_valid, port_low_cycles
            ));
    end
    port_low_before = !env.rst_now;
    port_valid_last = port_tx_valid;
  end
end

for (genvar p = 0; p < NUM_PLANES; p++) begin : g_valid_watch
  bit low_before;
  int low_cycles;
  logic [NUM_PORTS-1:0] valid_last;

  always @(posedge plane_clk[p]) begin
    if (valid_watch) begin
      if (plane_rst_n[p] !== 1'b1) begin
        if (!low_before) begin
          low_cycles = 0;
          valid_resets[p]++;
          if (valid_last != '0) valid_busy[p]++;
        end
        low_cycles++;
        if (g_plane[p].tx_valid !== '0)
          env.fail($sformatf(
                   "plane die %0d: transmit valid %b in cycle %0d of its reset",
                   p,
                   g_plane[p].tx_valid,
                   low_cycles
                   ));
      end
      low_before = plane_rst_n[p] !== 1'b1;
      valid_last = g_plane[p].tx_valid;
    end
  end
end

// Port die alone, plane die 1 alone after its drain, then both dies together
task automatic test_die_reset_valid();
  longint drained_at;
  int length;
  random_setup(run_load, 0);
  valid_watch = 1;
  port_low_before = !env.rst_now;
  wait_cycles(1500 + $urandom_range(300));

  plane_follow_port = 0;
  for (int k = 0; k < 3; k++) begin
    length = (k == 0) ? 2 : $urandom_range(20, 2);
    clear_enable_history();
    env.request_reset(length);
    while (env.rst_now) @(ticked);
    while (!env.rst_now) @(ticked);
    $display("figure: port die reset of %0d cycles released in cycle %0d", length, env.t_release);
    wait_planes('1, 5000, "return after the port die reset");
    wait_cycles($urandom_range(800, 300));
  end

  drain_plane(1, drained_at);
  clear_enable_history();
  length = $urandom_range(20, 2);
  reset_plane_die(1, length);
  $display("figure: plane die 1 reset of %0d cycles released in cycle %0d", length, env.cycle);
  apb_write(ADDR_PLANE_EN, PLANES_ALL);
  wait_planes('1, 5000, "plane 1 back after its die reset");
  wait_cycles($urandom_range(800, 300));

  plane_follow_port = 1;
  clear_enable_history();
  length = $urandom_range(20, 2);
  env.request_reset(length);
  while (env.rst_now) @(ticked);
  while (!env.rst_now) @(ticked);
  $display("figure: reset of both dies of %0d cycles released in cycle %0d", length, env.t_release);
  wait_planes('1, 5000, "bring-up after the reset of both dies");
  wait_cycles(1000);
  valid_watch = 0;

  for (int die = 0; die <= NUM_PLANES; die++) begin
    string name;
    name = (die == NUM_PLANES) ? "port die" : $sformatf("plane die %0d", die);
    $display("figure: %s: %0d resets, %0d with a lane sending in the cycle before", name,
             valid_resets[die], valid_busy[die]);
    if (valid_resets[die] == 0) env.fail($sformatf("%s was never reset", name));
    else if (valid_busy[die] == 0)
      env.fail($sformatf("%s: no lane was sending before a reset, so the check met none", name));
  end
  die_downs_allowed = 1;
endtask

task automatic die_test(string name, output bit known);
  known = 1;
  case (name)
    "die_bringup":         test_die_bringup();
    "die_one_error":       test_die_one_error();
    "die_port_reset":      test_die_port_reset();
    "die_drain_reset":     test_die_drain_reset();
    "die_held_plane":      test_die_held_plane();
    "die_plane_fatal":     test_die_plane_fatal();
    "die_registers":       test_die_registers();
    "die_plane_port":      test_die_plane_port();
    "die_latency":         test_die_latency();
    "die_load":            test_die_load();
    "die_ingress_hold":    test_die_ingress_hold();
    "die_reset_port_apb":  test_die_reset_port_apb();
    "die_reset_plane_apb": test_die_reset_plane_apb();
    "die_reset_both_apb":  test_die_reset_both_apb();
    "die_reset_valid":     test_die_reset_valid();
    "die_frame_drops":     test_die_frame_drops();
    "die_frame_burst":     test_die_frame_burst();
    default: begin
      die_ecc_test(name, known);
      if (!known) die_quiet_test(name, known);
    end
  endcase
endtask

// Power-on: plane dies held past the port die by +STAGGER, and one die held by +HOLD_PLANE
initial begin
  int stagger, held;
  int order[4];
  order = '{3, 0, 5, 1};
  if (!$value$plusargs("STAGGER=%d", stagger)) stagger = 0;
  if (!$value$plusargs("HOLD_PLANE=%d", held)) held = -1;
  if (stagger > 0 || held >= 0) begin
    plane_follow_port = 0;
    foreach (plane_hold[p]) plane_hold[p] = 1;
    for (longint t = 0; t < 2 + stagger * 5 + 1; t++) begin
      foreach (plane_hold[p]) if (p != held && t >= 2 + stagger * order[p]) plane_hold[p] = 0;
      @(posedge clk);
    end
  end
end
