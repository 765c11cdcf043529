// Test sequences, included in lpps_tb

string test_name;
longint budget = 200000;
longint run_cycles;
real run_load;
real unbalance;
string traffic_model;

// Cycle watchdog
always @(ticked) begin
  if (env.cycle > budget) begin
    $display("TEST FAILED: cycle budget of %0d reached in %s", budget, test_name);
    $fatal(1, "cycle budget");
  end
end

task automatic wait_cycles(longint count);
  repeat (count) @(ticked);
endtask

// Register access
task automatic apb_write(int addr, logic [31:0] data, logic [3:0] strb = 4'hF);
  lpps_apb_request request;
  request = env.apb_start(1, addr, data, strb);
  while (!request.done) @(ticked);
endtask

task automatic apb_read(int addr, output logic [31:0] data);
  lpps_apb_request request;
  request = env.apb_start(0, addr);
  while (!request.done) @(ticked);
  data = request.rdata;
endtask

task automatic apb_expect(int addr, logic [31:0] expected, string what = "");
  logic [31:0] data;
  apb_read(addr, data);
  if (data !== expected)
    env.fail($sformatf("read of %03h %s gave %h, expected %h", addr, what, data, expected));
endtask

task automatic apb_write_refused(int addr, logic [31:0] data, logic [3:0] strb = 4'hF);
  lpps_apb_request request;
  request = env.apb_start(1, addr, data, strb);
  while (!request.done) @(ticked);
  if (!request.slverr) env.fail($sformatf("write of %h to %03h was not refused", data, addr));
endtask

task automatic set_class(int cls, bit lossless, int alpha_code, int headroom = 2 * LMAX);
  apb_write(ADDR_CLASS_CFG + 4 * cls, {4'h0, 12'(headroom), 12'h0, 3'(alpha_code), lossless});
endtask

// Stimulus helpers
function automatic lpps_packet send(int src, int dest, int cls, int len, int last_bytes = 64);
  lpps_packet packet;
  packet = new(src, dest, cls, len);
  packet.last_bytes = last_bytes;
  packet.t_arrival = env.cycle;
  env.source[src].push(packet);
  return packet;
endfunction

task automatic wait_delivered(longint limit);
  longint start;
  start = env.cycle;
  while ((!env.sources_idle() || env.board.outstanding > 0) && env.cycle - start < limit) @(ticked);
endtask

function automatic void start_traffic(int src, real load, length_model_e lengths);
  env.source[src].load = load;
  env.source[src].length_model = lengths;
  env.source[src].start(env.cycle);
endfunction

function automatic void stop_traffic();
  foreach (env.source[k]) env.source[k].generating = 0;
endfunction

function automatic void uniform_classes(int src);
  foreach (env.source[src].class_weight[c]) env.source[src].class_weight[c] = 1.0;
endfunction

function automatic void release_sinks();
  foreach (env.sink[k]) begin
    env.sink[k].stopped = 0;
    env.sink[k].xoff_forced = '0;
    env.sink[k].xoff_on_prob = 0.0;
    env.sink[k].xoff_random = '0;
  end
endfunction

// Packets offered in the window get this long to leave before the load is judged
localparam int SETTLE_CYCLES = 2000;

function automatic real ratio(longint part, longint whole);
  return (whole == 0) ? 0.0 : real'(part) / real'(whole);
endfunction

// Counters against the model
task automatic check_counters();
  for (int i = 0; i < NUM_PORTS; i++) begin
    for (int c = 0; c < NUM_CLASSES; c++)
    apb_expect(ADDR_DROP_COUNT + 4 * (NUM_CLASSES * i + c), 32'(env.model[i].drops[c]), $sformatf(
               "DROP_COUNT[%0d][%0d]", i, c));
    apb_expect(ADDR_MALFORMED_COUNT + 4 * i, 32'(env.model[i].malformed), $sformatf(
               "MALFORMED_COUNT[%0d]", i));
    apb_expect(ADDR_LENERR_COUNT + 4 * i, 32'(env.model[i].length_errors), $sformatf(
               "LENERR_COUNT[%0d]", i));
  end
endtask

// Drain, final checks and verdict
task automatic finish_test(longint drain_limit = 100000);
  longint drops, admitted;
  logic [31:0] data;
  stop_traffic();
  release_sinks();
  budget = env.cycle + drain_limit + 20000;
  env.stall_limit = 20000;
  wait_delivered(drain_limit);
  if (!env.sources_idle() || env.board.outstanding > 0) env.report_pending(10);
  if (!env.sources_idle() || env.board.outstanding > 0)
    env.fail($sformatf(
             "drain: %0d copies still pending after %0d cycles", env.board.outstanding, drain_limit
             ));
  wait_cycles(200);

  drops = 0;
  admitted = 0;
  foreach (env.model[i]) begin
    admitted += env.model[i].admitted;
    foreach (env.model[i].drops[c]) drops += env.model[i].drops[c];
    if (env.model[i].free_cells != IBUF_CELLS)
      env.fail($sformatf(
               "input %0d: %0d buffer cells still taken after the drain",
               i,
               IBUF_CELLS - env.model[i].free_cells
               ));
  end
  check_counters();
  apb_read(ADDR_INT_STATUS, data);
  if (data[1:0] != env.int_status[1:0] || data[4:3] != 0)
    env.fail($sformatf(
             "INT_STATUS %h at the end, expected LENERR and MALFORMED %b", data, env.int_status[1:0]
             ));
  apb_expect(ADDR_ECC_UNCORR, 0, "ECC_UNCORR_COUNT");
`ifdef LPPS_TB_DIE
  die_finish();
`endif

  $display("figure: packets admitted %0d, dropped %0d, copies checked at egress %0d", admitted,
           drops, env.board.checked);
  if (env.stats.latency_count > 0)
    $display(
        "figure: latency mean %.1f max %0d cycles over %0d packets",
        real'(env.stats.latency_sum) / env.stats.latency_count,
        env.stats.latency_max,
        env.stats.latency_count
    );
  $display("figure: run of %0d cycles", env.cycle);
  if (env.error_count == 0 && env.board.checked > 0) begin
    $display("TEST PASSED: %s", test_name);
  end else begin
    $display("TEST FAILED: %s, %0d errors, %0d copies checked", test_name, env.error_count,
             env.board.checked);
  end
  $finish;
endtask

// Tests

task automatic test_smoke();
  void'(send(0, 1 % NUM_PORTS, 0, 1));
endtask

task automatic test_lengths();
  int count;
  count = 0;
  for (int c = 0; c < NUM_CLASSES; c++) set_class(c, 1, 4);
  for (int len = 1; len <= LMAX; len++) begin
    int bytes, src, dest;
    lpps_packet packet;
    bytes = (len - 1) % 64 + 1;
    src = len % NUM_PORTS;
    dest = (len * 5 + 3) % NUM_PORTS;
    packet = send(src, dest, len % NUM_CLASSES, len, bytes);
    packet.noisy_keep = (len % 3 == 0);
    packet = send(src, (dest + 1) % NUM_PORTS, (len + 1) % NUM_CLASSES, len, 65 - bytes);
    if (len % 16 == 0) packet = send(src, dest, 0, len, 0);
    count += 2 + (len % 16 == 0);
  end
  wait_delivered(400000);
  if (env.board.checked != count)
    env.fail($sformatf("%0d of %0d directed packets delivered", env.board.checked, count));
endtask

function automatic void random_setup(real load, bit errors);
  foreach (env.source[i]) begin
    uniform_classes(i);
    env.source[i].gap_prob = 0.05;
    env.source[i].noisy_keep_prob = 0.2;
    env.source[i].zero_keep_prob = 0.05;
    if (errors) begin
      env.source[i].mcast_prob = 0.03;
      env.source[i].mcast_groups = '{1, 2, 3};
      env.source[i].short_prob = 0.01;
      env.source[i].long_prob = 0.01;
      env.source[i].malformed_prob = 0.01;
    end
    start_traffic(i, load, LEN_MIX);
  end
  foreach (env.sink[j]) begin
    env.sink[j].ready_prob = 0.8;
    env.sink[j].xoff_on_prob = 0.001;
    env.sink[j].xoff_off_prob = 0.01;
  end
endfunction

task automatic test_random();
  set_class(1, 1, 4);
  apb_write(ADDR_MCAST_GROUP + 4 * 1, $urandom_range(PORT_MASK, 1));
  apb_write(ADDR_MCAST_GROUP + 4 * 2, PORT_MASK);
  random_setup(run_load, 1);
  wait_cycles(run_cycles);
endtask

task automatic test_reset();
  lpps_apb_request request;
  lpps_packet packet;
  set_class(1, 1, 4);
  random_setup(0.5, 0);
  wait_cycles(3000 + $urandom_range(500));

  // Reset under traffic
  env.source[0].generating = 0;
  foreach (env.source[0].queue[c]) env.source[0].queue[c].delete();
  env.source[0].queued = 0;
  apb_write(ADDR_RESEQ_WEIGHT, 5);
  env.request_reset(6);
  env.hold_apb_in_reset = 1;
  request = env.apb_start(0, ADDR_ID);
  packet = send(0, 2 % NUM_PORTS, 0, 1);
  while (!request.done) @(ticked);
  env.hold_apb_in_reset = 0;
  if (request.t_done != env.t_release + 1 || request.rdata !== 32'h4C50_5053)
    env.fail($sformatf(
             "APB access after reset ended in cycle %0d with %h, reset ended in cycle %0d",
             request.t_done,
             request.rdata,
             env.t_release
             ));
  apb_expect(ADDR_RESEQ_WEIGHT, LMAX, "after reset");
  apb_expect(ADDR_CLASS_CFG + 4, 32'h0000_0008 | (2 * LMAX << 16), "after reset");

  // Traffic resumes on reset defaults
  start_traffic(0, 0.5, LEN_MIX);
  wait_cycles(3000);
  stop_traffic();
  wait_delivered(50000);
  if (!env.valid_at_release[0] || packet.t_first < env.t_release || !packet.admitted)
    env.fail("the packet offered in the first cycle after reset was not taken normally");
endtask

task automatic test_back_to_back();
  int count;
  lpps_packet first, last;
  count = 2000;

  // One flow, one single-cell packet per cycle
  for (int k = 0; k < count; k++) begin
    last = send(0, 3 % NUM_PORTS, 0, 1);
    if (k == 0) first = last;
  end
  while (env.board.checked < 16) @(ticked);
  env.stats.open_window(env.cycle);
  wait_delivered(20000);
  env.stats.window_end = env.cycle;
  if (last.t_first - first.t_first > count + 8)
    env.fail($sformatf("%0d packets took %0d cycles to enter", count, last.t_first - first.t_first
             ));
  if (env.board.gaps[3%NUM_PORTS] != 0)
    env.fail($sformatf(
             "%0d gaps between back-to-back packets of one flow at the egress",
             env.board.gaps[3%NUM_PORTS]
             ));
  $display("figure: one flow, %0d packets entered in %0d cycles, %0d egress gaps", count,
           last.t_first - first.t_first + 1, env.board.gaps[3%NUM_PORTS]);

  // Every port at once, a permutation of flows
  count = 1000;
  env.stats.open_window(env.cycle + 200);
  for (int k = 0; k < count; k++)
    for (int i = 0; i < NUM_PORTS; i++) void'(send(i, (i + 5) % NUM_PORTS, i % NUM_CLASSES, 1));
  wait_delivered(20000);
  env.stats.window_end = env.cycle;
  foreach (env.source[i]) begin
    if (env.ingress_cells[i] < count) env.fail($sformatf("input %0d took too few cells", i));
    if (env.tready_low_max[i] > 8)
      env.fail($sformatf(
               "input %0d: s_axis_tready low for %0d cycles at full rate", i, env.tready_low_max[i]
               ));
  end
  for (int j = 0; j < NUM_PORTS; j++)
    $display("figure: permutation, out %0d egress gaps %0d", j, env.board.gaps[j]);
endtask

task automatic test_max_mix();
  set_class(0, 1, 4);
  set_class(2, 1, 4);
  for (int k = 0; k < 30; k++) begin
    int len;
    len = (k % 3 == 1) ? 1 : (k % 5 == 0) ? 1 : LMAX;
    void'(send(2, 5 % NUM_PORTS, 2, len, k % 64 + 1));
    void'(send(3, 5 % NUM_PORTS, 2, (len == 1) ? LMAX : 1, 64 - k % 64));
    void'(send(4, 5 % NUM_PORTS, 0, $urandom_range(LMAX, 1), $urandom_range(64, 1)));
    void'(send(2, 6 % NUM_PORTS, 2, (k % 2) ? 1 : LMAX));
  end
  wait_delivered(200000);

  // The interleaved flow takes an offset to LMAX, and an LMAX copy takes one from LMAX to 0
  begin
    lpps_flow flow;
    flow = env.model[2].flow[5%NUM_PORTS][2];
    $display(
        "figure: flow 2-%0d class 2, offsets written to LMAX %0d times, LMAX copies to 0 %0d times",
        5 % NUM_PORTS, flow.updates_to_lmax, flow.lmax_copies_to_zero);
    if (flow.updates_to_lmax == 0 || flow.lmax_copies_to_zero == 0)
      env.fail("the interleaved flow never drove its offsets to LMAX and back to 0");
  end
endtask

task automatic test_seq_wrap();
  set_class(3, 1, 4);
  for (int k = 0; k < 4300; k++) begin
    void'(send(1, 2 % NUM_PORTS, 3, 1, k % 64 + 1));
    if (k % 4 == 0) void'(send(5 % NUM_PORTS, 2 % NUM_PORTS, 3, (k % 8 == 0) ? 3 : 1));
  end
  wait_delivered(200000);

  // Past 4,095 at the dispatcher and in the delivered order
  $display("figure: flow 1-%0d class 3, %0d copies dispatched, %0d packets delivered",
           2 % NUM_PORTS, env.model[1].flow[2%NUM_PORTS][3].dispatches,
           env.board.flow_packets[1][2%NUM_PORTS][3]);
  if (env.model[1].flow[2%NUM_PORTS][3].dispatches <= SEQ_MOD ||
      env.board.flow_packets[1][2%NUM_PORTS][3] <= SEQ_MOD)
    env.fail("the flow did not pass the sequence number wrap at both ends");
endtask

task automatic test_latency();
  env.stats.open_window(0);
  for (int k = 0; k < 64; k++) begin
    void'(send(k % NUM_PORTS, (k * 7 + 1) % NUM_PORTS, k % NUM_CLASSES, 1));
    wait_delivered(2000);
    wait_cycles(20);
  end
  if (env.stats.latency_max > 48)
    env.fail($sformatf("unloaded latency %0d cycles, the limit is 48", env.stats.latency_max));
  $display("figure: unloaded latency mean %.1f max %0d cycles (limit 48)",
           real'(env.stats.latency_sum) / env.stats.latency_count, env.stats.latency_max);
endtask

task automatic test_errors();
  lpps_packet packet;
  logic [31:0] data;
  int bad;
  bad = 3 % NUM_PORTS;

  // Length errors and malformed headers between good packets
  void'(send(bad, 4 % NUM_PORTS, 0, 3));
  packet = send(bad, 4 % NUM_PORTS, 0, 10, 17);
  packet.beats = 4;
  void'(send(bad, 4 % NUM_PORTS, 0, 2, 5));
  packet = send(bad, 4 % NUM_PORTS, 0, 5, 30);
  packet.beats = 8;
  packet.noisy_keep = 1;
  packet = send(bad, 4 % NUM_PORTS, 1, 6, 0);
  packet.beats = 1;
  packet = send(bad, 4 % NUM_PORTS, 0, 0);
  packet.beats = 3;
  packet = send(bad, 4 % NUM_PORTS, 0, LMAX + 1);
  packet.beats = 2;
  packet = send(bad, 4 % NUM_PORTS, 2, 255);
  packet.beats = 1;
  if (HAS_MCAST) begin
    packet = send(bad, 0, 0, 2);
    packet.mcast = 1;
    packet.group = 5;
  end
  if (NUM_PORTS < (1 << PORT_W)) begin
    packet = send(bad, (1 << PORT_W) - 1, 0, 2);
  end
  packet = send(bad, 4 % NUM_PORTS, 0, LMAX, 64);
  packet.beats = LMAX + 2;
  void'(send(bad, 4 % NUM_PORTS, 0, 1, 9));
  for (int k = 0; k < 20; k++) void'(send(6 % NUM_PORTS, 4 % NUM_PORTS, 0, k % 7 + 1, k + 1));
  wait_delivered(50000);
  wait_cycles(20);

  // Status, interrupt and clearing
  if (env.int_status[1:0] != 2'b11) env.fail("the model saw no length error or malformed packet");
  apb_read(ADDR_INT_STATUS, data);
  if (data[1:0] != 2'b11)
    env.fail($sformatf("INT_STATUS %h after length errors and malformed headers", data));
  if (irq !== 1'b1) env.fail("irq low with LENERR and MALFORMED pending");
  apb_write(ADDR_INT_STATUS, 32'h3);
  wait_cycles(4);
  apb_read(ADDR_INT_STATUS, data);
  if (data[1:0] != 0) env.fail($sformatf("INT_STATUS %h after clearing", data));
  if (irq !== 1'b0) env.fail("irq high after INT_STATUS was cleared");

  // A masked event sets status but not irq
  apb_write(ADDR_INT_ENABLE, 32'h0);
  packet = send(bad, 4 % NUM_PORTS, 0, 4);
  packet.beats = 2;
  wait_delivered(5000);
  wait_cycles(10);
  apb_read(ADDR_INT_STATUS, data);
  if (data[0] != 1'b1) env.fail("LENERR not set while masked");
  if (irq !== 1'b0) env.fail("irq high while INT_ENABLE is 0");
  apb_write(ADDR_INT_ENABLE, 32'h3B);
  wait_cycles(4);
  if (irq !== 1'b1) env.fail("irq low after LENERR was enabled again");
  apb_write(ADDR_INT_STATUS, 32'h3F);

  // Counters read, then cleared by a write
  check_counters();
  apb_write(ADDR_LENERR_COUNT + 4 * bad, 0);
  apb_expect(ADDR_LENERR_COUNT + 4 * bad, 0, "after clearing");
endtask

task automatic test_admission();
  longint warm, offered, delivered, lossless;
  warm = 3000;
  set_class(0, 0, 2);
  set_class(2, 1, 0);
  env.sink[0].stopped = 1;
  foreach (env.source[i]) start_traffic(i, run_load, LEN_MIX);
  env.stats.open_window(warm);
  for (longint t = 0; t < run_cycles; t += 500) begin
    if (t % 2000 == 0)
      for (int i = 1; i < 4 && i < NUM_PORTS; i++)
      void'(send(i, (i + 4 + t / 2000) % (NUM_PORTS - 1) + 1, 2, LMAX));
    wait_cycles(500);
  end
  env.stats.window_end = env.cycle;
  wait_cycles(SETTLE_CYCLES);

  offered   = env.stats.sum_offered(-1, -1, 0) - env.stats.sum_offered(-1, 0, 0);
  delivered = env.stats.sum_delivered(-1, -1, 0) - env.stats.sum_delivered(-1, 0, 0);
  lossless  = env.stats.sum_delivered(-1, -1, 2);
  $display("figure: output 0 stopped, other outputs delivered/offered %.4f (%0d of %0d cells)",
           ratio(delivered, offered), delivered, offered);
  for (int j = 1; j < NUM_PORTS; j++)
    $display(
        "figure: output %0d delivered/offered %.4f",
        j,
        ratio(
            env.stats.sum_delivered(-1, j, 0), env.stats.sum_offered(-1, j, 0)
        )
    );
  if (ratio(delivered, offered) < 0.99) env.fail("traffic to the other outputs fell below 99%");
  if (lossless == 0) env.fail("no lossless LMAX packet got through");
  begin
    longint drops = 0;
    foreach (env.model[i]) drops += env.model[i].drops[0];
    $display("figure: lossy class 0 drops predicted %0d", drops);
    if (drops == 0) env.fail("the congested output caused no drop");
  end
  check_counters();
endtask

task automatic test_pause_headroom();
  longint offered, delivered;
  bit paused;
  set_class(1, 1, 7, 2 * LMAX);
  env.sink[0].xoff_forced[1] = 1;
  env.source[0].class_weight[0] = 0.5;
  env.source[0].class_weight[1] = 0.5;
  env.source[0].class_dest[1] = 0;
  env.source[0].class_len[1] = LMAX;
  env.source[0].dest_weight[0] = 0.0;
  start_traffic(0, 0.9, LEN_MIX);
  env.stats.open_window(env.cycle + 2000);
  paused = 0;
  for (longint t = 0; t < run_cycles + SETTLE_CYCLES; t++) begin
    @(ticked);
    if (env.s_pause[1] === 1'b1) paused = 1;
    if (t == run_cycles) env.stats.window_end = env.cycle;
  end
  offered   = env.stats.sum_offered(0, -1, 0);
  delivered = env.stats.sum_delivered(0, -1, 0);
  $display("figure: class 0 of input 0 delivered/offered %.4f, longest tready low %0d cycles",
           ratio(delivered, offered), env.tready_low_max[0]);
  if (!paused) env.fail("s_pause of class 1 never rose");
  if (ratio(delivered, offered) < 0.99)
    env.fail("class 0 traffic of the paused input fell below 99%");
  if (env.tready_low_max[0] > LMAX) env.fail("s_axis_tready stayed low on the paused input");
endtask

function automatic void report_space(int port, string when);
  $display("figure: output %0d %s: cells in use %0d, %0d, %0d, %0d, claims %0d", port, when,
           env.board.used_low[port][0], env.board.used_low[port][1], env.board.used_low[port][2],
           env.board.used_low[port][3], env.board.claims(port));
endfunction

task automatic test_pool_move();
  foreach (env.source[i]) begin
    if (i >= 8) continue;
    uniform_classes(i);
    env.source[i].set_dest_model(DEST_FIXED, 0.0, 0);
    start_traffic(i, 0.3, LEN_MIX);
  end
  env.sink[0].stopped = 1;
  env.stall_limit = 0;
  wait_cycles(6000);
  report_space(0, "with the sink stopped");

  // Space moves from class 1 to class 0 while every class holds its cells
  apb_write(ADDR_POOL_CAP + 4, LMAX);
  apb_write(ADDR_POOL_CAP, EBUF_CELLS);
  apb_write(ADDR_POOL_MIN, EBUF_CELLS / 2);
  apb_write(ADDR_POOL_CAP + 12, 2 * LMAX);
  wait_cycles(4000);
  report_space(0, "after the move, sink stopped");
  env.sink[0].stopped = 0;
  env.stall_limit = 20000;
  wait_cycles(4000);
  report_space(0, "after 4,000 cycles with the sink running");
  if (env.board.used_low[0][1] > LMAX + EGRESS_READ_AHEAD)
    env.fail(
        $sformatf(
        "class 1 still holds %0d cells at output 0, above its lowered cap", env.board.used_low[0][1]
        ));

  // Minimum moves from class 0 to class 2, caps back to their reset values
  env.sink[0].stopped = 1;
  env.stall_limit = 0;
  wait_cycles(3000);
  report_space(0, "with the sink stopped again");
  apb_write(ADDR_POOL_MIN, LMAX);
  apb_write(ADDR_POOL_MIN + 8, EBUF_CELLS / 4);
  apb_write(ADDR_POOL_CAP, EBUF_CELLS - 3 * LMAX);
  apb_write(ADDR_POOL_CAP + 4, EBUF_CELLS - 3 * LMAX);
  apb_write(ADDR_POOL_CAP + 12, EBUF_CELLS - 3 * LMAX);
  wait_cycles(3000);
  report_space(0, "after the second move, sink stopped");
  env.sink[0].stopped = 0;
  env.stall_limit = 20000;
  wait_cycles(3000);
  stop_traffic();
  wait_delivered(100000);
  $display(
      "figure: most claims at output 0 %0d (limit %0d), most cells in use per class %0d, %0d, %0d, %0d",
      env.board.claims_peak[0], EBUF_CELLS, env.board.used_peak[0][0], env.board.used_peak[0][1],
      env.board.used_peak[0][2], env.board.used_peak[0][3]);
  foreach (env.mirror[addr])
    if (env.is_pool_min(addr) || env.is_pool_cap(addr)) apb_expect(addr, env.mirror[addr], "pool");
endtask

// Class 1 holds its cap at output 0 behind m_xoff while class 0 single cells take
// every cell returned. Class 2's LMAX copies must still fit within its minimum.
task automatic test_starvation();
  lpps_packet heads[$];
  longint start;
  int cap, count, filler, left;
  cap = EBUF_CELLS - 3 * LMAX;
  count = 6;
  filler = NUM_PORTS - 1;
  apb_write_refused(ADDR_POOL_MIN + 8, 0);
  set_class(1, 1, 4);
  env.sink[0].xoff_forced[1] = 1;
  for (int i = 0; i < filler; i++) begin
    env.source[i].set_dest_model(DEST_FIXED, 0.0, 0);
    env.source[i].class_weight[0] = 1.0;
    env.source[i].class_weight[1] = (i > 0 && i <= NUM_PORTS / 2) ? 1.0 : 0.0;
    env.source[i].class_len[0] = 1;
    start_traffic(i, (i > 0 && i <= NUM_PORTS / 2) ? 0.3 : 0.05, LEN_MIX);
  end

  start = env.cycle;
  while (env.board.used_low[0][1] < cap - LMAX && env.cycle - start < 20000) @(ticked);
  report_space(0, "before the LMAX packets");
  if (env.board.used_low[0][1] < cap - LMAX)
    env.fail($sformatf(
             "class 1 holds only %0d cells at output 0 after %0d cycles, the test needs its cap",
             env.board.used_low[0][1],
             env.cycle - start
             ));

  start = env.cycle;
  repeat (count) heads.push_back(send(filler, 0, 2, LMAX));
  while ((!env.source[filler].idle() || env.board.expected[filler][0][2].size() > 0) &&
         env.cycle - start < 40 * count * LMAX)
    @(ticked);
  report_space(0, "after the LMAX packets");
  left = env.board.expected[filler][0][2].size() + env.source[filler].queued +
      (env.source[filler].current != null);
  foreach (heads[k])
    if (heads[k].dropped) env.fail($sformatf("%s was dropped", heads[k].describe()));
  $display(
      "figure: %0d class 2 packets of %0d cells, %0d delivered in %0d cycles with class 1 at its cap",
      count, LMAX, count - left, env.cycle - start);
  if (left > 0)
    env.fail($sformatf(
             "%0d class 2 packets of LMAX cells not delivered while class 1 holds its cap", left));
  if (env.stats.out_cells[0][1] != 0) env.fail("class 1 left output 0 under m_xoff");
endtask

// The output's claims reach the store size when class 1's last copy is granted, and a
// raise of POOL_MIN[2] is written around that cycle. We search for the write cycle at
// which the grant starts to win and run the cycles next to it, then two raises at once.
function automatic lpps_copy copy_of(lpps_packet packet, int dest);
  lpps_copy copy;
  for (int k = 0; k < env.board.expected[packet.src][dest][packet.cls].size(); k++) begin
    copy = env.board.expected[packet.src][dest][packet.cls][k];
    if (copy.packet == packet) return copy;
  end
  return null;
endfunction

task automatic core_reset();
  foreach (env.source[i]) begin
    env.source[i].generating = 0;
    foreach (env.source[i].queue[c]) env.source[i].queue[c].delete();
    env.source[i].queued = 0;
  end
  env.request_reset(4);
  wait_cycles(6);
  while (!env.rst_before) @(ticked);
  while (env.tready_seen != '1 && env.cycle < env.t_release + 20) @(ticked);
endtask

task automatic hold_class1(int cells);
  longint start;
  int left, k;
  left = cells;
  k = 0;
  while (left > 0) begin
    int len;
    len = (left > LMAX) ? LMAX : left;
    void'(send(k % (NUM_PORTS - 1) + 1, 0, 1, len));
    left -= len;
    k++;
  end
  start = env.cycle;
  while (env.board.used_low[0][1] < cells && env.cycle - start < 4 * cells + 4000) @(ticked);
  if (env.board.used_low[0][1] != cells)
    env.fail($sformatf(
             "class 1 holds %0d cells at output 0, expected %0d", env.board.used_low[0][1], cells));
endtask

// Outcome of one trial: 1 when the grant went first, 0 when the raise did, -1 otherwise.
// A negative offset writes the raise after the copy is on its plane.
task automatic raise_trial(longint offset, output int outcome, output lpps_copy copy);
  int cap, head, fill, raised;
  lpps_packet packet;
  lpps_apb_request request;
  longint start, done;
  cap = EBUF_CELLS - 3 * LMAX;
  head = LMAX * 25 / 36;
  fill = cap - head;
  raised = LMAX + head;
  outcome = -1;
  env.sink[0].xoff_forced = '1;
  hold_class1(fill);

  packet = send(0, 0, 1, head);
  while (packet.t_first < 0) @(ticked);
  copy = copy_of(packet, 0);
  if (copy == null) begin
    env.fail("class 1's last copy is not expected at output 0");
    return;
  end
  if (offset < 0) while (copy.t_plane < 0) @(ticked);
  else while (env.cycle < packet.t_first + offset - 3) @(ticked);
  request = env.apb_start(1, ADDR_POOL_MIN + 8, raised);
  while (!request.done) @(ticked);
  done = request.t_done - packet.t_first;

  // Classes 0, 2 and 3 ask for space within their minimums
  void'(send(NUM_PORTS - 1, 0, 2, LMAX));
  void'(send(NUM_PORTS - 1, 0, 2, head));
  void'(send(NUM_PORTS - 2, 0, 0, LMAX));
  void'(send(NUM_PORTS - 3, 0, 3, LMAX));
  start = env.cycle;
  while (outcome < 0 && env.cycle - start < 8 * raised + 4000) begin
    @(ticked);
    if (env.board.used_low[0][0] == LMAX && env.board.used_low[0][3] == LMAX) begin
      if (env.board.used_low[0][1] == cap && env.board.used_low[0][2] == LMAX) outcome = 1;
      if (env.board.used_low[0][1] == fill && env.board.used_low[0][2] == raised) outcome = 0;
    end
  end
  wait_cycles(500);
  $display(
      "figure: raise written %0d cycles after the first beat of class 1's last copy: cells in use %0d, %0d, %0d, %0d, most claims %0d, %s",
      done, env.board.used_low[0][0], env.board.used_low[0][1], env.board.used_low[0][2],
      env.board.used_low[0][3], env.board.claims_peak[0],
      (outcome == 1) ? "grant first" : (outcome == 0) ? "raise first" : "neither");
  if (outcome < 0)
    env.fail($sformatf(
             "raise at %0d: neither class 1's copy nor the raise took effect, or a class stayed below its minimum",
             done
             ));
  else if (env.board.used_low[0][1] != ((outcome == 1) ? cap : fill) ||
           env.board.used_low[0][2] != ((outcome == 1) ? LMAX : raised))
    env.fail($sformatf("raise at %0d: cells in use changed after the outcome", done));
  core_reset();
endtask

task automatic test_min_raise();
  int head, raised, outcome, low_outcome, high_outcome, trials;
  longint low, high, middle;
  lpps_copy copy;
  head = LMAX * 25 / 36;
  raised = LMAX + head;
  env.stall_limit = 0;

  // The copy's dispatch and plane cycles bound its grant
  raise_trial(-1, outcome, copy);
  if (copy == null) return;
  $display(
      "figure: class 1's last copy, %0d cells, dispatched %0d and on its plane %0d cycles after its first beat",
      head, copy.t_dispatch - copy.packet.t_first, copy.t_plane - copy.packet.t_first);
  if (outcome != 1) env.fail("a raise written after the copy reached its plane went first");
  low  = copy.t_dispatch - copy.packet.t_first - 3;
  high = copy.t_plane - copy.packet.t_first + 1;
  raise_trial(low, low_outcome, copy);
  raise_trial(high, high_outcome, copy);
  trials = 3;
  if (low_outcome != 0 || high_outcome != 1) begin
    env.fail("the raise did not go first when written early, or the grant when written late");
  end else begin
    while (high - low > 1) begin
      middle = (low + high) / 2;
      raise_trial(middle, outcome, copy);
      trials++;
      if (outcome == 0) low = middle;
      else high = middle;
    end
    for (longint offset = low - 2; offset <= high + 2; offset++) begin
      if (offset == low || offset == high) continue;
      raise_trial(offset, outcome, copy);
      trials++;
    end
  end
  $display(
      "figure: %0d trials, the grant goes first from a raise written %0d cycles after the first beat",
      trials, high);

  // Two raises that fit alone but not together, while class 0 flows
  env.sink[0].xoff_forced = 4'b1110;
  hold_class1(EBUF_CELLS - 3 * LMAX - head);
  env.source[0].set_dest_model(DEST_FIXED, 0.0, 0);
  start_traffic(0, 0.5, LEN_ONE);
  wait_cycles(1000);
  begin
    lpps_apb_request request[2];
    longint start, carried;
    request[0] = env.apb_start(1, ADDR_POOL_MIN + 8, raised);
    request[1] = env.apb_start(1, ADDR_POOL_MIN + 12, raised);
    while (!request[1].done) @(ticked);
    void'(send(NUM_PORTS - 1, 0, 2, LMAX));
    void'(send(NUM_PORTS - 1, 0, 2, head));
    void'(send(NUM_PORTS - 2, 0, 3, LMAX));
    void'(send(NUM_PORTS - 2, 0, 3, head));
    carried = env.stats.out_cells[0][0];
    start   = env.cycle;
    while (env.board.used_low[0][2] + env.board.used_low[0][3] < 2 * LMAX + head &&
           env.cycle - start < 8 * raised + 4000)
    @(ticked);
    wait_cycles(1000);
    report_space(0, "after two raises");
    $display("figure: class 0 carried %0d cells at output 0 in the %0d cycles after the raises",
             env.stats.out_cells[0][0] - carried, env.cycle - start);
    if (env.board.used_low[0][2] < LMAX || env.board.used_low[0][3] < LMAX ||
        env.board.used_low[0][2] + env.board.used_low[0][3] != 2 * LMAX + head)
      env.fail("classes 2 and 3 did not get their minimums and the spare cells after two raises");
    if (env.stats.out_cells[0][0] - carried < 100)
      env.fail("class 0 stopped at output 0 after two raises");
  end
  stop_traffic();
  env.stall_limit = 20000;
endtask

task automatic test_plane_balance();
  longint warm;
  real rate;
  warm = run_cycles / 4;
  foreach (env.source[i]) begin
    env.source[i].set_dest_model(DEST_FIXED, 0.0, 0);
    start_traffic(i, 1.0, LEN_MAX);
  end
  env.stats.open_window(env.cycle + warm, env.cycle + run_cycles);
  wait_cycles(run_cycles);
  rate = real'(env.stats.out_cells[0][0]) / (run_cycles - warm);
  $display("figure: output 0 carries %.4f cells per cycle after %0d cycles of warm-up", rate, warm);
  if (rate < 0.97) env.fail("output 0 runs below line rate with LMAX packets from every input");
endtask

task automatic test_class_shares();
  longint warm, class0, class2;
  real share;
  warm = run_cycles / 4;
  apb_write(ADDR_RESEQ_WEIGHT, 3 * LMAX);
  apb_write(ADDR_RESEQ_WEIGHT + 8, LMAX);
  foreach (env.source[i]) begin
    env.source[i].set_dest_model(DEST_FIXED, 0.0, 0);
    env.source[i].class_weight[0] = (i < NUM_PORTS / 2);
    env.source[i].class_weight[2] = (i >= NUM_PORTS / 2);
    start_traffic(i, 0.5, LEN_MIX);
  end
  env.stats.open_window(env.cycle + warm, env.cycle + run_cycles);
  wait_cycles(run_cycles);
  class0 = env.stats.out_cells[0][0];
  class2 = env.stats.out_cells[0][2];
  share  = ratio(class0, class0 + class2);
  $display("figure: output 0 class shares 0:2 = %.3f:%.3f (weights 3:1), %.4f cells per cycle",
           share, 1.0 - share, real'(class0 + class2) / (run_cycles - warm));
  if (share < 0.70 || share > 0.80)
    env.fail("class shares at output 0 are off 75:25 by more than 5%");
endtask

task automatic test_isolation();
  longint warm, offered, delivered, class1_offered, class1_delivered, total;
  real weight_sum, share;
  int weight[NUM_CLASSES];
  warm   = 3000;
  weight = '{2 * LMAX, LMAX, LMAX, LMAX};
  set_class(1, 1, 4);
  foreach (weight[c]) apb_write(ADDR_RESEQ_WEIGHT + 4 * c, weight[c]);

  // A paused class keeps what it holds, so its cap is chosen with the weights
  apb_write(ADDR_POOL_CAP + 4, EBUF_CELLS / 2);
  foreach (env.source[i]) begin
    uniform_classes(i);
    foreach (env.source[i].dest_weight[j])
    env.source[i].dest_weight[j] = (j == 0) ? 0.25 : 0.75 / (NUM_PORTS - 1);
    start_traffic(i, 0.6, LEN_MIX);
  end
  env.sink[0].xoff_forced[1] = 1;
  env.stats.open_window(env.cycle + warm, env.cycle + run_cycles - SETTLE_CYCLES);
  wait_cycles(run_cycles);
  env.sink[0].xoff_forced[1] = 0;

  offered = 0;
  delivered = 0;
  foreach (weight[c]) begin
    if (c == 1) continue;
    offered += env.stats.sum_offered(-1, -1, c) - env.stats.sum_offered(-1, 0, c);
    delivered += env.stats.sum_delivered(-1, -1, c) - env.stats.sum_delivered(-1, 0, c);
  end
  class1_offered   = env.stats.sum_offered(-1, -1, 1) - env.stats.sum_offered(-1, 0, 1);
  class1_delivered = env.stats.sum_delivered(-1, -1, 1) - env.stats.sum_delivered(-1, 0, 1);
  $display(
      "figure: class 1 of output 0 paused for %0d cycles, %0d cells in use at the end, %0d at most (cap %0d)",
      run_cycles, env.board.used_low[0][1], env.board.used_peak[0][1], EBUF_CELLS / 2);
  $display("figure: other outputs, classes 0, 2, 3: delivered/offered %.4f (%0d of %0d cells)",
           ratio(delivered, offered), delivered, offered);
  $display("figure: other outputs, class 1 (held by pause at the senders): delivered/offered %.4f",
           ratio(class1_delivered, class1_offered));
  if (ratio(delivered, offered) < 0.99) env.fail("traffic to the other outputs fell below 99%");

  total = env.stats.out_cells[0][0] + env.stats.out_cells[0][2] + env.stats.out_cells[0][3];
  weight_sum = weight[0] + weight[2] + weight[3];
  foreach (weight[c]) begin
    if (c == 1) continue;
    share = ratio(env.stats.out_cells[0][c], total);
    $display("figure: output 0 class %0d share %.3f, weight share %.3f", c, share,
             weight[c] / weight_sum);
    if (share < weight[c] / weight_sum - 0.05 || share > weight[c] / weight_sum + 0.05)
      env.fail($sformatf(
               "output 0 class %0d share %.3f is off its weight by more than 5%%", c, share));
  end
  if (env.stats.out_cells[0][1] != 0) env.fail("class 1 left output 0 under m_xoff");
endtask

// Stability test of the quota-based dual-pointer round-robin paper, Section 3: the load is
// unstable when the mean VOQ occupancy grows from each window to the next. The segment
// means are printed only to tell the fill of the empty fabric from real growth.
function automatic bit voq_growing(longint windows[$]);
  real means[4], segments[3];
  bit growing;
  growing = 1;
  foreach (means[k]) begin
    means[k] = env.stats.voq_mean(k);
    if (k > 0) begin
      segments[k-1] = env.stats.voq_segment_mean(k);
      if (!(means[k] > means[k-1])) growing = 0;
    end
  end
  $display(
      "figure: mean VOQ occupancy per input over [0, %0d], [0, %0d], [0, %0d], [0, %0d]: %.2f, %.2f, %.2f, %.2f cells (%s)",
      windows[0], windows[1], windows[2], windows[3], means[0], means[1], means[2], means[3],
      growing ? "grows in every window, unstable" : "stable");
  $display("figure: segment means over [%0d, %0d], [%0d, %0d], [%0d, %0d]: %.2f, %.2f, %.2f cells",
           windows[0], windows[1], windows[1], windows[2], windows[2], windows[3], segments[0],
           segments[1], segments[2]);
  return growing;
endfunction

task automatic test_perf();
  longint warm, offered, delivered;
  longint windows[$];
  warm = run_cycles / 10;
  windows = '{run_cycles / 8, run_cycles / 4, run_cycles / 2, run_cycles};
  foreach (env.source[i]) begin
    case (traffic_model)
      "bursty":     env.source[i].set_dest_model(DEST_UNIFORM, 0.0, 0);
      "unbalanced": env.source[i].set_dest_model(DEST_UNBALANCED, unbalance, 0);
      "diagonal":   env.source[i].set_dest_model(DEST_DIAGONAL, 0.0, 0);
      "logdiag":    env.source[i].set_dest_model(DEST_LOGDIAG, 0.0, 0);
      default:      env.source[i].set_dest_model(DEST_UNIFORM, 0.0, 0);
    endcase
    if (traffic_model == "mix") uniform_classes(i);
    start_traffic(
        i, run_load,
        (traffic_model == "bursty") ? LEN_BURSTY : (traffic_model == "mix") ? LEN_MIX : LEN_ONE);
  end
  env.stats.set_voq_windows(env.cycle, windows);
  env.stats.open_window(env.cycle + warm, env.cycle + run_cycles);
  wait_cycles(run_cycles + SETTLE_CYCLES);

  offered   = env.stats.sum_offered();
  delivered = env.stats.sum_delivered();
  $display("figure: %s traffic at load %.2f, run length %0d cycles", traffic_model, run_load,
           run_cycles);
  $display("figure: delivered/offered after %0d cycles of warm-up %.4f (%0d of %0d cells)", warm,
           ratio(delivered, offered), delivered, offered);
  if (ratio(delivered, offered) < 0.99) env.fail("delivered load below 99% of offered");

  if (voq_growing(windows)) env.fail("mean VOQ occupancy grows across every window");
endtask

// Egress pool registers, each write checked against the other registers' values
task automatic pool_writes();
  int cap_reset;
  cap_reset = EBUF_CELLS - 3 * LMAX;
  apb_write_refused(ADDR_POOL_MIN, 0);
  apb_write_refused(ADDR_POOL_MIN + 4, LMAX - 1);
  apb_write_refused(ADDR_POOL_CAP + 12, LMAX - 1);
  apb_write_refused(ADDR_POOL_CAP + 12, EBUF_CELLS + 1);
  apb_write(ADDR_POOL_CAP + 8, 2 * LMAX);
  apb_write_refused(ADDR_POOL_MIN + 8, 2 * LMAX + 1);
  apb_write(ADDR_POOL_MIN + 8, 2 * LMAX);
  apb_write_refused(ADDR_POOL_CAP + 8, 2 * LMAX - 1);
  apb_write(ADDR_POOL_MIN + 8, LMAX);
  apb_expect(ADDR_POOL_MIN, LMAX, "after refused writes");
  apb_expect(ADDR_POOL_CAP + 12, cap_reset, "after refused writes");

  // Cap first, then the minimum under it, up to a full store of minimums
  apb_write(ADDR_POOL_CAP, 32'h0000_1000 | EBUF_CELLS);
  apb_expect(ADDR_POOL_CAP, EBUF_CELLS, "with a reserved bit written");
  apb_write(ADDR_POOL_MIN, cap_reset);
  apb_write_refused(ADDR_POOL_MIN + 4, LMAX + 1);
  apb_write_refused(ADDR_POOL_CAP, cap_reset - 1);

  // A minimum moves only after it was lowered elsewhere
  apb_write_refused(ADDR_POOL_MIN + 4, cap_reset);
  apb_write(ADDR_POOL_MIN, LMAX);
  apb_write(ADDR_POOL_MIN + 4, cap_reset);
  apb_write_refused(ADDR_POOL_CAP + 4, cap_reset - 1);
  apb_write(ADDR_POOL_CAP + 4, EBUF_CELLS);

  // Byte lanes: the merged value is checked
  apb_write(ADDR_POOL_CAP + 8, 32'hFFFF_FF00 | (cap_reset - 1), 4'b0001);
  apb_write_refused(ADDR_POOL_MIN + 12, 32'h0000_0000, 4'b0001);
  apb_expect(ADDR_POOL_CAP + 8, env.mirror[ADDR_POOL_CAP+8], "after a strobed write");
  apb_expect(ADDR_POOL_MIN + 12, LMAX, "after a refused strobed write");
endtask

task automatic test_registers();
  logic [31:0] data;
  int build;
`ifdef LPPS_32
  int outside[] = '{'h00C, 'h018, 'h0A0, 'h100, 'h1FC, 'h3FC, 'h500, 'hFFC};
`else
  int outside[] = '{'h00C, 'h018, 'h0A0, 'h3FC, 'h500, 'hFFC};
`endif
  build = NUM_PORTS | (NUM_PLANES << 8) | (NUM_CLASSES << 12) | (HAS_MCAST << 16) |
      (HAS_DRAIN << 17) | (HAS_FLOWSTATS << 18) | (DIE_BUILD << 19) | (1 << 24);

  // Reset values
  apb_expect(ADDR_ID, 32'h4C50_5053, "ID");
  apb_expect(ADDR_BUILD, build, "BUILD");
  apb_expect(ADDR_LIMITS, (IBUF_CELLS / 8) | ((EBUF_CELLS / 8) << 12) | (LMAX << 24), "LIMITS");
  apb_expect(ADDR_PLANE_EN, PLANES_ALL, "PLANE_EN");
  apb_expect(ADDR_PLANE_STATUS, env.plane_status(0, PLANES_ALL), "PLANE_STATUS");
  apb_expect(ADDR_INT_STATUS, DIE_BUILD ? 'h80 : 0, "INT_STATUS");
  apb_expect(ADDR_INT_ENABLE, DIE_BUILD ? 'h7B : 'h3B, "INT_ENABLE");
  foreach (env.mirror[addr]) apb_expect(addr, env.mirror[addr], "at reset");
  for (int addr = ADDR_ECC_CORR; addr <= ADDR_ERRLOG1; addr += 4)
    if (env.field_mask(addr) != -2) apb_expect(addr, 0, "at reset");
  for (int addr = ADDR_FLOW_SEL; addr <= ADDR_FLOW_BYTES_HI; addr += 4)
    apb_expect(addr, 0, "at reset");

  // Writes with byte strobes and reserved bits
  apb_write(ADDR_CLASS_CFG + 8, 32'hFFFF_FFFF, 4'b0101);
  apb_expect(ADDR_CLASS_CFG + 8, env.mirror[ADDR_CLASS_CFG+8], "after a strobed write");
  set_class(2, 0, 4);
  apb_write(ADDR_ISCH_WEIGHT + 4, 32'hABCD_1234, 4'b0011);
  apb_expect(ADDR_ISCH_WEIGHT + 4, 32'h1234, "ISCH_WEIGHT[1]");
  if (HAS_MCAST) begin
    apb_write(ADDR_MCAST_GROUP + 4 * 63, 32'h1234_5678);
    apb_expect(ADDR_MCAST_GROUP + 4 * 63, 32'h1234_5678 & PORT_MASK, "MCAST_GROUP[63]");
  end else begin
    apb_write_refused(ADDR_MCAST_GROUP + 4 * 63, 32'h1234_5678);
  end

  // Refused writes leave the value
  apb_write_refused(ADDR_ID, 0);
  apb_write_refused(ADDR_ISCH_WEIGHT + 4, 0);
  apb_write_refused(ADDR_RESEQ_WEIGHT, 32'hFFFF_0000);
  apb_expect(ADDR_ISCH_WEIGHT + 4, 32'h1234, "after a refused write");
  pool_writes();
  foreach (env.mirror[addr]) apb_expect(addr, env.mirror[addr], "after writes");
  foreach (outside[k]) begin
    apb_write_refused(outside[k], 32'h1);
    apb_read(outside[k], data);
  end

  // Flow statistics of one flow
  begin
    longint bytes;
    int count;
    bytes = 0;
    count = 5;
    for (int k = 0; k < count; k++) begin
      lpps_packet packet;
      packet = send(2 % NUM_PORTS, 3 % NUM_PORTS, 1, k * 3 + 1, k * 11 + 7);
      bytes += (k * 3) * 64 + k * 11 + 7;
    end
    wait_delivered(20000);
    apb_write(ADDR_FLOW_SEL, env.flow_select(2 % NUM_PORTS, 3 % NUM_PORTS, 1));
    wait_cycles(8);
    apb_expect(ADDR_FLOW_STATUS, 0, "FLOW_STATUS 8 cycles after FLOW_SEL");
    if (HAS_FLOWSTATS) begin
      apb_expect(ADDR_FLOW_PKTS, count, "FLOW_PKTS");
      apb_expect(ADDR_FLOW_BYTES_LO, 32'(bytes), "FLOW_BYTES_LO");
      apb_expect(ADDR_FLOW_BYTES_HI, 0, "FLOW_BYTES_HI");
    end
  end
endtask

task automatic test_multicast();
  int groups[4];
  groups = '{PORT_MASK, 'h5 & PORT_MASK, 1 << (NUM_PORTS - 1), 'h3C & PORT_MASK};
  foreach (groups[g]) apb_write(ADDR_MCAST_GROUP + 4 * (g + 1), groups[g]);
  for (int k = 0; k < 40; k++) begin
    lpps_packet packet;
    packet = send(k % NUM_PORTS, 0, k % NUM_CLASSES, (k % 5 == 0) ? LMAX : k % 9 + 1, k % 64 + 1);
    packet.mcast = 1;
    packet.group = k % 4 + 1;
    void'(send(k % NUM_PORTS, (k + 1) % NUM_PORTS, k % NUM_CLASSES, k % 3 + 1));
  end
  wait_delivered(100000);
endtask

task automatic test_plane_drain();
  logic [31:0] data;
  longint start;
  foreach (env.source[i]) begin
    uniform_classes(i);
    start_traffic(i, run_load, LEN_MIX);
  end
  wait_cycles(3000);

  // Plane 2 out of service
  apb_write(ADDR_PLANE_EN, PLANES_ALL & ~(1 << 2));
  start = env.cycle;
  data  = 0;
  while (data[2] == 0 && env.cycle - start < 20000) apb_read(ADDR_PLANE_STATUS, data);
  $display("figure: plane 2 drained %0d cycles after its enable was cleared", env.cycle - start);
  if (data != env.plane_status(1 << 2, PLANES_ALL & ~(1 << 2)))
    env.fail($sformatf("PLANE_STATUS %h with plane 2 disabled", data));
  apb_read(ADDR_INT_STATUS, data);
  if (data[5] != 1'b1) env.fail("INT_STATUS.DRAINED not set");
  wait_cycles(3000);

  // Back in service at the groups' largest offsets
  apb_write(ADDR_PLANE_EN, PLANES_ALL);
  apb_expect(ADDR_PLANE_STATUS, env.plane_status(0, PLANES_ALL),
             "after the plane was enabled again");
  wait_cycles(3000);
endtask

// Main sequence
initial begin
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
  if (!$value$plusargs("CYCLES=%d", run_cycles)) run_cycles = 20000;
  if (!$value$plusargs("LOAD=%f", run_load)) run_load = 0.5;
  if (!$value$plusargs("MODEL=%s", traffic_model)) traffic_model = "uniform";
  if (!$value$plusargs("W=%f", unbalance)) unbalance = 0.5;
  budget = run_cycles + 200000;

  env = new();
  env.trace = $test$plusargs("TRACE");
  void'($value$plusargs("MAX_ERRORS=%d", env.shown_errors));
  void'($value$plusargs("VOQ_PROFILE=%d", env.voq_profile));
  env.request_reset(4);
  while (!(env.started && env.rst_before)) @(ticked);
  while (env.tready_seen != '1 && env.cycle < env.t_release + 20) @(ticked);
  $display("test %s on %0d ports", test_name, NUM_PORTS);
`ifdef LPPS_TB_DIE
  die_start();
`endif

  case (test_name)
    "smoke":          test_smoke();
    "lengths":        test_lengths();
    "random":         test_random();
    "reset":          test_reset();
    "back_to_back":   test_back_to_back();
    "max_mix":        test_max_mix();
    "seq_wrap":       test_seq_wrap();
    "latency":        test_latency();
    "errors":         test_errors();
    "admission":      test_admission();
    "pause_headroom": test_pause_headroom();
    "pool_move":      test_pool_move();
    "starvation":     test_starvation();
    "min_raise":      test_min_raise();
    "plane_balance":  test_plane_balance();
    "class_shares":   test_class_shares();
    "isolation":      test_isolation();
    "perf":           test_perf();
    "registers":      test_registers();
    "plane_drain":    test_plane_drain();
    "multicast":      test_multicast();
    default: begin
      bit known;
      error_test(test_name, known);
      if (!known) cover_test(test_name, known);
      if (!known) egress_test(test_name, known);
`ifdef LPPS_TB_DIE
      if (!known) die_test(test_name, known);
`endif
      if (!known) begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    end
  endcase
  finish_test();
end
