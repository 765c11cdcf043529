// Memory errors of the die build: deep crosspoints and replay buffers

localparam int PD_XP_ECC_UNCORR = 'h044;
localparam int PD_XP_ECC_FATAL = 'h048;
localparam int PD_REPLAY_ECC_CORR = 'h04C;
localparam int PD_REPLAY_ECC_UNCORR = 'h050;

// Both memories keep a beat of 128 bits in each word, with its low 64 bits in the first
// register file column. The cell is found by its beat 0 (packet id and cell index in the low
// words), and a later beat by its pattern, which the next writes of that cell carry.
class lpps_beat_shot extends lpps_flip_shot;
  lpps_packet_catalog catalog;
  int beat;
  int port;
  bit by_dest;
  lpps_packet packet;
  int cell_index;
  cell_t pattern;
  bit found;

  function new(logic [255:0] mask, lpps_packet_catalog catalog, int beat, int port, bit by_dest);
    super.new(mask);
    this.catalog = catalog;
    this.beat = beat;
    this.port = port;
    this.by_dest = by_dest;
  endfunction

  function bit accept(lpps_macro_tap macro, logic [255:0] data);
    if (!found) begin
      lpps_packet candidate;
      int id, index;
      id = data[31:0];
      index = data[63:32];
      if (!catalog.by_id.exists(id)) return 0;
      candidate = catalog.by_id[id];
      if (candidate.mcast || candidate.ecc_errored) return 0;
      if ((by_dest ? candidate.dest : candidate.src) != port) return 0;
      if (index >= candidate.beats || index >= candidate.declared_len) return 0;
      pattern = cell_pattern(id, index);
      if (data[63:0] !== pattern[63:0]) return 0;
      packet = candidate;
      cell_index = index;
      found = 1;
      if (beat > 0) return 0;
    end else if (data[63:0] !== pattern[128*beat+:64]) begin
      return 0;
    end

    // A double-bit error leaves the beat as it was read and marks the packet
    if ($countones(mask) > 1) begin
      packet.ecc_errored = 1;
      packet.corrupt[cell_index] = cell_t'(mask) << (128 * beat);
    end
    return 1;
  endfunction
endclass

// First column macros of a memory, by parts of their instance paths
function automatic void find_die_macros(ref lpps_macro_tap found[$], input string scope,
                                        string part, string outside = "");
  found.delete();
  foreach (macro_taps[k]) begin
    string path;
    path = macro_taps[k].path;
    if (lpps_macro_tap::has(
            path, scope
        ) && lpps_macro_tap::has(
            path, part
        ) && lpps_macro_tap::has(
            path, "g_col[0]"
        ) && (outside == "" || !lpps_macro_tap::has(
            path, outside
        )))
      found.push_back(macro_taps[k]);
  end
endfunction

// Arms the shot in every macro of the group and waits until the flipped word has been read.
// The words of both memories are written again before they are read again, so nothing is
// left to heal afterwards.
task automatic die_flip(lpps_macro_tap group[$], lpps_beat_shot shot, string what,
                        output lpps_macro_tap taken);
  longint start;
  taken = null;
  if (group.size() == 0) begin
    env.fail($sformatf("%s: no macro found", what));
    return;
  end
  foreach (group[k]) begin
    group[k].forget();
    group[k].shot  = shot;
    group[k].watch = 1;
  end
  start = env.cycle;
  while (!shot.taken && env.cycle - start < 20000) @(ticked);
  foreach (group[k]) begin
    group[k].shot = null;
    if (group[k] != shot.macro) group[k].watch = 0;
  end
  if (!shot.taken) begin
    env.fail($sformatf("%s: no matching cell was written in %0d macros", what, group.size()));
    return;
  end
  taken = shot.macro;
  start = env.cycle;
  while (taken.hits.size() == 0 && env.cycle - start < 20000) @(ticked);
  if (taken.hits.size() == 0) begin
    env.fail($sformatf("%s: the flipped word was never read", what));
    taken = null;
    return;
  end
  $display("figure: %s: cell %0d of %s, written in cycle %0d, read in cycle %0d", what,
           shot.cell_index, shot.packet.describe(), shot.cycle, taken.hits[0].cycle);
endtask

task automatic clear_ecc_state();
  bit slverr;
  apb_write(ADDR_INT_STATUS, 32'h1C);
  apb_write(ADDR_ECC_CORR, 0);
  apb_write(ADDR_ECC_UNCORR, 0);
  apb_write(ADDR_ERRLOG0, 0);
  for (int p = 0; p < NUM_PLANES; p++) begin
    plane_write(p, PD_INT_STATUS, 'h1F, slverr);
    for (int a = PD_XP_ECC_CORR; a <= PD_REPLAY_ECC_FATAL; a += 4) plane_write(p, a, 0, slverr);
  end
  wait_cycles(3);
endtask

// Error counters and status of both dies. Every read of the flipped word counts once, on the
// die that holds it.
task automatic expect_ecc_registers(int die, int counter, longint reads, int status_bit,
                                    string what);
  logic [31:0] data;
  logic [31:0] want_status;
  bit slverr;
  for (int p = 0; p < NUM_PLANES; p++) begin
    for (int a = PD_XP_ECC_CORR; a <= PD_REPLAY_ECC_FATAL; a += 4) begin
      longint want;
      want = (p == die && a == counter) ? reads : 0;
      plane_read(p, a, data, slverr);
      if (data != want)
        env.fail(
            $sformatf(
            "plane die %0d: counter %03h reads %0d after %s, expected %0d", p, a, data, what, want
            ));
    end
    plane_read(p, PD_INT_STATUS, data, slverr);
    want_status = (p == die) ? (1 << status_bit) : 0;
    if ((data & 'h1C) != want_status)
      env.fail($sformatf(
               "plane die %0d: INT_STATUS %h after %s, expected ECC and FATAL bits %h",
               p,
               data,
               what,
               want_status
               ));
    if (plane_irq[p] !== ((want_status & PD_INT_ENABLE_RESET) != 0))
      env.fail($sformatf("plane die %0d: irq %b after %s", p, plane_irq[p], what));
  end

  apb_expect(ADDR_ECC_CORR, (die < 0 && counter == ADDR_ECC_CORR) ? reads : 0, $sformatf(
             "ECC_CORR_COUNT after %s", what));
  apb_expect(ADDR_ECC_UNCORR, (die < 0 && counter == ADDR_ECC_UNCORR) ? reads : 0, $sformatf(
             "ECC_UNCORR_COUNT after %s", what));
  apb_expect(ADDR_ERRLOG0, 0, $sformatf("ERRLOG0 after %s", what));
  apb_read(ADDR_INT_STATUS, data);
  want_status = (die < 0) ? (1 << status_bit) : 0;
  if ((data & 'h1C) != want_status)
    env.fail(
        $sformatf(
        "port die: INT_STATUS %h after %s, expected ECC and FATAL bits %h", data, what, want_status
        ));
endtask

// One or two flipped bits in one beat of a cell held in a crosspoint of plane die p. A single
// bit is corrected. Two bits leave the beat as read and error the packet, in any beat, and
// nothing is fatal.
task automatic crosspoint_error(int p, int beat, int bits);
  lpps_macro_tap group[$];
  lpps_macro_tap taken;
  lpps_beat_shot shot;
  int dest;
  string what;
  dest = $urandom_range(NUM_PORTS - 1);
  what = $sformatf(
      "%s error in beat %0d of a crosspoint of plane die %0d to output %0d",
      (bits == 1) ? "a single-bit" : "a double-bit",
      beat,
      p,
      dest
  );
  clear_ecc_state();
  shot = new(bit_mask($urandom_range(62, 32), bits), catalog, beat, dest, 1);
  find_die_macros(group, $sformatf("lpps_die_tb.g_plane[%0d].u_die.", p), $sformatf(
                  ".g_out[%0d].u_xpoint.", dest));
  die_flip(group, shot, what, taken);
  if (taken == null) return;

  // A double-bit error after beat 0 comes too late for the header's error
  // flag, so the plane die's transmitter poisons the frame's CRC and the
  // replay carries the flag: one bad frame on the lane toward the port die
  if (bits == 2 && beat > 0) poisoned_frames[TO_PORT][p*NUM_PORTS+dest] += taken.hits.size();
  wait_cycles(ERRLOG_WAIT);
  expect_ecc_registers(p, (bits == 1) ? PD_XP_ECC_CORR : PD_XP_ECC_UNCORR, taken.hits.size(),
                       (bits == 1) ? 2 : 3, what);
  taken.forget();
  clear_ecc_state();
endtask

function automatic void unicast_traffic(real load);
  foreach (env.source[s]) begin
    uniform_classes(s);
    env.source[s].mcast_prob = 0.0;
    start_traffic(s, load, LEN_MIX);
  end
endfunction

task automatic test_die_xp_single();
  unicast_traffic(run_load);
  wait_cycles(500);
  crosspoint_error(1, 0, 1);
  crosspoint_error(3, 2, 1);
  crosspoint_error(0, 3, 1);
endtask

task automatic test_die_xp_double();
  unicast_traffic(run_load);
  wait_cycles(500);
  crosspoint_error(2, 0, 2);
  crosspoint_error(0, 0, 2);
endtask

task automatic test_die_xp_double_later();
  unicast_traffic(run_load);
  wait_cycles(500);
  crosspoint_error(0, 3, 2);
  crosspoint_error(1, 1, 2);
endtask

// Two flipped bits in one beat of a cell in a replay buffer, on a transmit lane of the port die
// or of plane die p. In beat 0 the frame leaves with the error flag. In a later beat the frame
// leaves with a bad CRC, the far die counts it and sends a NAK, and the replay carries the flag.
task automatic replay_error(int p, int beat);
  lpps_macro_tap group [$];
  lpps_macro_tap taken;
  lpps_beat_shot shot;
  link_counts_t  want;
  int port, plane, lane, direction;
  string what;
  port = $urandom_range(NUM_PORTS - 1);
  what = $sformatf(
      "a double-bit error in beat %0d of a replay buffer of %s",
      beat,
      (p < 0) ? "the port die" : $sformatf(
          "plane die %0d", p
      )
  );
  clear_ecc_state();
  clear_link_counters();
  shot = new(bit_mask($urandom_range(62, 32), 2), catalog, beat, port, p >= 0);
  if (p < 0) find_die_macros(group, "lpps_die_tb.dut.", "u_store.", "u_port_side.");
  else find_die_macros(group, $sformatf("lpps_die_tb.g_plane[%0d].u_die.", p), "u_store.");
  die_flip(group, shot, what, taken);
  if (taken == null) return;

  // The lane of the cell: input to its plane from the port die, plane to output otherwise. On
  // the port die the plane is that of the replay buffer that took the flip. The copy is looked
  // up now, while the scoreboard still holds it, and its dispatch must agree.
  if (p < 0) begin
    lpps_copy copy;
    if (!lpps_macro_tap::has(taken.path, "g_plane["))
      env.fail($sformatf("%s: no plane in the path %s", what, taken.path));
    plane = lpps_macro_tap::index_after(taken.path, "g_plane[");
    copy  = copy_of(shot.packet, shot.packet.dest);
    if (copy != null && copy.plane != plane)
      env.fail($sformatf(
               "%s: the flip was taken in the buffer of plane %0d, but %s was dispatched to plane %0d",
               what,
               plane,
               copy.describe(),
               copy.plane
               ));
    direction = TO_PLANE;
  end else begin
    plane = p;
    direction = TO_PORT;
  end
  wait_cycles(400);
  lane = plane * NUM_PORTS + port;
  if (beat == 0) want = '{0, 0, 0, 0, 0, 0};
  else want = '{1, 1, 1, 1, 1, 1};
  expect_link_counts(direction, lane, want, what);
  if (p < 0) expect_ecc_registers(-1, ADDR_ECC_UNCORR, taken.hits.size(), 3, what);
  else expect_ecc_registers(p, PD_REPLAY_ECC_UNCORR, taken.hits.size(), 3, what);
  taken.forget();
  clear_ecc_state();
  clear_link_counters();
endtask

// Beat 0 on the port die and on plane die 1, or a later beat on the die picked by +DIE (-1 for
// the port die), one error per run because a failure there can take a plane down
task automatic test_die_replay_body();
  int die;
  unicast_traffic(run_load);
  wait_cycles(500);
  if ($value$plusargs("DIE=%d", die)) begin
    replay_error(die, (die < 0) ? 2 : 3);
  end else begin
    replay_error(-1, 0);
    replay_error(1, 0);
  end
endtask

// Two flipped bits in the header table of a replay buffer, on the port die (p < 0) or on plane
// die p. The frame of that entry leaves with a bad CRC at every transmission, the lane goes down
// at the replay limit, and the die sets FATAL rather than ECC_UNCORR. The core must be reset
// after that, so the traffic checks and the port die's assertions are off until the reset.
task automatic replay_header_error(int p);
  lpps_die_ram_pkg::lpps_ram_tap group[$];
  lpps_die_ram_pkg::lpps_ram_tap taken;
  logic [31:0] data;
  bit slverr;
  longint start, written;
  int plane;
  string what, scope;
  what = $sformatf(
      "a double-bit error in a replay buffer header of %s",
      (p < 0) ? "the port die" : $sformatf(
          "plane die %0d", p
      )
  );
  scope = (p < 0) ? "lpps_die_tb.dut." : $sformatf("lpps_die_tb.g_plane[%0d].u_die.", p);
  clear_ecc_state();
  clear_link_counters();
  foreach (lpps_die_ram_pkg::ram_taps[k]) begin
    lpps_die_ram_pkg::lpps_ram_tap tap;
    tap = lpps_die_ram_pkg::ram_taps[k];
    if (lpps_macro_tap::has(
            tap.path, scope
        ) && lpps_macro_tap::has(
            tap.path, "u_store."
        ) && tap.depth == `LPPS_LINK_DEPTH)
      group.push_back(tap);
  end
  if (group.size() == 0) begin
    env.fail($sformatf("%s: no header table found", what));
    return;
  end
  lpps_die_ram_pkg::flip_owner = null;
  foreach (group[k]) begin
    group[k].forget();
    group[k].mask  = bit_mask(5, 2);
    group[k].armed = 1;
    group[k].watch = 1;
  end
  start = env.cycle;
  taken = null;
  while (taken == null && env.cycle - start < 20000) begin
    @(ticked);
    foreach (group[k]) if (group[k].taken) taken = group[k];
  end
  foreach (group[k]) if (group[k] != taken) group[k].forget();
  if (taken == null || !lpps_macro_tap::has(taken.path, "g_plane[")) begin
    env.fail($sformatf("%s: no header written in %0d tables", what, group.size()));
    return;
  end
  plane   = lpps_macro_tap::index_after(taken.path, "g_plane[");
  written = env.cycle;

  $assertoff(0, dut);
  env.muted = 1;

  // The counts are read once the lane is down, when its replay buffer is empty and the word is
  // no longer read
  start = env.cycle;
  data = 0;
  while (data[6] !== 1'b1 && env.cycle - start < 3000) apb_read(ADDR_INT_STATUS, data);
  wait_cycles(ERRLOG_WAIT);
  taken.counting = 0;
  $display("figure: %s: word %0d of a table of plane %0d written in cycle %0d, read %0d times",
           what, taken.word, plane, written, taken.reads);
  if (taken.reads == 0) test_fail($sformatf("%s: the flipped header was never read", what));

  // Status and counts of the die that holds the table
  apb_read(ADDR_INT_STATUS, data);
  if (data[4] !== 1'b1 || data[6] !== 1'b1 || (p < 0 && data[3] !== 1'b0))
    test_fail($sformatf(
              "%s: port die INT_STATUS %h, expected FATAL and LINK_DOWN%s",
              what,
              data,
              (p < 0) ? " without ECC_UNCORR" : ""
              ));
  if (irq !== 1'b1) test_fail($sformatf("%s: port die irq low", what));
  apb_read(ADDR_ECC_UNCORR, data);
  if (data != ((p < 0) ? taken.reads : 0))
    test_fail($sformatf("%s: port die ECC_UNCORR_COUNT %0d", what, data));
  read_link_counters();
  if (p < 0 && port_link[LINK_REPLAY][plane] < `LPPS_LINK_REPLAY_LIMIT)
    test_fail($sformatf(
              "%s: port die REPLAY_COUNT[%0d] %0d, below the limit of %0d",
              what,
              plane,
              port_link[LINK_REPLAY][plane],
              `LPPS_LINK_REPLAY_LIMIT
              ));
  for (int q = 0; q < NUM_PLANES; q++) begin
    for (int a = PD_XP_ECC_CORR; a <= PD_REPLAY_ECC_FATAL; a += 4) begin
      longint want;
      want = (q == p && a == PD_REPLAY_ECC_FATAL) ? taken.reads : 0;
      plane_read(q, a, data, slverr);
      if (data != want)
        test_fail($sformatf(
                  "%s: plane die %0d counter %03h reads %0d, expected %0d", what, q, a, data, want
                  ));
    end
  end
  if (p >= 0) begin
    plane_read(p, PD_INT_STATUS, data, slverr);
    if (data[4] !== 1'b1 || data[3] !== 1'b0)
      test_fail($sformatf(
                "%s: plane die INT_STATUS %h, expected FATAL without ECC_UNCORR", what, data));
    plane_read(p, PD_LANE_DOWN, data, slverr);
    if (data[31:16] == 0)
      test_fail($sformatf(
                "%s: plane die LANE_DOWN %h without a lane at the replay limit", what, data));
  end

  // The plane went down in use, so the port die holds its lanes down until the reset, well past
  // the quiet time and a bring-up
  wait_cycles(4 * `LPPS_LINK_TIMER);
  apb_read(ADDR_LANE_UP + 4 * plane, data);
  if (data != 0)
    test_fail($sformatf("%s: LANE_UP[%0d] %h, expected the plane held down", what, plane, data));
  taken.forget();

  // Both dies reset, then traffic is checked again from the first cycle
  plane_follow_port = 1;
  env.request_reset(6);
  while (env.rst_now) @(ticked);
  while (!env.rst_now) @(ticked);
  env.muted = 0;
  $asserton(0, dut);
  $display("figure: %0d traffic checks muted between the error and the reset", env.muted_count);
  env.muted_count = 0;
  wait_cycles(2);
  apb_expect(ADDR_INT_STATUS, 0, "after the reset that follows FATAL");
  wait_planes('1, 5000, "bring-up after the reset that follows FATAL");
  clear_link_counters();
  unicast_traffic(run_load);
  wait_cycles(1500);
endtask

// On the die picked by +DIE, -1 for the port die
task automatic test_die_replay_header();
  int die;
  if (!$value$plusargs("DIE=%d", die)) die = -1;
  unicast_traffic(run_load);
  wait_cycles(500);
  replay_header_error(die);
endtask

task automatic die_ecc_test(string name, output bit known);
  known = 1;
  case (name)
    "die_xp_single":       test_die_xp_single();
    "die_xp_double":       test_die_xp_double();
    "die_xp_double_later": test_die_xp_double_later();
    "die_replay_body":     test_die_replay_body();
    "die_replay_header":   test_die_replay_header();
    default:               known = 0;
  endcase
endtask
