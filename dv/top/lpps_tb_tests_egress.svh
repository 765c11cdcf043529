// Tests of the egress read path: XOFF around packet starts, resets with reads in flight and
// double-bit errors in the cell links of the output buffer

// XOFF around packet starts

// One output and class watched, with the packet starts counted from the cycle m_xoff rises.
// A start is counted in two ways, at the first cycle its first beat is valid and at the
// cycle the first beat is taken. The two differ for a first beat held by tready across the
// rise.
int xoff_port = -1;
int xoff_class;
longint xoff_from = -1;
int starts_valid;
int starts_taken;
bit xoff_held;
bit xoff_in_packet;
bit xoff_ready;

always @(ticked) begin
  if (xoff_port >= 0) begin
    logic [TUSER_OUT_W-1:0] user;
    bit valid, ready;
    valid = env.m_tvalid[xoff_port] === 1'b1;
    ready = xoff_ready;
    user  = env.m_tuser[xoff_port*TUSER_OUT_W+:TUSER_OUT_W];
    if (valid && !xoff_in_packet && int'(user[`LPPS_TUO_CLASS]) == xoff_class &&
        xoff_from >= 0 && env.cycle > xoff_from) begin
      if (!xoff_held) starts_valid++;
      if (ready) starts_taken++;
    end
    xoff_held = valid && !ready;
    if (valid && ready) xoff_in_packet = !env.m_tlast[xoff_port];
    xoff_ready = env.m_tready_next[xoff_port];
  end
end

// One rise of m_xoff in a stream of single-cell packets of the watched class. The sink
// decides how full the output buffer is at the rise: always ready (0), stopped for the eight
// cycles before the rise (1), stopped from eight cycles before to three after it (2), or
// ready half of the cycles with a second class mixed in (3). The rise lands on a cycle with
// (cycle mod BEATS_PER_CELL) == phase, a phase of the slot.
task automatic xoff_trial(int mode, int phase, output int valid_count, output int taken_count);
  int port, cls;
  longint rise;
  port = xoff_port;
  cls  = xoff_class;
  for (int k = 0; k < 28; k++) void'(send(0, port, cls, 1));
  if (mode == 3) begin
    env.sink[port].ready_prob = 0.5;
    for (int k = 0; k < 12; k++) void'(send(2 % NUM_PORTS, port, 0, 1));
  end
  wait_cycles(36);
  while ((env.cycle + 2 + 8) % BEATS_PER_CELL != phase) @(ticked);

  // Sink and m_xoff are set at a tick and act from the cycle after the next one
  if (mode == 1 || mode == 2) env.sink[port].stopped = 1;
  wait_cycles(8);
  starts_valid = 0;
  starts_taken = 0;
  rise = env.cycle + 2;
  xoff_from = rise;
  env.sink[port].xoff_forced[cls] = 1;
  if (mode == 1) env.sink[port].stopped = 0;
  if (mode == 2) begin
    wait_cycles(4);
    env.sink[port].stopped = 0;
  end
  wait_cycles(60);
  if (env.board.xoff_rise[port*NUM_CLASSES+cls] != rise)
    env.fail($sformatf(
             "m_xoff rose in cycle %0d, the trial meant %0d",
             env.board.xoff_rise[port*NUM_CLASSES+cls],
             rise
             ));
  valid_count = starts_valid;
  taken_count = starts_taken;
  if (starts_taken > XOFF_LATE_STARTS)
    env.fail($sformatf(
             "out %0d class %0d: %0d packets began (first beat taken) after m_xoff rose in cycle %0d, mode %0d",
             port,
             cls,
             starts_taken,
             rise,
             mode
             ));

  // The class goes on once m_xoff falls, and everything leaves before the next trial
  xoff_from = -1;
  env.sink[port].xoff_forced[cls] = 0;
  env.sink[port].ready_prob = 1.0;
  wait_delivered(3000);
  if (env.board.outstanding > 0)
    env.fail($sformatf(
             "trial mode %0d phase %0d: %0d copies left", mode, phase, env.board.outstanding));
endtask

task automatic test_xoff_window();
  int most_valid[4], most_taken[4];
  xoff_port  = 1 % NUM_PORTS;
  xoff_class = 1;
  xoff_ready = env.m_tready_next[xoff_port];
  for (int mode = 0; mode < 4; mode++) begin
    most_valid[mode] = 0;
    most_taken[mode] = 0;
    for (int phase = 0; phase < BEATS_PER_CELL; phase++) begin
      int valid_count, taken_count;
      xoff_trial(mode, phase, valid_count, taken_count);
      $display(
          "figure: mode %0d phase %0d: %0d packets first valid and %0d first taken after the rise",
          mode, phase, valid_count, taken_count);
      if (valid_count > most_valid[mode]) most_valid[mode] = valid_count;
      if (taken_count > most_taken[mode]) most_taken[mode] = taken_count;
    end
  end
  for (int mode = 0; mode < 4; mode++)
    $display(
        "figure: mode %0d, most packets started after m_xoff rose: %0d first valid, %0d first taken (at most %0d)",
        mode,
        most_valid[mode],
        most_taken[mode],
        XOFF_LATE_STARTS
    );
  xoff_port = -1;
endtask

// Resets of two and three cycles with reads in flight

// Every output reads about a cell per cycle when the reset comes, so reads are taken in the
// cycles before it and their data would arrive in the first cycle after it. A packet offered
// on input 0 in the first cycle after the reset is then the first read at its output. The
// scoreboard takes any cell left over from before the reset as a stray packet.
task automatic test_reset_reads();
  int lengths[4] = '{2, 2, 3, 2};
  int slow;
  slow = 3 % NUM_PORTS;
  for (int trial = 0; trial < 4; trial++) begin
    lpps_packet packet;
    int dest;
    dest = (trial * 5 + 2) % NUM_PORTS;
    foreach (env.source[i]) begin
      uniform_classes(i);
      start_traffic(i, 0.8, LEN_BURSTY);
    end
    foreach (env.sink[j]) env.sink[j].ready_prob = (j == slow) ? 0.3 : 1.0;
    wait_cycles(300 + trial);

    // Input 0 offers one packet in the first cycle after the reset and nothing else
    env.source[0].generating = 0;
    foreach (env.source[0].queue[c]) env.source[0].queue[c].delete();
    env.source[0].queued = 0;
    env.request_reset(lengths[trial]);
    packet = send(0, dest, 2, 3, 40);
    while (env.rst_now) @(ticked);
    while (!env.rst_now) @(ticked);
    wait_cycles(100);
    stop_traffic();
    wait_delivered(20000);
    if (!env.valid_at_release[0] || packet.t_first < env.t_release || !packet.admitted)
      env.fail(
          $sformatf(
          "trial %0d: the packet offered in the first cycle after the reset was not taken", trial));
    else if (env.board.flow_packets[0][dest][2] == 0)
      env.fail($sformatf("trial %0d: the packet from input 0 did not leave at out %0d", trial, dest
               ));
    $display(
        "figure: trial %0d, reset of %0d cycles released in cycle %0d, first packet after it entered in cycle %0d, %0d copies checked",
        trial, lengths[trial], env.t_release, packet.t_first, env.board.checked);
  end
endtask

// Double-bit errors in the cell links of the output buffer, by the position of the linked cell

// A flip into the link word of a chosen cell of a unicast packet. The link write is logged
// by its macro before the shot is offered it, so its entry names the linked cell, and the
// logged cell-store writes name the packet and beat held there. The scoreboard is told at
// once that the packet ends at that cell.
class lpps_link_shot extends lpps_flip_shot;
  lpps_macro_tap cells[$];
  lpps_packet_catalog catalog;
  lpps_scoreboard board;
  int port;
  int position;  // 0 the first cell, 1 a middle cell
  lpps_packet packet;
  int beat;

  function new(logic [255:0] mask, lpps_packet_catalog catalog, lpps_scoreboard board, int port,
               int position);
    super.new(mask);
    this.catalog  = catalog;
    this.board    = board;
    this.port     = port;
    this.position = position;
  endfunction

  function bit accept(lpps_macro_tap macro, logic [255:0] data);
    int linked, id, index;
    longint newest;
    lpps_packet candidate;
    logic [255:0] held;
    if (macro.writes.size() == 0) return 0;
    linked = macro.entry(macro.writes[$].word);

    // Newest cell-store write into the linked cell
    newest = -1;
    foreach (cells[a]) begin
      while (cells[a].writes.size() > 0 && cells[a].writes[0].cycle < lpps_macro_tap::now - 3000)
      void'(cells[a].writes.pop_front());
      foreach (cells[a].writes[m])
      if (cells[a].cell_entry(
              cells[a].writes[m].word, lpps_macro_tap::interleaved[1]
          ) == linked && cells[a].writes[m].cycle > newest) begin
        newest = cells[a].writes[m].cycle;
        held   = cells[a].writes[m].data;
      end
    end
    if (newest < 0) return 0;
    id    = held[31:0];
    index = held[63:32];
    if (!catalog.by_id.exists(id)) return 0;
    candidate = catalog.by_id[id];
    if (candidate.mcast || candidate.dest != port || candidate.ecc_errored || candidate.errored)
      return 0;
    if (index >= candidate.stored_cells || held[CELL_W/2-1:0] !== cell_pattern(
            id, index
        ) [CELL_W/2-1:0])
      return 0;
    case (position)
      0: if (index != 0 || candidate.stored_cells < 3 || candidate.stored_cells > 8) return 0;
      default:
      if (index < 1 || index > candidate.stored_cells - 2 || candidate.stored_cells > 8) return 0;
    endcase
    packet = candidate;
    beat   = index;
    board.cut_after(port, packet, beat);
    return 1;
  endfunction
endclass

// The interface specification cuts the packet whose cell link failed at the cell whose
// link failed, with tlast, tkeep all ones and the error flag on that cell, and lets no
// further beat leave the output. The output stores nothing more, at most nine packets begin
// after the read of the failed word, and the other outputs go on delivering.
task automatic link_error(int position, int port);
  string names[2] = '{"first", "middle"};
  lpps_link_shot shot;
  lpps_macro_tap tap;
  lpps_macro_tap cells[$], links[$];
  logic [31:0] data;
  longint t_error, start;
  string what;
  what = $sformatf("double-bit error in the link of the %s cell of a packet at out %0d",
                   names[position], port);
  shot = new(bit_mask($urandom_range(8), 2), catalog, env.board, port, position);
  find_macros(cells, 1, port, 0, 0);
  find_macros(links, 1, port, `LPPS_TABLE_EGRESS_LINK, 0);
  foreach (cells[k]) begin
    cells[k].logging = 1;
    cells[k].watch   = 1;
  end
  foreach (links[k]) links[k].logging = 1;
  shot.cells = cells;
  clear_error_state();

  // Packets of three to eight cells to the output, with light traffic everywhere
  for (int k = 0; k < 40; k++) void'(send(k % NUM_PORTS, port, k % 2, 3 + k % 6, 20 + k));
  flip_and_wait(1, port, `LPPS_TABLE_EGRESS_LINK, shot, tap, 4000, 4000);
  foreach (cells[k]) cells[k].forget();
  foreach (links[k]) begin
    links[k].logging = 0;
    links[k].writes.delete();
  end
  if (!shot.taken) begin
    env.fail($sformatf("%s: no link write of such a cell in 4,000 cycles", what));
    return;
  end
  $display("figure: %s: link of cell %0d (beat %0d of %s) flipped in cycle %0d", what,
           shot.macro.entry(shot.word), shot.beat, shot.packet.describe(), shot.cycle);
  if (tap == null || tap.hits.size() == 0) begin
    env.fail($sformatf("%s: the flipped link was not read", what));
    return;
  end
  t_error = tap.hits[0].cycle;
  env.board.stop_output(port, t_error, 9);

  // Status, interrupt, log and count
  wait_cycles(ERRLOG_WAIT);
  expect_errlog(shot, `LPPS_ERR_TABLE_UNCORR, what);
  apb_read(ADDR_INT_STATUS, data);
  if (data[4] !== 1'b1) env.fail($sformatf("%s: INT_STATUS %h without FATAL", what, data));
  if (irq !== 1'b1) env.fail($sformatf("%s: irq low", what));
  apb_read(ADDR_ECC_UNCORR, data);
  if (data == 0 || data > tap.hits.size())
    env.fail($sformatf(
             "%s: ECC_UNCORR_COUNT %0d after %0d reads of the word", what, data, tap.hits.size()));

  // The cut packet leaves, and everything for the other outputs leaves before the reset
  wait_cycles(300);
  stop_traffic();
  start = env.cycle;
  while ((!env.sources_idle() || pending_elsewhere(
      port
  ) > 0) && env.cycle - start < 20000)
    @(ticked);
  $display(
      "figure: %s: read in cycle %0d, %0d packets began at out %0d after it (at most 9), %0d held there",
      what, t_error, env.board.stop_starts[port], port, env.board.pending_at(port));
  if (pending_elsewhere(port) > 0)
    env.fail($sformatf(
             "%s: %0d copies for other outputs not delivered", what, pending_elsewhere(port)));
  if (!env.board.cut_done[port])
    env.fail($sformatf(
             "%s: %s did not leave cut after beat %0d", what, shot.packet.describe(), shot.beat));

  // The reset that must follow
  heal_flips();
  foreach (flipped[k]) flipped[k].forget();
  flipped.delete();
  env.request_reset(4);
  while (env.rst_now) @(ticked);
  while (!env.rst_now) @(ticked);
  wait_cycles(2);
  apb_expect(ADDR_INT_STATUS, 0, "after the reset that follows FATAL");
  if (irq !== 1'b0) env.fail("irq high after the reset that follows FATAL");
endtask

// The link word of a packet's last cell is never written for that packet, so it holds what
// an earlier packet left there. After a reset the output allocates its cells in the same
// order again, so a 6-cell packet sent to the idle output right after a reset writes the
// links of the cells that a 3-cell packet takes after the next reset. We flip two bits in
// each of those links and send the 3-cell packet. Its first two links are written again,
// and only the stale link of its last cell is read with the flip. That link is never used,
// so the error must not be reported, the packet leaves unchanged and the output goes on.
task automatic stale_link_error(int port);
  lpps_macro_tap links[$], cells[$];
  logic [255:0] mask;
  lpps_packet primer, packet;
  logic [31:0] data;
  longint t_error, start;
  int words, hit_entry, last_cell;
  bit primed[int];
  lpps_macro_tap hit_tap;
  string what;
  what =
      $sformatf("double-bit error in the stale link of the last cell of a packet at out %0d", port);
  find_macros(links, 1, port, `LPPS_TABLE_EGRESS_LINK, 0);
  find_macros(cells, 1, port, 0, 0);
  stop_traffic();
  wait_delivered(20000);

  // The links that the 6-cell packet writes after a reset
  env.request_reset(4);
  while (env.rst_now) @(ticked);
  while (!env.rst_now) @(ticked);
  foreach (links[k]) begin
    links[k].logging = 1;
    links[k].watch   = 1;
  end
  primer = send(0, port, 0, 6, 64);
  wait_delivered(2000);
  foreach (links[k]) begin
    foreach (links[k].writes[n]) primed[links[k].entry(links[k].writes[n].word)] = 1;
    links[k].logging = 0;
    links[k].writes.delete();
  end

  // The same cells again after the next reset, with their links flipped
  env.request_reset(4);
  while (env.rst_now) @(ticked);
  while (!env.rst_now) @(ticked);
  wait_cycles(20);
  mask = bit_mask($urandom_range(8), 2);
  clear_error_state();
  words = 0;
  foreach (links[k]) flipped.push_back(links[k]);
  foreach (links[k])
    foreach (primed[entry])
      if (links[k].entry(entry % links[k].depth) == entry) begin
        while (links[k].pending_word >= 0) @(ticked);
        links[k].armed[entry%links[k].depth] = mask;
        links[k].pending_word = entry % links[k].depth;
        links[k].pending_mask = mask;
        words++;
        @(ticked);
      end
  wait_cycles(2);
  $display("figure: %s: links of %0d cells written by a 6-cell packet after a reset, flipped",
           what, words);
  if (words == 0) begin
    env.fail($sformatf("%s: no link written by the 6-cell packet", what));
    return;
  end

  // One packet to the idle output, and more behind it once the stale link was read
  foreach (cells[k]) begin
    cells[k].logging = 1;
    cells[k].watch   = 1;
  end
  packet  = send(0, port, 0, 3, 17);
  hit_tap = null;
  start   = env.cycle;
  while (hit_tap == null && env.cycle - start < 600) begin
    @(ticked);
    foreach (links[k]) if (hit_tap == null && links[k].hits.size() > 0) hit_tap = links[k];
  end
  last_cell = -1;
  foreach (cells[k])
    foreach (cells[k].writes[n])
      if (cells[k].writes[n].data[31:0] == packet.id && cells[k].writes[n].data[63:32] == 2)
        last_cell = cells[k].cell_entry(cells[k].writes[n].word, lpps_macro_tap::interleaved[1]);
  foreach (cells[k]) cells[k].forget();
  $display("figure: %s: the last cell is cell %0d, whose link %0s flipped", what, last_cell,
           primed.exists(last_cell) ? "was" : "was not");
  if (hit_tap == null) begin
    env.fail($sformatf("%s: no flipped link word was read in 600 cycles", what));
    return;
  end
  t_error   = hit_tap.hits[0].cycle;
  hit_entry = hit_tap.entry(hit_tap.hits[0].word);
  for (int k = 0; k < 12; k++) void'(send(2 % NUM_PORTS, port, 1, 1));

  // Nothing is reported and the output goes on
  wait_cycles(ERRLOG_WAIT);
  apb_read(ADDR_INT_STATUS, data);
  $display("figure: %s: link of cell %0d read in cycle %0d, INT_STATUS %h afterwards", what,
           hit_entry, t_error, data);
  if (data[4:3] !== 2'b00) env.fail($sformatf("%s: INT_STATUS %h", what, data));
  apb_expect(ADDR_ERRLOG0, 0, what);
  apb_expect(ADDR_ECC_UNCORR, 0, what);
  wait_delivered(2000);
  if (env.board.pending_at(port) > 0)
    env.fail($sformatf("%s: %0d copies held at out %0d", what, env.board.pending_at(port), port));
  heal_flips();
  foreach (flipped[k]) flipped[k].forget();
  flipped.delete();
endtask

task automatic test_link_cells();
  lpps_macro_tap links[$];
  int port;
  port = 5 % NUM_PORTS;
  find_macros(links, 1, port, `LPPS_TABLE_EGRESS_LINK, 0);
  if (links.size() == 0) begin
    env.fail("the output buffer's cell links are held in flops in this build");
    return;
  end
  for (int position = 0; position < 2; position++) begin
    random_setup(run_load, 0);
    foreach (env.sink[j]) env.sink[j].xoff_on_prob = 0.0;
    wait_cycles(100);
    link_error(position, port);
  end
  stale_link_error(port);
  random_setup(run_load, 0);
  foreach (env.sink[j]) env.sink[j].xoff_on_prob = 0.0;
  wait_cycles(100);
endtask

task automatic egress_test(string name, output bit known);
  known = 1;
  case (name)
    "xoff_window": test_xoff_window();
    "reset_reads": test_reset_reads();
    "link_cells":  test_link_cells();
    default:       known = 0;
  endcase
endtask
