// Die settings from the command line, monitors of the die build and register helpers

// Plane die register map
localparam int PD_ID = 'h000;
localparam int PD_BUILD = 'h004;
localparam int PD_STATUS = 'h010;
localparam int PD_LANE_UP = 'h014;
localparam int PD_LANE_DOWN = 'h018;
localparam int PD_INT_STATUS = 'h020;
localparam int PD_INT_ENABLE = 'h024;
localparam int PD_XP_ECC_CORR = 'h040;
localparam int PD_REPLAY_ECC_FATAL = 'h054;
localparam int PD_CRC_ERR_COUNT = 'h100;
localparam int PD_NAK_COUNT = 'h140;
localparam int PD_REPLAY_COUNT = 'h180;
localparam int PD_DOWN_COUNT = 'h1C0;

localparam logic [31:0] PD_ID_VALUE = 32'h4C50_5044;
localparam int PD_INT_ENABLE_RESET = 'h19;

localparam int LANE_MASK = (1 << NUM_PORTS) - 1;

// Kinds of link counter, in the order of their addresses on both dies
localparam int LINK_CRC = 0;
localparam int LINK_NAK = 1;
localparam int LINK_REPLAY = 2;
localparam int LINK_DOWN = 3;
localparam string LINK_NAMES[4] = '{"CRC_ERR_COUNT", "NAK_COUNT", "REPLAY_COUNT", "DOWN_COUNT"};

// Phase of each plane die's clock against the port die's, in ns
function automatic real clock_phase(int p);
  real phase;
  if ($test$plusargs("SAME_PHASE")) phase = 0.0;
  else phase = 0.13 + 0.37 * p;
  plane_phase[p] = phase;
  return phase;
endfunction

// Channel latency of each lane and direction: +LAT=n for every lane, otherwise spread over 1
// to 8 so that the lanes of a plane differ. +LAT_PATTERN=slow0 puts lane 0 of every plane at 8
// and the others at 1, the lane latencies of the drain case of DL-4.
int lat_setting;
int lat_seed;
string lat_pattern;
real error_rate;

function automatic int spread_latency(int direction, int lane);
  if (lat_pattern == "slow0") return (lane % NUM_PORTS == 0) ? LAT_MAX : 1;
  return (lane * 5 + direction * 3 + lat_seed) % LAT_MAX + 1;
endfunction

initial begin
  if (!$value$plusargs("LAT=%d", lat_setting)) lat_setting = 0;
  if (!$value$plusargs("LAT_SEED=%d", lat_seed)) lat_seed = 0;
  if (!$value$plusargs("LAT_PATTERN=%s", lat_pattern)) lat_pattern = "spread";
  if (!$value$plusargs("FER=%f", error_rate)) error_rate = 0.0;
  for (int d = 0; d < 2; d++) begin
    for (int l = 0; l < LANES; l++) begin
      phy_latency[d][l] = (lat_setting > 0) ? lat_setting : spread_latency(d, l);
      phy_up[d][l] = 1;
      phy_error_rate[d][l] = error_rate;
      phy_hit_requests[d][l] = 0;
      phy_burst_length[d][l] = 1;
      phy_drop_requests[d][l] = 0;
      phy_drop_from[d][l] = 0;
      phy_rx_down_from[d][l] = -1;
      phy_rx_down_length[d][l] = 0;
      phy_window_from[d][l] = -1;
      phy_window_to[d][l] = -2;
    end
  end
end

function automatic string lane_name(int direction, int lane);
  return $sformatf(
      "%s lane (%0d, %0d)",
      (direction == TO_PLANE) ? "port-to-plane" : "plane-to-port",
      lane / NUM_PORTS,
      lane % NUM_PORTS
  );
endfunction

function automatic int min_latency();
  int value = LAT_MAX;
  foreach (phy_latency[d, l]) if (phy_latency[d][l] < value) value = phy_latency[d][l];
  return value;
endfunction

function automatic int max_latency();
  int value = 1;
  foreach (phy_latency[d, l]) if (phy_latency[d][l] > value) value = phy_latency[d][l];
  return value;
endfunction

// Effective enable rises and falls, plane die hosts' findings
int enable_rises[NUM_PLANES];
int enable_falls[NUM_PLANES];
longint enable_changed[NUM_PLANES];
logic [NUM_PLANES-1:0] enable_before;

// Ingress hold of a build without drain
bit ingress_holding;
longint hold_offered;
longint hold_ended = -1;
longint tready_all_up = -1;
logic [NUM_PORTS-1:0] tready_before[2];

// The effective enables rise two cycles after the last lane pair is up, so tready of a cycle
// is judged against the enables two cycles later. The reset rule of a rise within 16 cycles
// does not hold in this build, so it is marked as met and this check takes its place.
function automatic void watch_ingress_hold();
  if (env.rst_now !== 1'b1) return;
  if (env.cycle == env.t_release) begin
    ingress_holding = 1;
    hold_offered = 0;
    tready_before = '{'0, '0};
    tready_all_up = -1;
    env.tready_seen = '1;
  end
  if (!ingress_holding) begin
    if (tready_all_up < 0 && env.s_tready === '1) begin
      tready_all_up = env.cycle;
      $display("figure: s_axis_tready high on every input %0d cycles after every plane was in use",
               env.cycle - hold_ended);
    end
    return;
  end
  if (env.plane_enable === '1) begin
    ingress_holding = 0;
    hold_ended = env.cycle;
    $display(
        "figure: every plane in use %0d cycles after the port die's reset, %0d cycles of it with a beat offered",
        env.cycle - env.t_release, hold_offered);
    return;
  end
  if (tready_before[1] !== '0)
    env.fail($sformatf(
             "s_axis_tready %b in cycle %0d while plane enables are %b two cycles later",
             tready_before[1],
             env.cycle - 2,
             env.plane_enable
             ));
  tready_before[1] = tready_before[0];
  tready_before[0] = env.s_tready;
  foreach (env.source[k])
  if (env.source[k].valid) begin
    hold_offered++;
    break;
  end
endfunction

function automatic void die_tick();
  logic [NUM_PLANES-1:0] enable;
  foreach (plane_host[p])
  while (plane_host[p].failures.size() > 0) env.fail(plane_host[p].failures.pop_front());
  if (!HAS_DRAIN) watch_ingress_hold();
  if (env.rst_now !== 1'b1) begin
    enable_before = '0;
    return;
  end
  enable = env.plane_enable;
  for (int p = 0; p < NUM_PLANES; p++) begin
    if (enable[p] === 1'b1 && enable_before[p] !== 1'b1) begin
      enable_rises[p]++;
      enable_changed[p] = env.cycle;
    end
    if (enable[p] !== 1'b1 && enable_before[p] === 1'b1) begin
      enable_falls[p]++;
      enable_changed[p] = env.cycle;
    end
  end
  enable_before = enable;
endfunction

function automatic void clear_enable_history();
  foreach (enable_rises[p]) begin
    enable_rises[p] = 0;
    enable_falls[p] = 0;
  end
endfunction

// Plane die registers
task automatic plane_read(int p, int addr, output logic [31:0] data, output bit slverr);
  lpps_apb_request request;
  request = plane_host[p].start(0, addr);
  while (!request.done) @(ticked);
  data   = request.rdata;
  slverr = request.slverr;
endtask

task automatic plane_write(int p, int addr, logic [31:0] data, output bit slverr);
  lpps_apb_request request;
  request = plane_host[p].start(1, addr, data);
  while (!request.done) @(ticked);
  slverr = request.slverr;
endtask

task automatic plane_expect(int p, int addr, logic [31:0] expected, string what);
  logic [31:0] data;
  bit slverr;
  plane_read(p, addr, data, slverr);
  if (slverr) env.fail($sformatf("plane die %0d: read of %03h (%s) refused", p, addr, what));
  if (data !== expected)
    env.fail($sformatf("plane die %0d: %s reads %h, expected %h", p, what, data, expected));
endtask

// Link counters of both dies as last read, by kind, plane and lane. They count from the last
// clearing write, since RC registers are cleared by a write and not by a read.
longint port_link[4][NUM_PLANES];
longint plane_link[4][NUM_PLANES][NUM_PORTS];
longint flipped_at_clear[2][LANES];

task automatic read_link_counters();
  logic [31:0] data;
  bit slverr;
  for (int k = 0; k < 4; k++) begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      apb_read(ADDR_CRC_ERR_COUNT + 'h10 * k + 4 * p, data);
      port_link[k][p] = data;
      for (int i = 0; i < NUM_PORTS; i++) begin
        plane_read(p, PD_CRC_ERR_COUNT + 'h40 * k + 4 * i, data, slverr);
        if (slverr) env.fail($sformatf("plane die %0d: %s[%0d] refused", p, LINK_NAMES[k], i));
        plane_link[k][p][i] = data;
      end
    end
  end
endtask

task automatic clear_link_counters();
  bit slverr;
  real rate[2][LANES];

  // Errors pause while the counters are cleared, so that no frame is hit between the clear of
  // its counter and the count of hit frames taken below
  foreach (phy_error_rate[d, l]) begin
    rate[d][l] = phy_error_rate[d][l];
    phy_error_rate[d][l] = 0.0;
  end
  wait_cycles(100);
  for (int k = 0; k < 4; k++) begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      apb_write(ADDR_CRC_ERR_COUNT + 'h10 * k + 4 * p, 0);
      for (int i = 0; i < NUM_PORTS; i++) begin
        plane_write(p, PD_CRC_ERR_COUNT + 'h40 * k + 4 * i, 0, slverr);
        if (slverr)
          env.fail($sformatf("plane die %0d: write to %s[%0d] refused", p, LINK_NAMES[k], i));
      end
    end
  end
  foreach (port_link[k, p]) port_link[k][p] = 0;
  foreach (plane_link[k, p, i]) plane_link[k][p][i] = 0;
  foreach (phy_flipped[d, l]) flipped_at_clear[d][l] = phy_flipped[d][l] + poisoned_frames[d][l];
  foreach (phy_error_rate[d, l]) phy_error_rate[d][l] = rate[d][l];
endtask

function automatic longint flips_since_clear(int direction, int lane);
  return phy_flipped[direction][lane] + poisoned_frames[direction][lane] -
      flipped_at_clear[direction][lane];
endfunction

// Every lane pair up on both dies
task automatic expect_lanes_up(string when);
  logic [31:0] data;
  bit slverr;
  for (int p = 0; p < NUM_PLANES; p++) begin
    apb_expect(ADDR_LANE_UP + 4 * p, LANE_MASK, $sformatf("LANE_UP[%0d] %s", p, when));
    plane_expect(p, PD_LANE_UP, {16'(LANE_MASK), 16'(LANE_MASK)}, $sformatf("LANE_UP %s", when));
    plane_read(p, PD_STATUS, data, slverr);
    if (data[2] !== 1'b1)
      env.fail($sformatf("plane die %0d: STATUS %h without every lane up %s", p, data, when));
  end
endtask

// Waits until every plane is in use on the port die
task automatic wait_planes(logic [NUM_PLANES-1:0] planes, longint limit, string what);
  longint start;
  start = env.cycle;
  while ((env.plane_enable & planes) !== planes && env.cycle - start < limit) @(ticked);
  if ((env.plane_enable & planes) !== planes)
    env.fail($sformatf("%s: effective enable %b after %0d cycles", what, env.plane_enable, limit));
  else
    $display(
        "figure: %s: planes %b in use %0d cycles after the wait began",
        what,
        planes,
        env.cycle - start
    );
endtask
