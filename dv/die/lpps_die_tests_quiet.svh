// Bad frames that end in the quiet time after a down, which the receiver must not count, and a
// burst of bad frames after the quiet time on a lane that is not up, which it must count in full

// Counter poll
bit poll_on;
bit poll_done;
int poll_die;
int poll_addr;
longint poll_t;
longint poll_reads;
longint poll_first;
longint poll_last;
longint poll_first_rise;
logic [31:0] poll_value;
logic [31:0] poll_most;
string poll_rises;

// A cycle of the receiving die relative to t
function automatic string from_t(longint cycle);
  return (cycle < 0) ? $sformatf("t-%0d", -cycle) : $sformatf("t+%0d", cycle);
endfunction

function automatic lpps_apb_request poll_start();
  if (poll_die < 0) return env.apb_start(0, poll_addr);
  return plane_host[poll_die].start(0, poll_addr);
endfunction

// Both hosts count their cycle at the edge that ends it, so a read done at edge k was in the
// die's cycle k - 1, which is how the PHY models number the same cycle.
function automatic void poll_take(lpps_apb_request request);
  longint at;
  at = request.t_done - 1 - poll_t;
  if (poll_reads == 0) poll_first = at;
  poll_last = at;
  poll_reads++;
  if (request.rdata !== poll_value) begin
    poll_rises = {poll_rises, $sformatf(" %s to %0d", from_t(at), request.rdata)};
    if (poll_first_rise == longint'(1) << 62) poll_first_rise = at;
  end
  if (request.rdata > poll_most) poll_most = request.rdata;
  poll_value = request.rdata;
endfunction

// One read queued behind the other, so the reads follow each other with no idle cycle and a
// rise is seen within the two cycles of an access
task automatic poll_counter();
  lpps_apb_request request, next;
  request = poll_start();
  next = poll_start();
  while (poll_on) begin
    while (!request.done) @(ticked);
    poll_take(request);
    request = next;
    next = poll_start();
  end
  while (!request.done || !next.done) @(ticked);
  poll_take(request);
  poll_take(next);
  poll_done = 1;
endtask

// Lanes of a plane on both dies, as LANE_UP reads them
task automatic plane_lanes_up(int plane, output bit up);
  logic [31:0] port_up, plane_up;
  bit slverr;
  apb_read(ADDR_LANE_UP + 4 * plane, port_up);
  plane_read(plane, PD_LANE_UP, plane_up, slverr);
  up = port_up == LANE_MASK && plane_up == {16'(LANE_MASK), 16'(LANE_MASK)};
endtask

// The receive status of lane `down` is low in cycles t to t + down_cycles - 1 of the receiving die,
// which takes the plane down on that die. Every frame of lane `lane` whose flit 3 reaches the pins
// in t + from to t + to carries one flipped data bit. t is placed so that the last frame of the
// window ends at t + to. The receiver's CRC_ERR_COUNT must end at `counted`, with no rise before
// t + from, and every other CRC_ERR_COUNT of both dies at 0.
task automatic lane_crc(string kind, int direction, int down, int down_cycles, int lane, int from,
                        int to, int frames, int counted);
  logic [31:0] data;
  bit slverr, up, was_down;
  longint now, t, start, back;
  int plane;
  string die, what;
  plane = lane / NUM_PORTS;
  die   = (direction == TO_PLANE) ? $sformatf("plane die %0d", plane) : "port die";
  what  = $sformatf("%s on %s", kind, lane_name(direction, lane));
  clear_link_counters();
  expect_bad_frames(-1, -1, 0, -1, 0, $sformatf("before the down of %s", lane_name(direction, down)
                    ));
  clear_status_log();

  // Cycle numbers of both hosts against the PHY models
  if (direction == TO_PORT && env.cycle - 1 != phy_rx_cycle[TO_PORT][lane])
    env.fail($sformatf(
             "port die cycle %0d against PHY cycle %0d", env.cycle, phy_rx_cycle[TO_PORT][lane]));
  if (direction == TO_PLANE && plane_host[plane].cycle != phy_rx_cycle[TO_PLANE][lane])
    env.fail($sformatf(
             "plane die %0d cycle %0d against PHY cycle %0d",
             plane,
             plane_host[plane].cycle,
             phy_rx_cycle[TO_PLANE][lane]
             ));

  now = phy_rx_cycle[direction][lane];
  if (last_frame_end[direction][lane] < now - 8) begin
    env.fail($sformatf("%s: no frame ended at the pins since cycle %0d", what, now - 8));
    return;
  end
  t = now + 40;
  t += ((last_frame_end[direction][lane] - t - to) % 4 + 4) % 4;

  poll_die = (direction == TO_PLANE) ? plane : -1;
  poll_addr = (direction == TO_PLANE) ? PD_CRC_ERR_COUNT + 4 * (lane % NUM_PORTS) :
      ADDR_CRC_ERR_COUNT + 4 * plane;
  poll_t = t;
  poll_reads = 0;
  poll_value = 0;
  poll_most = 0;
  poll_first_rise = longint'(1) << 62;
  poll_rises = "";
  poll_on = 1;
  poll_done = 0;
  fork
    poll_counter();
  join_none

  phy_window_from[direction][lane] = t + from;
  phy_window_to[direction][lane] = t + to;
  phy_rx_down_from[direction][down] = t;
  phy_rx_down_length[direction][down] = down_cycles;

  // Down and back up by the usual exchange
  start = env.cycle;
  was_down = 0;
  up = 0;
  while (!(was_down && up) && env.cycle - start < 5000) begin
    plane_lanes_up(plane, up);
    if (!up) was_down = 1;
  end
  back = phy_rx_cycle[direction][lane] - t;
  if (!was_down || !up)
    env.fail($sformatf(
             "%s: lanes of plane %0d did not go down and come back (down %0d, up %0d)",
             what,
             plane,
             was_down,
             up
             ));
  while (phy_rx_cycle[direction][lane] < t + to + 8) @(ticked);
  wait_cycles(1000);
  poll_on = 0;
  while (!poll_done) @(ticked);

  // The stimulus as placed
  if (status_low_cycles[direction][down] != down_cycles || status_low_first[direction][down] != t ||
      status_low_last[direction][down] != t + down_cycles - 1)
    env.fail($sformatf(
             "%s: receive status of %s low in %0d cycles from %s to %s, expected t to %s",
             what,
             lane_name(
                 direction, down
             ),
             status_low_cycles[direction][down],
             from_t(
                 status_low_first[direction][down] - t
             ),
             from_t(
                 status_low_last[direction][down] - t
             ),
             from_t(
                 down_cycles - 1
             )
             ));
  if (phy_window_hits[direction][lane] != frames)
    env.fail($sformatf(
             "%s: the PHY model hit %0d frames, expected %0d",
             what,
             phy_window_hits[direction][lane],
             frames
             ));
  begin
    string ends;
    ends = "";
    foreach (bad_frames[k])
    if (!bad_frames[k].cut && bad_frames[k].direction == direction && bad_frames[k].lane == lane)
      ends = {ends, " ", from_t(bad_frames[k].cycle - t)};
    $display("figure: %s: receive status of %s low from t to %s, t = cycle %0d of %s", what,
             lane_name(direction, down), from_t(down_cycles - 1), t, die);
    $display("figure: %s: bad frames at the pins with flit 3 in%s", what, ends);
  end
  expect_bad_frames(direction, lane, t + from, t + to, frames, what);
  $display("figure: %s: lanes up again on both dies by %s", what, from_t(back));

  // The count rises by the bad frames it must count and by nothing else, through the quiet time,
  // the bring-up and after it
  $display("figure: %s: CRC_ERR_COUNT at %03h of %s read %0d times from %s to %s, rises:%s", what,
           poll_addr, die, poll_reads, from_t(poll_first), from_t(poll_last),
           (poll_rises == "") ? " none" : poll_rises);
  if (poll_first > 0 || poll_last < back + 900)
    env.fail($sformatf(
             "%s: the poll ran from %s to %s only", what, from_t(poll_first), from_t(poll_last)));
  if (poll_first_rise < from)
    env.fail($sformatf(
             "%s: CRC_ERR_COUNT rose at %s, before the first bad frame at %s",
             what,
             from_t(
                 poll_first_rise
             ),
             from_t(
                 from
             )
             ));
  if (poll_most > counted || poll_value !== counted)
    env.fail($sformatf(
             "%s: CRC_ERR_COUNT of %s polled up to %0d and last at %0d, expected %0d",
             what,
             die,
             poll_most,
             poll_value,
             counted
             ));
  if (direction == TO_PLANE) plane_read(plane, poll_addr, data, slverr);
  else apb_read(poll_addr, data);
  $display("figure: %s: CRC_ERR_COUNT of %s reads %0d at the end", what, die, data);
  if (data !== counted)
    env.fail($sformatf("%s: CRC_ERR_COUNT of %s reads %0d, expected %0d", what, die, data, counted
             ));

  // Every other frame was good, so no other receiver of either die counts a CRC error
  read_link_counters();
  for (int p = 0; p < NUM_PLANES; p++) begin
    longint expected;
    expected = (direction == TO_PORT && p == plane) ? counted : 0;
    if (port_link[LINK_CRC][p] != expected)
      env.fail($sformatf(
               "%s: port die CRC_ERR_COUNT[%0d] %0d, expected %0d",
               what,
               p,
               port_link[LINK_CRC][p],
               expected
               ));
    for (int i = 0; i < NUM_PORTS; i++) begin
      expected = (direction == TO_PLANE && p * NUM_PORTS + i == lane) ? counted : 0;
      if (plane_link[LINK_CRC][p][i] != expected)
        env.fail($sformatf(
                 "%s: plane die %0d CRC_ERR_COUNT[%0d] %0d, expected %0d",
                 what,
                 p,
                 i,
                 plane_link[LINK_CRC][p][i],
                 expected
                 ));
    end
  end

  // A down after a completed drain is not fatal
  apb_read(ADDR_INT_STATUS, data);
  if (data[4] !== 1'b0) env.fail($sformatf("%s: port die FATAL (%h)", what, data));
  if (direction == TO_PLANE) plane_read(plane, PD_LANE_DOWN, data, slverr);
  else apb_read(ADDR_LANE_DOWN + 4 * plane, data);
  if (data[down%NUM_PORTS] !== 1'b1)
    env.fail($sformatf("%s: LANE_DOWN %h of %s without lane %0d", what, data, die, down % NUM_PORTS
             ));

  phy_window_from[direction][lane] = -1;
  phy_window_to[direction][lane] = -2;
  phy_rx_down_from[direction][down] = -1;
  phy_rx_down_length[direction][down] = 0;
endtask

// A single bad frame on an up lane counts exactly once, and it is the only bad frame at the pins
task automatic quiet_single_error(int direction, int lane);
  expect_bad_frames(-1, -1, 0, -1, 0, "before one bad frame on an up lane");
  one_error(direction, lane);
  expect_bad_frames(direction, lane, 0, longint'(1) << 62, 1, "one bad frame on an up lane");
endtask

// The plane returns to service and carries cells again
task automatic quiet_plane_back(int plane);
  longint start, cells;
  apb_write(ADDR_PLANE_EN, PLANES_ALL);
  wait_planes('1, 5000, $sformatf("plane %0d back after the quiet time", plane));
  start = env.cycle;
  cells = 0;
  while (env.cycle - start < 2000) begin
    @(ticked);
    for (int i = 0; i < NUM_PORTS; i++)
    if (env.pin_valid[plane*NUM_PORTS+i] === 1'b1 && env.pin_sop[plane*NUM_PORTS+i] === 1'b1)
      cells++;
  end
  $display("figure: plane %0d carried %0d cells in the 2000 cycles after its return", plane, cells);
  if (cells == 0) env.fail($sformatf("plane %0d carried no cell after its return", plane));
endtask

// Plane die 2 with lane 1 down and the bad frames on lane 1 or on +FLIP_LANE
task automatic test_die_quiet_plane();
  longint drained_at;
  int plane, down, lane;
  plane = 2;
  down  = 1;
  if (!$value$plusargs("FLIP_LANE=%d", lane)) lane = down;
  frame_check = 1;
  foreach (env.source[s]) start_traffic(s, run_load, LEN_ONE);
  wait_cycles(500);
  quiet_single_error(TO_PLANE, plane * NUM_PORTS + lane);

  // The plane is drained first, because a down in use is fatal on the port die and holds the
  // lanes down until the reset
  drain_plane(plane, drained_at);
  lane_crc("bad frames in the quiet time", TO_PLANE, plane * NUM_PORTS + down, 2,
           plane * NUM_PORTS + lane, 44, 58, 4, 0);
  quiet_plane_back(plane);
  die_downs_allowed = 1;
endtask

// Port die with the receive status of lane (1, 2) down and the bad frames on lane (1, 0) or on
// +FLIP_LANE
task automatic test_die_quiet_port();
  longint drained_at;
  int plane, down, lane;
  plane = 1;
  down  = 2 % NUM_PORTS;
  if (!$value$plusargs("FLIP_LANE=%d", lane)) lane = 0;
  frame_check = 1;
  foreach (env.source[s]) start_traffic(s, run_load, LEN_ONE);
  wait_cycles(500);
  quiet_single_error(TO_PORT, plane * NUM_PORTS + lane);
  drain_plane(plane, drained_at);
  lane_crc("bad frames in the quiet time", TO_PORT, plane * NUM_PORTS + down, 2,
           plane * NUM_PORTS + lane, 40, 58, 5, 0);
  quiet_plane_back(plane);
  die_downs_allowed = 1;
endtask

// The receive status of one lane of a drained plane is low for 200 cycles, so the plane is not seen
// again until it rises. After the quiet time a burst of +BURST bad frames (3 unless given) arrives
// in a row on another lane of the plane, each on the far end's frame boundary, and every one of
// them is counted. Plane die 2 with lane 1 down and the burst on lane 3, or the port die with
// lane (1, 2) down and the burst on lane (1, 0).
task automatic test_die_burst(int direction);
  longint drained_at;
  int plane, down, lane, frames;
  plane = (direction == TO_PLANE) ? 2 : 1;
  down  = (direction == TO_PLANE) ? 1 : 2 % NUM_PORTS;
  lane  = (direction == TO_PLANE) ? 3 % NUM_PORTS : 0;
  if (!$value$plusargs("BURST=%d", frames)) frames = 3;
  frame_check = 1;
  foreach (env.source[s]) start_traffic(s, run_load, LEN_ONE);
  wait_cycles(500);
  drain_plane(plane, drained_at);
  lane_crc("a burst of bad frames after the quiet time", direction, plane * NUM_PORTS + down, 200,
           plane * NUM_PORTS + lane, 120, 120 + 4 * (frames - 1), frames, frames);
  quiet_plane_back(plane);
  die_downs_allowed = 1;
endtask

task automatic die_quiet_test(string name, output bit known);
  known = 1;
  case (name)
    "die_quiet_plane": test_die_quiet_plane();
    "die_quiet_port":  test_die_quiet_port();
    "die_burst_plane": test_die_burst(TO_PLANE);
    "die_burst_port":  test_die_burst(TO_PORT);
    default:           known = 0;
  endcase
endtask
