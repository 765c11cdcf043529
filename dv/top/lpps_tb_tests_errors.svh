// Tests of memory errors, drain stability, flow statistics, group rewrites and resets

localparam int ERRLOG_WAIT = 40;

lpps_packet_catalog catalog = new();
lpps_macro_tap flipped[$];
logic [31:0] data_word;

always @(ticked) begin
  lpps_macro_tap::now = env.cycle;
  foreach (env.source[k]) catalog.note(env.source[k].current);
end

// Memory errors

function automatic logic [255:0] bit_mask(int first, int count = 1);
  logic [255:0] mask;
  mask = '0;
  for (int b = first; b < first + count; b++) mask[b] = 1'b1;
  return mask;
endfunction

function automatic string store_name(bit egress, int store);
  return $sformatf(
      "%s %s",
      egress ? "egress" : "ingress",
      (store == 0) ? "cell store" : $sformatf(
          "table %0d", store
      )
  );
endfunction

// Flips the bits of a shot into the next accepted write of one store or table.
// Returns the macro that took the flip, once the flipped word has been read.
task automatic flip_and_wait(input bit egress, int port, int store, lpps_flip_shot shot,
                             output lpps_macro_tap taken, input longint arm_limit = 20000,
                             input longint limit = 20000);
  lpps_macro_tap group[$];
  longint start;
  bit known;
  taken = null;
  find_macros(group, egress, port, store, 0);
  if (group.size() == 0) begin
    env.fail($sformatf("no macro holds the %s of port %0d", store_name(egress, store), port));
    return;
  end
  foreach (group[k]) begin
    group[k].shot  = shot;
    group[k].watch = 1;
  end

  start = env.cycle;
  while (!shot.taken && env.cycle - start < arm_limit) @(ticked);
  foreach (group[k]) begin
    group[k].shot = null;
    if (group[k] != shot.macro) group[k].watch = 0;
  end
  if (!shot.taken) return;

  taken = shot.macro;
  known = 0;
  foreach (flipped[k]) if (flipped[k] == taken) known = 1;
  if (!known) flipped.push_back(taken);
  start = env.cycle;
  while (taken.hits.size() == 0 && env.cycle - start < limit) @(ticked);
endtask

// Holds back the traffic that a table only sees when something upstream waits. A flow list
// is bypassed while its copies are requested at once, so one flow gets more copies than its
// requests in flight behind an output whose class 0 is capped at LMAX and not read.
task automatic stall_for(int store, int port, lpps_flip_shot shot);
  longint start;
  int output_port;
  output_port = (port + 1) % NUM_PORTS;
  if (store == `LPPS_TABLE_OFFER) begin
    apb_write(ADDR_PLANE_EN, 0);
  end else if (store == `LPPS_TABLE_FLOW_LINK) begin
    env.sink[output_port].stopped = 1;
    apb_write(ADDR_POOL_CAP, LMAX);
    for (int k = 0; k < LMAX + 32; k++) void'(send(port, output_port, 0, 1));
  end else begin
    return;
  end
  start = env.cycle;
  while (!shot.taken && env.cycle - start < 2500) @(ticked);
  if (store == `LPPS_TABLE_OFFER) begin
    apb_write(ADDR_PLANE_EN, PLANES_ALL);
  end else begin
    apb_write(ADDR_POOL_CAP, EBUF_CELLS - 3 * LMAX);
    env.sink[output_port].stopped = 0;
  end
endtask

// Puts back every flipped bit that has not been overwritten, so later reads are clean
task automatic heal_flips();
  foreach (flipped[k]) begin
    lpps_macro_tap tap;
    tap = flipped[k];
    foreach (tap.armed[word]) begin
      while (tap.pending_word >= 0) @(ticked);
      tap.pending_word = word;
      tap.pending_mask = tap.armed[word];
      tap.armed.delete(word);
      @(ticked);
    end
  end
  wait_cycles(2);
endtask

// Errors the flipped words produced, counted by the bits each read found flipped
function automatic void count_hits(output longint corrected, output longint uncorrectable);
  corrected = 0;
  uncorrectable = 0;
  foreach (flipped[k]) begin
    corrected += flipped[k].earlier_corrected;
    uncorrectable += flipped[k].earlier_uncorrectable;
    foreach (flipped[k].hits[n])
    if (flipped[k].hits[n].bits == 1) corrected++;
    else uncorrectable++;
  end
endfunction

task automatic clear_error_state();
  apb_write(ADDR_ERRLOG0, 0);
  apb_write(ADDR_INT_STATUS, 32'h1C);
  wait_cycles(3);
endtask

task automatic expect_errlog(lpps_flip_shot shot, int kind, string what);
  logic [31:0] log0, log1, want;
  lpps_macro_tap tap;
  tap = shot.macro;
  want = 1 | (kind << 1) | (tap.egress << 4) | env.errlog_port(tap.port) |
      (tap.entry(shot.word) << 16);
  apb_read(ADDR_ERRLOG0, log0);
  apb_read(ADDR_ERRLOG1, log1);
  if (log0 !== want)
    test_fail($sformatf(
              "%s: ERRLOG0 %h, expected %h (kind %0d, %s port %0d, entry %0d)",
              what,
              log0,
              want,
              kind,
              tap.egress ? "egress" : "ingress",
              tap.port,
              tap.entry(
                  shot.word
              )
              ));
  if (log1[15:12] !== 4'(tap.store) || log1[10:0] == 0 || log1[31:16] != 0 || log1[11] != 0)
    test_fail($sformatf("%s: ERRLOG1 %h, expected table %0d and a syndrome", what, log1, tap.store
              ));
endtask

// Every error read so far is counted, and the counters go back to zero
task automatic check_error_counts();
  longint corrected, uncorrectable;
  heal_flips();
  wait_cycles(ERRLOG_WAIT);
  count_hits(corrected, uncorrectable);
  $display("figure: flipped words read %0d times with one bad bit, %0d times with two", corrected,
           uncorrectable);
  apb_expect(ADDR_ECC_CORR, 32'(corrected), "ECC_CORR_COUNT");
  apb_expect(ADDR_ECC_UNCORR, 32'(uncorrectable), "ECC_UNCORR_COUNT");
  if (corrected + uncorrectable == 0) env.fail("no flipped word was read");
  apb_write(ADDR_ECC_CORR, 0);
  apb_write(ADDR_ECC_UNCORR, 0);
  apb_write(ADDR_INT_STATUS, 32'h1C);
  foreach (flipped[k]) flipped[k].forget();
  flipped.delete();
endtask

// The cell address of a store word is found from the cell links: each link written
// names the cell that follows the linked cell in its packet.
task automatic check_cell_layout(bit egress, int port);
  lpps_macro_tap cells[$], links[$], taps[$];
  bit found;
  find_macros(cells, egress, port, 0, 0);
  find_macros(links, egress, port, egress ? `LPPS_TABLE_EGRESS_LINK : `LPPS_TABLE_CELL_LINK);
  if (links.size() == 0) return;
  taps = {cells, links};
  foreach (taps[k]) begin
    taps[k].logging = 1;
    taps[k].watch   = 1;
  end
  wait_cycles(400);
  foreach (taps[k]) begin
    taps[k].logging = 0;
    taps[k].watch   = 0;
  end

  found = 0;
  for (int layout = 0; layout < 2; layout++) begin
    int position[longint];
    int matched, seen;
    foreach (cells[k])
    foreach (cells[k].writes[n]) begin
      longint name;
      name = {cells[k].writes[n].data[31:0], cells[k].writes[n].data[63:32]};
      position[name] = cells[k].cell_entry(cells[k].writes[n].word, layout);
    end
    matched = 0;
    seen = 0;
    foreach (links[k])
    foreach (links[k].writes[n]) begin
      int linked, next;
      linked = links[k].entry(links[k].writes[n].word);
      next   = links[k].writes[n].data[10:0];
      foreach (position[name]) begin
        if (position[name] != linked || !position.exists(name + 1)) continue;
        seen++;
        if (position[name+1] == next) matched++;
      end
    end
    $display("figure: %s cells of port %0d, %s banks: %0d of %0d links name the next cell",
             egress ? "egress" : "ingress", port, layout ? "interleaved" : "stacked", matched,
             seen);
    if (seen >= 10 && matched == seen) begin
      lpps_macro_tap::interleaved[egress] = layout;
      found = 1;
    end
  end
  foreach (taps[k]) taps[k].writes.delete();
  if (!found) env.fail("no cell address layout agrees with the cell links");
endtask

task automatic ecc_traffic(bit mixed);
  apb_write(ADDR_MCAST_GROUP + 4 * 1, $urandom_range(PORT_MASK, 1));
  apb_write(ADDR_MCAST_GROUP + 4 * 2, PORT_MASK);
  if (mixed) set_class(1, 1, 4);
  random_setup(run_load, mixed);
  wait_cycles(1000);
endtask

// One flipped bit in each store and in every side table that is a macro in this build
task automatic test_ecc_corrected();
  int stores[$];
  logic [31:0] data;
  ecc_traffic(1);
  check_cell_layout(0, $urandom_range(NUM_PORTS - 1));
  check_cell_layout(1, $urandom_range(NUM_PORTS - 1));
  stores = '{
      0,
      `LPPS_TABLE_CELL_LINK,
      `LPPS_TABLE_FREE_RING,
      `LPPS_TABLE_FLOW_LINK,
      `LPPS_TABLE_VOQ_LINK,
      `LPPS_TABLE_OFFER
  };
  for (int side = 0; side < 2; side++) begin
    if (side == 1)
      stores = '{0, `LPPS_TABLE_CONTEXT, `LPPS_TABLE_EGRESS_LINK, `LPPS_TABLE_EGRESS_FREE};
    foreach (stores[k]) begin
      lpps_macro_tap group[$];
      lpps_flip_shot shot;
      lpps_macro_tap tap;
      int port;
      string what;
      find_macros(group, side, 0, stores[k], 0);
      if (group.size() == 0) continue;

      // A table that a port leaves idle at this load is tried at other ports
      tap = null;
      for (int attempt = 0; attempt < 4; attempt++) begin
        port = $urandom_range(NUM_PORTS - 1);
        shot = new(bit_mask($urandom_range(stores[k] == 0 ? group[0].width - 1 : 9)));
        clear_error_state();
        fork
          stall_for(stores[k], port, shot);
        join_none
        flip_and_wait(side, port, stores[k], shot, tap, 3000, 5000);
        if (tap != null && tap.hits.size() > 0) break;
        $display("figure: %s of port %0d, try %0d: %s", store_name(side, stores[k]), port, attempt,
                 (tap == null) ? "no write to flip" : $sformatf
                 ("word %0d flipped in cycle %0d was not read", shot.word, shot.cycle));
        heal_flips();
        if (tap != null) begin
          tap.forget();
          void'(flipped.pop_back());
        end
        tap = null;
      end
      what = $sformatf("single-bit error in the %s of port %0d", store_name(side, stores[k]), port);
      if (tap == null) begin
        env.fail($sformatf("%s: no flipped word read in four tries", what));
        continue;
      end
      wait_cycles(ERRLOG_WAIT);
      $display("figure: %s, word %0d flipped in cycle %0d, read in cycle %0d", what, shot.word,
               shot.cycle, tap.hits[0].cycle);
      expect_errlog(shot, (stores[k] == 0) ? `LPPS_ERR_CELL_CORR : `LPPS_ERR_TABLE_CORR, what);
      apb_read(ADDR_INT_STATUS, data);
      if (stores[k] == 0 && data[2] !== 1'b1)
        env.fail($sformatf("%s: INT_STATUS %h without ECC_CORR", what, data));
      if (data[4:3] != 0) env.fail($sformatf("%s: INT_STATUS %h", what, data));
      heal_flips();
      wait_cycles(ERRLOG_WAIT);
    end
  end

  stop_traffic();
  release_sinks();
  wait_delivered(50000);
  check_error_counts();
endtask

// Two flipped bits in one cell of a packet, at the first cell and at a later one, in each store
task automatic test_ecc_uncorrectable();
  logic [31:0] data;
  lpps_packet victims[$];
  ecc_traffic(0);
  foreach (env.source[i]) env.source[i].mcast_prob = 0.0;
  for (int round = 0; round < 4; round++) begin
    lpps_cell_shot shot;
    lpps_macro_tap tap;
    int port, side, first;
    string what;
    side = round / 2;
    port = $urandom_range(NUM_PORTS - 1);
    first = $urandom_range(62, 32);
    shot = new(bit_mask(first, 2), catalog);
    shot.want_beat = (round % 2 == 0) ? 0 : -1;
    shot.later_only = (round % 2 == 1);
    clear_error_state();
    if (irq !== 1'b0) begin
      apb_read(ADDR_INT_STATUS, data);
      env.fail($sformatf("irq high before the double-bit error, INT_STATUS %h", data));
    end

    flip_and_wait(side, port, 0, shot, tap);
    if (tap == null || tap.hits.size() == 0) begin
      env.fail($sformatf(
               "no cell of the %s of port %0d was flipped and read", store_name(side, 0), port));
      continue;
    end
    what = $sformatf(
        "double-bit error in cell %0d of %s in the %s of port %0d",
        shot.beat,
        shot.packet.describe(),
        store_name(
            side, 0
        ),
        port
    );
    victims.push_back(shot.packet);
    wait_cycles(ERRLOG_WAIT);
    $display("figure: %s, flipped in cycle %0d, read in cycle %0d", what, shot.cycle,
             tap.hits[0].cycle);
    expect_errlog(shot, `LPPS_ERR_CELL_UNCORR, what);
    apb_read(ADDR_INT_STATUS, data);
    if (data[3] !== 1'b1 || data[4] !== 1'b0)
      env.fail($sformatf("%s: INT_STATUS %h, expected ECC_UNCORR alone", what, data));
    if (irq !== 1'b1) env.fail($sformatf("%s: irq low", what));
    heal_flips();
    wait_cycles(ERRLOG_WAIT);
  end

  stop_traffic();
  release_sinks();
  wait_delivered(50000);
  foreach (victims[k])
    if (env.board.outstanding == 0 && victims[k].copies != 1)
      env.fail($sformatf("%s has %0d copies", victims[k].describe(), victims[k].copies));
  check_error_counts();
endtask

// First of the two bits a fatal test flips. The input buffer lists get check bits above their
// data, so the lists stay intact. The resequencer stops its output on an uncorrectable link, so
// its data bits can be flipped at any build size.
function automatic int check_bit(int store);
  case (store)
    `LPPS_TABLE_CELL_LINK, `LPPS_TABLE_EGRESS_LINK: return 11;
    `LPPS_TABLE_VOQ_LINK: return 49;
    `LPPS_TABLE_FLOW_LINK: return 21;
    default: return 0;
  endcase
endfunction

// Reports a failure even while the traffic checks are muted
function automatic void test_fail(string text);
  bit muted;
  muted = env.muted;
  env.muted = 0;
  env.fail(text);
  env.muted = muted;
endfunction

// A double-bit error in a control table is fatal: status, interrupt and log, then a reset
task automatic fatal_error(bit egress, int store);
  lpps_flip_shot shot;
  lpps_macro_tap tap;
  logic [31:0] data;
  int port;
  string what;
  port = $urandom_range(NUM_PORTS - 1);
  what = $sformatf("double-bit error in the %s of port %0d", store_name(egress, store), port);
  shot = new(bit_mask(check_bit(store), 2));
  clear_error_state();
  if (irq !== 1'b0) env.fail($sformatf("%s: irq high before the error", what));
  fork
    stall_for(store, port, shot);
  join_none
  flip_and_wait(egress, port, store, shot, tap);
  if (tap == null || tap.hits.size() == 0) begin
    env.fail($sformatf("%s: no flipped word was read", what));
    return;
  end

  // The core must be reset after this, so neither its traffic nor its assertions are checked
  $assertoff(0, dut);
  env.muted = 1;
  wait_cycles(ERRLOG_WAIT);
  $display("figure: %s, flipped in cycle %0d, read in cycle %0d", what, shot.cycle,
           tap.hits[0].cycle);
  expect_errlog(shot, `LPPS_ERR_TABLE_UNCORR, what);
  apb_read(ADDR_INT_STATUS, data);
  if (data[4] !== 1'b1) test_fail($sformatf("%s: INT_STATUS %h without FATAL", what, data));
  if (irq !== 1'b1) test_fail($sformatf("%s: irq low", what));
  apb_read(ADDR_ECC_UNCORR, data);
  if (data == 0) test_fail($sformatf("%s: ECC_UNCORR_COUNT is 0", what));

  heal_flips();
  foreach (flipped[k]) flipped[k].forget();
  flipped.delete();
  env.request_reset(4);
  while (env.rst_now) @(ticked);
  while (!env.rst_now) @(ticked);
  env.muted = 0;
  $asserton(0, dut);
  $display("figure: %0d traffic checks muted between the error and the reset", env.muted_count);
  env.muted_count = 0;
  wait_cycles(2);
  apb_expect(ADDR_INT_STATUS, 0, "after the reset that follows FATAL");
  apb_expect(ADDR_ERRLOG0, 0, "after the reset that follows FATAL");
  if (irq !== 1'b0) env.fail("irq high after the reset that follows FATAL");
endtask

task automatic test_ecc_fatal();
  ecc_traffic(0);
  fatal_error(0, `LPPS_TABLE_CELL_LINK);
  wait_cycles(1500);
  fatal_error(0, `LPPS_TABLE_VOQ_LINK);
  wait_cycles(1500);
endtask

// The resequencer's completed-packet links, corrected and then fatal
task automatic test_ecc_packet_links();
  lpps_flip_shot shot;
  lpps_macro_tap tap;
  int port;
  string what;
  ecc_traffic(0);
  port = $urandom_range(NUM_PORTS - 1);
  what = $sformatf("single-bit error in the %s of port %0d", store_name(1, `LPPS_TABLE_PACKET_LINK),
                   port);
  shot = new(bit_mask($urandom_range(9)));
  clear_error_state();
  flip_and_wait(1, port, `LPPS_TABLE_PACKET_LINK, shot, tap);
  if (tap == null || tap.hits.size() == 0)
    env.fail($sformatf("%s: no flipped word was read", what));
  else begin
    wait_cycles(ERRLOG_WAIT);
    expect_errlog(shot, `LPPS_ERR_TABLE_CORR, what);
    apb_read(ADDR_ECC_CORR, data_word);
    if (data_word != tap.hits.size())
      env.fail($sformatf("%s: ECC_CORR_COUNT %0d after %0d reads", what, data_word, tap.hits.size()
               ));
  end
  heal_flips();
  foreach (flipped[k]) flipped[k].forget();
  flipped.delete();
  wait_cycles(ERRLOG_WAIT);
  apb_write(ADDR_ECC_CORR, 0);
  fatal_error(1, `LPPS_TABLE_PACKET_LINK);
  wait_cycles(1500);
endtask

// Output buffer control tables

function automatic longint pending_elsewhere(int port);
  longint total = 0;
  for (int j = 0; j < NUM_PORTS; j++) if (j != port) total += env.board.pending_at(j);
  return total;
endfunction

// Packets that may begin at the output after the read of the failed word
function automatic int stop_allowance(int store);
  return (store == `LPPS_TABLE_PACKET_LINK) ? 7 : 9;
endfunction

// The packet whose cell link took the flip is cut after the linked cell. The link word holds
// the next cell, so the two cells are named by writes into the cell store at both entries
// that carry the same packet id and consecutive beats.
task automatic predict_cut(int port, lpps_flip_shot shot, lpps_macro_tap cells[$]);
  int linked, next, found_beat;
  longint start, closest;
  lpps_packet found;
  while (!shot.taken) @(ticked);
  linked = shot.macro.entry(shot.word);
  next   = shot.data[$clog2(EBUF_CELLS)-1:0];
  found  = null;
  start  = env.cycle;
  while (found == null && env.cycle - start < 2000) begin
    @(ticked);
    closest = -1;
    foreach (cells[a])
    foreach (cells[a].writes[m]) begin
      macro_write_t first;
      first = cells[a].writes[m];
      if (cells[a].cell_entry(first.word, lpps_macro_tap::interleaved[1]) != linked) continue;
      foreach (cells[b])
      foreach (cells[b].writes[n]) begin
        macro_write_t second;
        longint distance;
        bit follows;
        second = cells[b].writes[n];
        follows = second.data[31:0] == first.data[31:0] &&
            second.data[63:32] == first.data[63:32] + 1 && catalog.by_id.exists(first.data[31:0]);
        if (!follows || cells[b].cell_entry(second.word, lpps_macro_tap::interleaved[1]) != next)
          continue;
        distance = (first.cycle > shot.cycle) ? first.cycle - shot.cycle : shot.cycle - first.cycle;
        if (closest < 0 || distance < closest) begin
          closest = distance;
          found = catalog.by_id[first.data[31:0]];
          found_beat = first.data[63:32];
        end
      end
    end
  end
  foreach (cells[k]) begin
    cells[k].logging = 0;
    cells[k].watch   = 0;
    cells[k].writes.delete();
  end
  if (found == null) begin
    env.fail($sformatf(
             "no pair of cell store writes names cells %0d and %0d of out %0d, whose link failed",
             linked,
             next,
             port
             ));
    return;
  end
  env.board.cut_after(port, found, found_beat);
  $display("figure: the failed link is that of cell %0d (beat %0d of %s)", linked, found_beat,
           found.describe());
endtask

// Two flipped data bits in one table word of an output. The traffic checks and assertions
// stay on, so nothing but the stop rule's packets may leave the hit output.
task automatic egress_fatal(int store, int port);
  lpps_flip_shot shot;
  lpps_macro_tap tap;
  lpps_macro_tap cells[$];
  logic [31:0] data;
  longint delivered[NUM_PORTS];
  longint t_error, start, settled;
  string what;
  what = $sformatf("double-bit error in the %s of port %0d", store_name(1, store), port);
  shot = new(bit_mask($urandom_range(8), 2));
  clear_error_state();
  if (irq !== 1'b0) env.fail($sformatf("%s: irq high before the error", what));
  if (store == `LPPS_TABLE_EGRESS_LINK) begin
    // The linked cell may be written well before its link, so logging starts early
    find_macros(cells, 1, port, 0, 0);
    foreach (cells[k]) begin
      cells[k].logging = 1;
      cells[k].watch   = 1;
    end
    wait_cycles(500);
    fork
      predict_cut(port, shot, cells);
    join_none
  end
  flip_and_wait(1, port, store, shot, tap);
  if (tap == null || tap.hits.size() == 0) begin
    env.fail($sformatf("%s: no flipped word was read", what));
    return;
  end
  t_error = tap.hits[0].cycle;
  env.board.stop_output(port, t_error, stop_allowance(store));
  foreach (delivered[j]) delivered[j] = env.board.out_packets[j];

  // Status, interrupt, log and count
  wait_cycles(ERRLOG_WAIT);
  $display("figure: %s, word %0d flipped in cycle %0d, read in cycle %0d", what, shot.word,
           shot.cycle, t_error);
  expect_errlog(shot, `LPPS_ERR_TABLE_UNCORR, what);
  apb_read(ADDR_INT_STATUS, data);
  if (data[4] !== 1'b1) env.fail($sformatf("%s: INT_STATUS %h without FATAL", what, data));
  if (irq !== 1'b1) env.fail($sformatf("%s: irq low", what));
  apb_read(ADDR_ECC_UNCORR, data);
  if (data == 0 || data > tap.hits.size())
    env.fail($sformatf(
             "%s: ECC_UNCORR_COUNT %0d after %0d reads of the word", what, data, tap.hits.size()));

  // Other outputs keep delivering
  wait_cycles(2000);
  for (int j = 0; j < NUM_PORTS; j++) begin
    if (j == port) continue;
    if (env.board.out_packets[j] == delivered[j])
      env.fail($sformatf("%s: out %0d delivered nothing in 2,000 cycles after the error", what, j));
  end

  // Everything for the other outputs leaves, while the hit output holds its copies until reset
  stop_traffic();
  start = env.cycle;
  while ((!env.sources_idle() || pending_elsewhere(
      port
  ) > 0) && env.cycle - start < 20000)
    @(ticked);
  settled = env.cycle - start;
  $display(
      "figure: %s: %0d packets began at out %0d after the read (at most %0d), %0d held there, the other outputs drained in %0d cycles",
      what, env.board.stop_starts[port], port, stop_allowance(store), env.board.pending_at(port),
      settled);
  if (pending_elsewhere(port) > 0)
    env.fail($sformatf(
             "%s: %0d copies for other outputs not delivered", what, pending_elsewhere(port)));
  if (env.board.cut_packet[port] != null && !env.board.cut_done[port])
    env.fail($sformatf(
             "%s: %s did not leave cut after beat %0d",
             what,
             env.board.cut_packet[port].describe(),
             env.board.cut_beat[port]
             ));

  // The reset that must follow
  heal_flips();
  foreach (flipped[k]) flipped[k].forget();
  flipped.delete();
  env.request_reset(4);
  while (env.rst_now) @(ticked);
  while (!env.rst_now) @(ticked);
  wait_cycles(2);
  apb_expect(ADDR_INT_STATUS, 0, "after the reset that follows FATAL");
  apb_expect(ADDR_ERRLOG0, 0, "after the reset that follows FATAL");
  if (irq !== 1'b0) env.fail("irq high after the reset that follows FATAL");
endtask

// Tables held in flops at a build's size have no check bits, so only the macros are tried.
// The resequencer's packet links follow the same test with their own stop rule.
task automatic test_ecc_egress_fatal();
  int stores[$];
  int only, tried;
  stores = '{
      `LPPS_TABLE_CONTEXT,
      `LPPS_TABLE_EGRESS_LINK,
      `LPPS_TABLE_EGRESS_FREE,
      `LPPS_TABLE_PACKET_LINK
  };
  if ($value$plusargs("TABLE=%d", only)) stores = '{only};
  tried = 0;
  foreach (stores[k]) begin
    lpps_macro_tap group[$];
    int port;
    port = $urandom_range(NUM_PORTS - 1);
    find_macros(group, 1, port, stores[k]);
    if (group.size() == 0) begin
      $display("figure: the %s is held in flops in this build, so it has no check bits",
               store_name(1, stores[k]));
      continue;
    end
    ecc_traffic(0);
    egress_fatal(stores[k], port);
    tried++;
    wait_cycles(500);
  end
  if (tried == 0) env.fail("no output buffer table of this build is a macro");
  ecc_traffic(0);
  wait_cycles(1500);
endtask

// Use case 4: plane 2 drained under load while a long packet crosses it, then three planes

// Dispatch cycle from which plane 2 must take no copy, or -1
longint plane2_closed = -1;

always @(ticked) begin
  if (plane2_closed >= 0 && env.cycle - 2 >= plane2_closed)
    for (int i = 0; i < NUM_PORTS; i++)
    if (env.disp_res_valid[i] === 1'b1 && env.disp_res_plane[i*`LPPS_PLANE_W+:`LPPS_PLANE_W] == 2)
      env.fail($sformatf(
               "input %0d: copy dispatched to plane 2 in cycle %0d, after its enable was cleared",
               i,
               env.cycle - 2
               ));
end

// Sends an LMAX-cell packet from input src to a group whose offsets would put it on plane 2
// now. Copies of the group that are dispatched before it can still move it elsewhere.
function automatic void send_toward_plane2(int src);
  int dest, cls;
  for (int k = 0; k < 64; k++) begin
    int offset[NUM_PLANES];
    bit first;
    dest   = $urandom_range(NUM_PORTS - 1);
    cls    = $urandom_range(NUM_CLASSES - 1);
    offset = env.model[src].flow[dest][cls].offset;
    first  = 1;
    for (int p = 0; p < NUM_PLANES; p++)
    if ((p < 2 && offset[p] >= offset[2]) || (p > 2 && offset[p] > offset[2])) first = 0;
    if (first) break;
  end
  void'(send(src, dest, cls, LMAX));
endfunction

// A copy of at least LMAX / 2 cells half way onto plane 2, from the plane input beats. With
// inject set, one input after the other sends an LMAX-cell packet every 300 cycles until one
// is found, for traffic that has no long packets of its own.
task automatic wait_crossing(bit inject, output lpps_copy crossing, output int injected);
  longint start;
  crossing = null;
  start = env.cycle;
  injected = 0;
  while (crossing == null && env.cycle - start < 20000) begin
    if (inject && (env.cycle - start) % 300 == 0) begin
      send_toward_plane2(injected % NUM_PORTS);
      injected++;
    end
    @(ticked);
    for (int i = 0; i < NUM_PORTS; i++) begin
      int index, dest, cls, seq;
      logic [HDR_W-1:0] header;
      lpps_copy copy;
      index = 2 * NUM_PORTS + i;
      if (env.pin_valid[index] !== 1'b1 || env.pin_sop[index] !== 1'b1) continue;
      header = env.pin_hdr[index*HDR_W+:HDR_W];
      dest = header[`LPPS_HDR_DEST];
      cls = header[`LPPS_HDR_CLASS];
      seq = header[`LPPS_HDR_SEQ];
      if (dest >= NUM_PORTS || !env.model[i].flow[dest][cls].on_plane.exists(seq)) continue;
      copy = env.model[i].flow[dest][cls].on_plane[seq];
      if (copy.packet.stored_cells >= LMAX / 2 && copy.cells_sent == copy.packet.stored_cells / 2)
        crossing = copy;
    end
  end
endtask

// Clears plane 2's enable with the crossing copy half way in, and waits for the drain
task automatic drain_plane2(lpps_copy crossing, output longint drained);
  lpps_apb_request request;
  logic [31:0] data;
  longint written;
  int left;
  if (irq !== 1'b0) env.fail("irq high before plane 2 was disabled");
  request = env.apb_start(1, ADDR_PLANE_EN, PLANES_ALL & ~(1 << 2));
  while (!request.done) @(ticked);
  written = request.t_done;
  plane2_closed = written + 2;
  $display("figure: PLANE_EN cleared in cycle %0d with %0d of %0d cells of %s on plane 2", written,
           crossing.cells_sent, crossing.packet.stored_cells, crossing.describe());
  if (crossing.cells_sent >= crossing.packet.stored_cells)
    env.fail("the long copy had left plane 2's input before PLANE_EN was written");

  // Status, interrupt, and nothing left for plane 2 at any input
  data = 0;
  while (data[2] == 0 && env.cycle - written < 20000) apb_read(ADDR_PLANE_STATUS, data);
  drained = env.cycle;
  $display("figure: plane 2 drained %0d cycles after its enable was cleared", drained - written);
  if (data != env.plane_status(1 << 2, PLANES_ALL & ~(1 << 2)))
    env.fail($sformatf("PLANE_STATUS %h with plane 2 disabled", data));
  left = 0;
  foreach (env.model[i])
    foreach (env.model[i].flow[j, c])
      foreach (env.model[i].flow[j][c].on_plane[seq])
        if (env.model[i].flow[j][c].on_plane[seq].plane == 2) left++;
  if (left > 0)
    env.fail($sformatf("%0d copies of plane 2 not yet sent when it read drained", left));
  apb_read(ADDR_INT_STATUS, data);
  if (data[5] != 1'b1) env.fail("INT_STATUS.DRAINED not set");
  if (irq !== 1'b1) env.fail("irq low with INT_STATUS.DRAINED set");
endtask

// Delivered load of the packets that arrive from cycle first, and the stability windows
// counted from cycle origin, with no beat on plane 2 meanwhile. A packet that arrives in
// the cycle after the call is already queued, so first must be at least two cycles ahead.
task automatic measure_three_planes(longint first, longint origin, longint windows[$]);
  longint offered, delivered;
  env.stats.set_voq_windows(origin, windows);
  env.stats.open_window(first, origin + windows[3]);
  while (env.cycle < origin + windows[3] + SETTLE_CYCLES) begin
    @(ticked);
    for (int i = 0; i < NUM_PORTS; i++)
    if (env.pin_valid[2*NUM_PORTS+i] === 1'b1)
      env.fail($sformatf("input %0d sends a beat on plane 2 after it drained", i));
  end
  offered   = env.stats.sum_offered();
  delivered = env.stats.sum_delivered();
  $display(
      "figure: plane 2 out, %s traffic at load %.2f, delivered/offered over cycles %0d to %0d %.4f (%0d of %0d cells)",
      traffic_model, run_load, first, origin + windows[3], ratio(delivered, offered), delivered,
      offered);
  if (ratio(delivered, offered) < 0.99)
    env.fail("delivered load below 99% of offered on three planes");
  $display("figure: plane 2 out, stability windows counted from cycle %0d", origin);
  if (voq_growing(windows)) env.fail("VOQ occupancy grows across every window on three planes");
endtask

// Long-packet mix, windows from the drain
task automatic test_drain_stability();
  longint drained;
  int injected;
  lpps_copy crossing;
  traffic_model = "mix";
  foreach (env.source[i]) begin
    uniform_classes(i);
    start_traffic(i, run_load, LEN_MIX);
  end
  wait_cycles(1500);
  wait_crossing(0, crossing, injected);
  if (crossing == null) begin
    env.fail("no long packet crossed plane 2");
    return;
  end
  drain_plane2(crossing, drained);
  measure_three_planes(drained + run_cycles / 10, drained,
                       '{run_cycles / 8, run_cycles / 4, run_cycles / 2, run_cycles});

  plane2_closed = -1;
  apb_write(ADDR_PLANE_EN, PLANES_ALL);
  apb_expect(ADDR_PLANE_STATUS, env.plane_status(0, PLANES_ALL), "after plane 2 was enabled again");
  wait_cycles(1000);
endtask

// Traffic models of the documents on all classes, windows from a settling point after the
// drain, then plane 2 back in service until every group has used it again. The occupancy of
// uniform single cells at 70% took about 9,600 cycles after the drain to come down to its
// level on three planes, and the bursty mix about 5,000 cycles to reach its own.
localparam longint DRAIN_SETTLE_CYCLES = 10000;

task automatic test_drain_return();
  longint drained, origin, enabled, start;
  int epoch, stale, injected;
  plane_era_t era;
  lpps_copy   crossing;
  foreach (env.source[i]) begin
    uniform_classes(i);
    start_traffic(
        i, run_load,
        (traffic_model == "bursty") ? LEN_BURSTY : (traffic_model == "mix") ? LEN_MIX : LEN_ONE);
  end
  wait_cycles(1500);
  wait_crossing(traffic_model != "mix", crossing, injected);
  if (crossing == null) begin
    env.fail("no long packet crossed plane 2");
    return;
  end
  $display("figure: %0d LMAX-cell packets sent before one was half way onto plane 2", injected);
  drain_plane2(crossing, drained);
  origin = drained + DRAIN_SETTLE_CYCLES;
  measure_three_planes(env.cycle + 2, origin,
                       '{run_cycles / 8, run_cycles / 4, run_cycles / 2, run_cycles});

  // Back in service: each group's first copy meets plane 2 at the group's largest offset,
  // which the plane prediction of the model checks
  plane2_closed = -1;
  apb_write(ADDR_PLANE_EN, PLANES_ALL);
  enabled = env.cycle;
  apb_expect(ADDR_PLANE_STATUS, env.plane_status(0, PLANES_ALL), "after plane 2 was enabled again");
  era   = env.settings.planes_at(enabled + 2);
  epoch = era.epoch[2];
  start = env.cycle;
  do begin
    wait_cycles(100);
    stale = 0;
    foreach (env.model[i])
    foreach (env.model[i].flow[j, c]) if (env.model[i].flow[j][c].epoch_seen[2] != epoch) stale++;
  end while (stale > 0 && env.cycle - start < 50000);
  if (stale > 0)
    env.fail($sformatf(
             "%0d groups sent no copy in %0d cycles after plane 2 was enabled again",
             stale,
             env.cycle - enabled
             ));
  else
    $display(
        "figure: every group sent a copy within %0d cycles after plane 2 was enabled again",
        env.cycle - enabled
    );
endtask

// Flow statistics

// Fetches one flow's counters; returns the cycles the fetch took
task automatic fetch_flow(int src, int dest, int cls, output longint packets, output longint bytes,
                          output longint t_write, output longint t_ready);
  logic [31:0] data, high;
  apb_write(ADDR_FLOW_SEL, env.flow_select(src, dest, cls));
  t_write = env.cycle;
  data = 1;
  while (data[0] && env.cycle - t_write < 40) apb_read(ADDR_FLOW_STATUS, data);
  t_ready = env.cycle;
  if (data[0]) env.fail($sformatf("FLOW_STATUS busy %0d cycles after FLOW_SEL", t_ready - t_write));
  else if (t_ready - t_write > 10)
    env.fail($sformatf("FLOW_STATUS stayed busy until %0d cycles after FLOW_SEL", t_ready - t_write
             ));
  apb_read(ADDR_FLOW_PKTS, data);
  packets = data;
  apb_read(ADDR_FLOW_BYTES_LO, data);
  apb_read(ADDR_FLOW_BYTES_HI, high);
  if (high[31:16] != 0) env.fail($sformatf("FLOW_BYTES_HI %h has reserved bits set", high));
  bytes = {high[15:0], data};
endtask

function automatic longint model_packets(int src, int dest, int cls);
  if (src >= NUM_PORTS || dest >= NUM_PORTS) return 0;
  return env.board.flow_packets[src][dest][cls];
endfunction

function automatic longint model_bytes(int src, int dest, int cls);
  if (src >= NUM_PORTS || dest >= NUM_PORTS) return 0;
  return env.board.flow_bytes[src][dest][cls];
endfunction

// A counter read while packets leave lies between the counts at the write and at the fetch's end
task automatic check_flow_between(int src, int dest, int cls);
  longint packets, bytes, t_write, t_ready, low_packets, low_bytes;
  low_packets = model_packets(src, dest, cls);
  low_bytes   = model_bytes(src, dest, cls);
  fetch_flow(src, dest, cls, packets, bytes, t_write, t_ready);
  if (packets < low_packets || packets > model_packets(
          src, dest, cls
      ) || bytes < low_bytes || bytes > model_bytes(
          src, dest, cls
      ))
    env.fail($sformatf(
             "flow %0d-%0d class %0d in traffic: %0d packets %0d bytes, expected %0d..%0d and %0d..%0d",
             src,
             dest,
             cls,
             packets,
             bytes,
             low_packets,
             model_packets(
                 src, dest, cls
             ),
             low_bytes,
             model_bytes(
                 src, dest, cls
             )
             ));
endtask

task automatic check_flow(int src, int dest, int cls, string when);
  longint packets, bytes, t_write, t_ready;
  fetch_flow(src, dest, cls, packets, bytes, t_write, t_ready);
  if (packets != model_packets(src, dest, cls) || bytes != model_bytes(src, dest, cls))
    env.fail($sformatf(
             "flow %0d-%0d class %0d %s: %0d packets %0d bytes, expected %0d and %0d",
             src,
             dest,
             cls,
             when,
             packets,
             bytes,
             model_packets(
                 src, dest, cls
             ),
             model_bytes(
                 src, dest, cls
             )
             ));
endtask

task automatic test_flow_stats();
  int checked;
  apb_write(ADDR_MCAST_GROUP + 4 * 1, $urandom_range(PORT_MASK, 1));
  apb_write(ADDR_MCAST_GROUP + 4 * 2, PORT_MASK);
  random_setup(run_load, 1);
  wait_cycles(run_cycles / 2);
  for (int k = 0; k < 6; k++)
    check_flow_between($urandom_range(NUM_PORTS - 1), $urandom_range(NUM_PORTS - 1), $urandom_range(
                       NUM_CLASSES - 1));
  wait_cycles(run_cycles / 2);
  stop_traffic();
  release_sinks();
  wait_delivered(50000);
  wait_cycles(20);

  // A sample of flows, the busiest ones among them, and port numbers outside the build
  checked = 0;
  for (int k = 0; k < 40; k++) begin
    int src, dest, cls;
    src  = $urandom_range(NUM_PORTS - 1);
    dest = $urandom_range(NUM_PORTS - 1);
    cls  = $urandom_range(NUM_CLASSES - 1);
    if (k % 4 == 0) begin
      longint best;
      best = -1;
      foreach (env.board.flow_packets[i, j, c])
      if (env.board.flow_packets[i][j][c] > best && $urandom_range(3) == 0) begin
        best = env.board.flow_packets[i][j][c];
        src  = i;
        dest = j;
        cls  = c;
      end
    end
    check_flow(src, dest, cls, "after the drain");
    checked += (model_packets(src, dest, cls) > 0);
  end
  check_flow(15, 0, 0, "of a port outside the build");
  check_flow(0, 15, 3, "of a port outside the build");
  $display("figure: flow counters of 40 flows compared, %0d of them with traffic", checked);
  if (checked < 10) env.fail("too few sampled flows carried traffic");
endtask

// A multicast group rewritten while its packets arrive

task automatic test_mcast_rewrite();
  int maps[$];
  int group, rewrites, during;
  int stuck[4];
  longint start;
  group = 5;
  maps  = '{'h6 & PORT_MASK, 'hE & PORT_MASK, 'h2, PORT_MASK, 'hA & PORT_MASK};
  apb_write(ADDR_MCAST_GROUP + 4 * group, maps[0]);
  for (int i = 0; i < 4; i++) begin
    env.source[i].mcast_prob = 0.6;
    env.source[i].mcast_groups = '{group};
    env.source[i].class_weight[0] = 1.0;
    start_traffic(i, 0.6, LEN_MIX);
  end

  // Rewrite the group in the middle of a multicast packet of some input
  rewrites = 0;
  during = 0;
  start = env.cycle;
  while (rewrites < 40 && env.cycle - start < 30000) begin
    bit in_packet;
    in_packet = 0;
    for (int i = 0; i < 4; i++)
    if (env.source[i].current != null && env.source[i].current.mcast && env.source[i].beat > 0 &&
        env.source[i].beat + 4 < env.source[i].current.beats)
      in_packet = 1;
    if (!in_packet) begin
      @(ticked);
      continue;
    end
    apb_write(ADDR_MCAST_GROUP + 4 * group, maps[(rewrites+1)%maps.size()]);
    rewrites++;
    for (int i = 0; i < 4; i++)
    if (env.source[i].current != null && env.source[i].current.mcast && env.source[i].beat > 0)
      during++;
  end
  $display("figure: group rewritten %0d times, %0d times while one of its packets arrived",
           rewrites, during);
  if (during < 10) env.fail("too few rewrites met a multicast packet in flight");
  stop_traffic();
  wait_delivered(50000);

  // Each input buffer fills to exactly its size behind a stopped output, with lossless
  // two-cell packets, so a leaked cell or one freed twice shows in the ingress handshake.
  set_class(1, 1, 4);
  env.sink[3].stopped = 1;
  env.stall_limit = 0;
  for (int i = 0; i < 4; i++) begin
    env.source[i].obey_pause = 0;
    env.source[i].mcast_prob = 0.0;
    env.source[i].class_weight[0] = 0.0;
    env.source[i].class_weight[1] = 1.0;
    env.source[i].fixed_len = 2;
    env.source[i].set_dest_model(DEST_FIXED, 0.0, 3);
    start_traffic(i, 1.0, LEN_FIXED);
  end
  start = env.cycle;
  while (env.cycle - start < 3 * IBUF_CELLS) begin
    bit full;
    @(ticked);
    full = 1;
    for (int i = 0; i < 4; i++) begin
      // An admitted packet whose second beat is refused for long means the core has fewer free cells
      if (env.source[i].valid && env.source[i].beat > 0 && !env.model[i].rx_waiting &&
          env.s_tready[i] !== 1'b1)
        stuck[i]++;
      else stuck[i] = 0;
      if (stuck[i] == 200)
        env.fail($sformatf(
                 "input %0d holds an admitted packet with %0d cells free in the model",
                 i,
                 env.model[i].free_cells
                 ));
      if (env.model[i].free_cells > 1) full = 0;
    end
    if (full) break;
  end
  wait_cycles(500);
  for (int i = 0; i < 4; i++) begin
    $display("figure: input %0d filled to %0d of %0d cells", i,
             IBUF_CELLS - env.model[i].free_cells, IBUF_CELLS);
    if (env.model[i].free_cells > 1)
      env.fail($sformatf(
               "input %0d: buffer did not fill, %0d cells free", i, env.model[i].free_cells));
    env.source[i].obey_pause = 1;
  end
  stop_traffic();
  env.stall_limit = 20000;
endtask

// Resets

// Flow counters read right after a reset in mid-traffic
task automatic test_reset_flow_stats();
  lpps_apb_request first, select;
  int src, dest, cls;
  longint packets, bytes, t_write, t_ready;
  random_setup(run_load, 0);
  wait_cycles(3000);

  // A flow with traffic, selected before the reset
  src  = 0;
  dest = 0;
  cls  = 0;
  foreach (env.board.flow_packets[i, j, c])
    if (env.board.flow_packets[i][j][c] > env.board.flow_packets[src][dest][cls]) begin
      src  = i;
      dest = j;
      cls  = c;
    end
  fetch_flow(src, dest, cls, packets, bytes, t_write, t_ready);
  if (packets == 0) env.fail("the busiest flow shows no packets before the reset");

  env.request_reset(4);
  env.hold_apb_in_reset = 1;
  first = env.apb_start(0, ADDR_FLOW_PKTS);
  select = env.apb_start(1, ADDR_FLOW_SEL, env.flow_select(src, dest, cls));
  while (!first.done) @(ticked);
  env.hold_apb_in_reset = 0;
  if (first.t_done != env.t_release + 1 || first.rdata !== 0)
    env.fail($sformatf(
             "FLOW_PKTS read in the first cycle after reset: %0d in cycle %0d, reset ended in cycle %0d",
             first.rdata,
             first.t_done,
             env.t_release
             ));
  while (!select.done) @(ticked);
  packets = model_packets(src, dest, cls);
  begin
    logic [31:0] data;
    data = 1;
    while (data[0] && env.cycle - select.t_done < 40) apb_read(ADDR_FLOW_STATUS, data);
    apb_read(ADDR_FLOW_PKTS, data);
    if (data < packets || data > model_packets(src, dest, cls))
      env.fail($sformatf(
               "flow %0d-%0d class %0d after reset: %0d packets, expected %0d..%0d",
               src,
               dest,
               cls,
               data,
               packets,
               model_packets(
                   src, dest, cls
               )
               ));
    $display("figure: flow %0d-%0d class %0d read %0d packets right after a reset in traffic", src,
             dest, cls, data);
  end

  // Traffic goes on and the counters count from the reset
  wait_cycles(2000);
  stop_traffic();
  release_sinks();
  wait_delivered(50000);
  wait_cycles(20);
  check_flow(src, dest, cls, "after the reset and a drain");
endtask

// APB accesses that meet a reset: pready low in reset and in the first cycle after it
task automatic apb_over_reset(bit write, bit in_reset, string what);
  lpps_apb_request request;
  bit low_seen;
  env.request_reset(5);
  if (in_reset) begin
    while (env.rst_now) @(ticked);
    wait_cycles(1);
  end else begin
    env.hold_apb_in_reset = 1;
  end
  if (write) request = env.apb_start(1, ADDR_RESEQ_WEIGHT + 4, 7);
  else request = env.apb_start(0, ADDR_RESEQ_WEIGHT + 4);
  low_seen = 0;
  while (!request.done) begin
    @(ticked);
    if ((!env.rst_now || env.cycle == env.t_release) && env.pready !== 1'b0)
      env.fail($sformatf(
               "%s: pready %b in cycle %0d, reset %s",
               what,
               env.pready,
               env.cycle,
               env.rst_now ? "ended in the cycle before" : "asserted"
               ));
  end
  env.hold_apb_in_reset = 0;
  if (request.t_done != env.t_release + 1)
    env.fail(
        $sformatf(
        "%s: completed in cycle %0d, reset ended in cycle %0d", what, request.t_done, env.t_release
        ));
  if (!in_reset && request.wait_states != 0)
    env.fail($sformatf("%s: %0d wait states", what, request.wait_states));
  if (request.slverr) env.fail($sformatf("%s: pslverr", what));
  if (!write && request.rdata !== LMAX)
    env.fail($sformatf("%s: read %h, expected the reset value %h", what, request.rdata, LMAX));
  if (write) apb_expect(ADDR_RESEQ_WEIGHT + 4, 7, what);
  else apb_expect(ADDR_RESEQ_WEIGHT + 4, LMAX, what);
endtask

task automatic test_reset_apb();
  random_setup(run_load, 0);
  wait_cycles(1500);
  apb_write(ADDR_RESEQ_WEIGHT + 4, 3 * LMAX);
  apb_over_reset(1, 1, "write started in reset");
  wait_cycles(1500);
  apb_over_reset(0, 1, "read started in reset");
  wait_cycles(1500);
  apb_write(ADDR_RESEQ_WEIGHT + 4, 3 * LMAX);
  apb_over_reset(1, 0, "write set up in the first cycle after reset");
  wait_cycles(1500);
  apb_over_reset(0, 0, "read set up in the first cycle after reset");
  wait_cycles(1500);
endtask

// Pins over a reset, cycle by cycle from the pin

// The watch runs beside a test and judges every reset it sees against the Reset section of
// the specification. It counts what each pin carried in the last cycle before a reset, so a
// test can show that every check met a level it had to pull down. With pin_watch_apb set it
// judges s_apb_pready alone.
bit pin_watch;
bit pin_watch_apb;
int pin_reset_length;
int pin_resets;
int pin_high_before[string];
longint pin_release = -1;
logic [NUM_PORTS-1:0] pin_tready_risen;
longint pin_tready_latest;
longint pin_tready_worst;

bit pin_low_before;
int pin_low_cycles;
logic [NUM_PORTS-1:0] pin_tready_last;
logic [NUM_PORTS-1:0] pin_tvalid_last;
logic [NUM_PORTS*NUM_CLASSES-1:0] pin_pause_last;
logic pin_irq_last;
apb_phase_e pin_phase_now;
apb_phase_e pin_phase_next;

function automatic void pin_count(string name, bit high);
  if (!pin_high_before.exists(name)) pin_high_before[name] = 0;
  if (high) pin_high_before[name]++;
endfunction

always @(ticked) begin
  if (pin_watch) begin
    pin_phase_now  = pin_phase_next;
    pin_phase_next = env.apb_phase;

    if (!env.rst_now) begin
      if (!pin_low_before) begin
        pin_resets++;
        pin_low_cycles = 0;
        pin_release = -1;
        pin_count("s_axis_tready high in the cycle before", pin_tready_last != '0);
        pin_count("m_axis_tvalid high in the cycle before", pin_tvalid_last != '0);
        pin_count("irq high in the cycle before", pin_irq_last);
        pin_count("s_pause high in the cycle before", pin_pause_last != '0);
        pin_count("an APB access phase in the first cycle", pin_phase_now == APB_ACCESS);
      end
      pin_low_cycles++;

      if (!pin_watch_apb) begin
        if (env.s_tready !== '0)
          env.fail($sformatf("s_axis_tready %b in cycle %0d of reset", env.s_tready, pin_low_cycles
                   ));
        if (env.m_tvalid !== '0)
          env.fail($sformatf("m_axis_tvalid %b in cycle %0d of reset", env.m_tvalid, pin_low_cycles
                   ));
        if (env.irq !== 1'b0)
          env.fail($sformatf("irq %b in cycle %0d of reset", env.irq, pin_low_cycles));
        if (env.s_pause !== '0)
          env.fail($sformatf("s_pause %h in cycle %0d of reset", env.s_pause, pin_low_cycles));
      end
      if (env.pready !== 1'b0)
        env.fail($sformatf("s_apb_pready %b in cycle %0d of reset", env.pready, pin_low_cycles));
    end else begin
      if (pin_low_before) begin
        pin_release = env.cycle;
        pin_tready_risen = '0;
        pin_tready_latest = -1;
        if (pin_reset_length > 0 && pin_low_cycles != pin_reset_length)
          env.fail($sformatf(
                   "rst_n was low for %0d cycles, the test asked for %0d",
                   pin_low_cycles,
                   pin_reset_length
                   ));
      end

      // First cycle after reset
      if (env.cycle == pin_release) begin
        if (!pin_watch_apb && env.m_tvalid !== '0)
          env.fail($sformatf("m_axis_tvalid %b in the first cycle after reset", env.m_tvalid));
        if (!pin_watch_apb && env.irq !== 1'b0)
          env.fail($sformatf("irq %b in the first cycle after reset", env.irq));
        if (env.pready !== 1'b0)
          env.fail($sformatf("s_apb_pready %b in the first cycle after reset", env.pready));
      end else if (pin_release >= 0 && env.pready !== 1'b1) begin
        env.fail($sformatf(
                 "s_apb_pready %b in cycle %0d after reset", env.pready, env.cycle - pin_release + 1
                 ));
      end

      // Ingress ready within 16 cycles of the first cycle with rst_n high
      if (!pin_watch_apb && pin_release >= 0 && env.cycle <= pin_release + 16) begin
        for (int i = 0; i < NUM_PORTS; i++)
        if (env.s_tready[i] === 1'b1) pin_tready_risen[i] = 1'b1;
        if (pin_tready_risen == '1 && pin_tready_latest < 0) begin
          pin_tready_latest = env.cycle - pin_release;
          if (pin_tready_latest > pin_tready_worst) pin_tready_worst = pin_tready_latest;
        end
        if (env.cycle == pin_release + 16 && pin_tready_risen != '1)
          env.fail($sformatf(
                   "s_axis_tready %b has not been high in the 17 cycles from the release",
                   pin_tready_risen
                   ));
      end
    end

    pin_low_before  = !env.rst_now;
    pin_tready_last = env.s_tready;
    pin_tvalid_last = env.m_tvalid;
    pin_pause_last  = env.s_pause;
    pin_irq_last    = env.irq === 1'b1;
  end
end

function automatic void pin_watch_start();
  pin_watch  = 1;
  pin_resets = 0;
  pin_high_before.delete();
  pin_tready_worst = -1;
  pin_low_before   = !env.rst_now;
  pin_phase_next   = env.apb_phase;
endfunction

// Resets under traffic and register accesses, with the watch above on every one

// Register accesses for the whole test, each read checked against the register mirror
bit chatter_on;
int chatter_reads;
int chatter_writes;

task automatic apb_chatter();
  int readable[$];
  readable.push_back(ADDR_ID);
  readable.push_back(ADDR_PLANE_EN);
  readable.push_back(ADDR_INT_ENABLE);
  for (int c = 0; c < NUM_CLASSES; c++) begin
    readable.push_back(ADDR_CLASS_CFG + 4 * c);
    readable.push_back(ADDR_ISCH_WEIGHT + 4 * c);
    readable.push_back(ADDR_RESEQ_WEIGHT + 4 * c);
    readable.push_back(ADDR_POOL_MIN + 4 * c);
    readable.push_back(ADDR_POOL_CAP + 4 * c);
  end
  if (HAS_FLOWSTATS) readable.push_back(ADDR_FLOW_SEL);
  if (HAS_MCAST) for (int g = 0; g < 4; g++) readable.push_back(ADDR_MCAST_GROUP + 4 * g);

  while (chatter_on) begin
    lpps_apb_request request;
    int addr;
    if (chance(0.3)) begin
      addr = (chance(0.5) ? ADDR_ISCH_WEIGHT : ADDR_RESEQ_WEIGHT) +
          4 * $urandom_range(NUM_CLASSES - 1);
      request = env.apb_start(1, addr, $urandom_range(2 * LMAX, 1));
      while (!request.done) @(ticked);
      chatter_writes++;
    end else begin
      logic [31:0] expected;
      addr = readable[$urandom_range(readable.size()-1)];
      request = env.apb_start(0, addr);
      while (!request.done) @(ticked);
      expected = (addr == ADDR_ID) ? 32'h4C50_5053 : env.mirror[addr];
      if (request.rdata !== expected)
        env.fail($sformatf(
                 "read of %03h done in cycle %0d gave %h, expected %h",
                 addr,
                 request.t_done,
                 request.rdata,
                 expected
                 ));
      chatter_reads++;
    end
    wait_cycles($urandom_range(3));
  end
endtask

// Class 1 lossless at alpha 1/16 pauses whenever it holds a cell, so s_pause is often high
// when a reset comes. The reset clears the class, so it is set again after each one.
task automatic test_reset_pins();
  int lengths[$];
  int resets;
  if (!$value$plusargs("RESETS=%d", resets)) resets = 8;
  lengths.push_back(2);
  for (int k = 1; k < resets; k++) lengths.push_back($urandom_range(20, 2));

  set_class(1, 1, 0);
  random_setup(run_load, 1);
  foreach (env.source[i]) env.source[i].malformed_prob = 0.05;
  pin_watch_start();
  chatter_on = 1;
  fork
    apb_chatter();
  join_none

  foreach (lengths[k]) begin
    wait_cycles($urandom_range(1200, 400));

    // Every other reset starts on the access phase of a register access
    if (k % 2 == 1) while (env.apb_phase != APB_SETUP) @(ticked);
    pin_reset_length = lengths[k];
    env.request_reset(lengths[k]);
    while (env.rst_now) @(ticked);
    while (!env.rst_now) @(ticked);
    set_class(1, 1, 0);
    $display("figure: reset %0d of %0d cycles released in cycle %0d", k, lengths[k], env.t_release);
  end
  wait_cycles(1500);

  chatter_on = 0;
  wait_cycles(10);
  pin_watch = 0;
  foreach (pin_high_before[name]) begin
    $display("figure: %0d of the %0d resets had %s", pin_high_before[name], pin_resets, name);
    if (pin_high_before[name] == 0)
      env.fail($sformatf("no reset had %s, so that check met nothing to pull down", name));
  end
  $display("figure: %0d register reads and %0d writes around the resets", chatter_reads,
           chatter_writes);
  $display(
      "figure: s_axis_tready high on every port by the cycle %0d after the release, at the latest",
      pin_tready_worst);
  if (pin_resets != lengths.size())
    env.fail($sformatf("%0d resets seen, %0d made", pin_resets, lengths.size()));
endtask

// APB accesses placed on every cycle of a reset

// Reset values as tabled in the interface specification
function automatic logic [31:0] spec_reset_value(int addr);
  int headroom;
  headroom = (NUM_PORTS == 4) ? 96 : 288;
  if (addr == ADDR_ID) return 32'h4C50_5053;
  if (addr == ADDR_BUILD)
    return {
      8'd1,
      4'd0,
      1'(DIE_BUILD),
      1'(HAS_FLOWSTATS),
      1'(HAS_DRAIN),
      1'(HAS_MCAST),
      4'(NUM_CLASSES),
      4'(NUM_PLANES),
      8'(NUM_PORTS)
    };
  if (addr == ADDR_LIMITS) return {8'(LMAX), 12'(EBUF_CELLS / 8), 12'(IBUF_CELLS / 8)};
  if (addr == ADDR_PLANE_EN) return PLANES_ALL;
  if (addr == ADDR_PLANE_STATUS) return PLANES_ALL << NUM_PLANES;
  if (addr >= ADDR_CLASS_CFG && addr < ADDR_CLASS_CFG + 16)
    return {4'h0, 12'(headroom), 12'h0, 3'd4, 1'b0};
  if (addr >= ADDR_ISCH_WEIGHT && addr < ADDR_RESEQ_WEIGHT + 16) return LMAX;
  if (env.is_pool_min(addr)) return LMAX;
  if (env.is_pool_cap(addr)) return EBUF_CELLS - 3 * LMAX;
  if (addr == ADDR_INT_ENABLE) return 32'h3B;
  return 0;
endfunction

// A value that the register takes and that differs from its reset value
function automatic logic [31:0] spec_other_value(int addr);
  int c;
  c = (addr >> 2) & 3;
  if (addr == ADDR_PLANE_EN) return PLANES_ALL & ~2;
  if (addr >= ADDR_CLASS_CFG && addr < ADDR_CLASS_CFG + 16)
    return {4'h0, 12'(LMAX + c), 12'h0, 3'd2, 1'b1};
  if (addr >= ADDR_ISCH_WEIGHT && addr < ADDR_ISCH_WEIGHT + 16) return 5 + c;
  if (addr >= ADDR_RESEQ_WEIGHT && addr < ADDR_RESEQ_WEIGHT + 16) return 9 + c;
  if (env.is_pool_min(addr)) return LMAX + 1 + c;
  if (env.is_pool_cap(addr)) return EBUF_CELLS - 3 * LMAX - 1 - c;
  if (addr == ADDR_INT_ENABLE) return 32'h05;
  if (addr == ADDR_FLOW_SEL) return env.flow_select(1 % NUM_PORTS, 2 % NUM_PORTS, 3);
  return 32'(PORT_MASK >> (((addr - ADDR_MCAST_GROUP) / 4) % NUM_PORTS));
endfunction

// Placement of the setup phase, as cycles from the first cycle of reset
typedef enum {
  SETUP_TWO_BEFORE,
  SETUP_ONE_BEFORE,
  SETUP_FIRST_LOW,
  SETUP_MIDDLE_LOW,
  SETUP_LAST_LOW,
  SETUP_FIRST_HIGH
} setup_place_e;

function automatic int setup_offset(setup_place_e place, int length);
  case (place)
    SETUP_TWO_BEFORE: return -2;
    SETUP_ONE_BEFORE: return -1;
    SETUP_FIRST_LOW:  return 0;
    SETUP_MIDDLE_LOW: return (length > 2) ? $urandom_range(length - 2, 1) : 1;
    SETUP_LAST_LOW:   return length - 1;
    default:          return length;
  endcase
endfunction

// Makes the register read something other than its reset value before the reset
task automatic dirty_register(int addr);
  if (env.field_mask(addr) >= 0 && !env.is_counter(addr) && addr != ADDR_INT_STATUS) begin
    apb_write(addr, spec_other_value(addr));
  end else if (addr == ADDR_PLANE_STATUS) begin
    apb_write(ADDR_PLANE_EN, PLANES_ALL & ~2);
    wait_cycles(8);
  end else if (addr >= ADDR_FLOW_STATUS && addr <= ADDR_FLOW_BYTES_HI) begin
    int src, dest, cls;
    src  = 0;
    dest = 0;
    cls  = 0;
    foreach (env.board.flow_packets[i, j, k])
    if (env.board.flow_packets[i][j][k] > env.board.flow_packets[src][dest][cls]) begin
      src  = i;
      dest = j;
      cls  = k;
    end
    apb_write(ADDR_FLOW_SEL, env.flow_select(src, dest, cls));
    if (addr != ADDR_FLOW_STATUS) wait_cycles(10);
  end else if (addr == ADDR_INT_STATUS ||
               (addr >= ADDR_MALFORMED_COUNT && addr < ADDR_MALFORMED_COUNT + 4 * NUM_PORTS)) begin
    lpps_packet packet;
    int src;
    src = (addr >= ADDR_MALFORMED_COUNT) ? (addr - ADDR_MALFORMED_COUNT) / 4 : 0;
    packet = send(src, 0, 0, 0);
    packet.beats = 1;
    while (!packet.malformed && env.cycle - packet.t_arrival < 3000) @(ticked);
    wait_cycles(10);
  end else if (addr >= ADDR_LENERR_COUNT && addr < ADDR_LENERR_COUNT + 4 * NUM_PORTS) begin
    lpps_packet packet;
    packet = send((addr - ADDR_LENERR_COUNT) / 4, 1 % NUM_PORTS, 0, 4);
    packet.beats = 2;
    while (!packet.admitted && env.cycle - packet.t_arrival < 3000) @(ticked);
    wait_cycles(10);
  end
endtask

int access_over_reset_count[2][6];
int access_dirty_reads;

// One access with its setup phase placed against a reset of the given length
task automatic access_over_reset(bit write, int addr, int length, setup_place_e place);
  lpps_apb_request request;
  logic [31:0] held, expected, data;
  longint setup_at, first_low;
  int offset;
  string what;

  if (!write) begin
    dirty_register(addr);
    apb_read(addr, held);
    if (held !== spec_reset_value(addr)) access_dirty_reads++;
  end
  offset = setup_offset(place, length);
  what = $sformatf(
      "%s of %03h set up %0d cycles from the first of a %0d-cycle reset",
      write ? "write" : "read",
      addr,
      offset,
      length
  );

  // A request handed to the host after the edge of cycle t has its setup phase in t + 2,
  // and a reset asked for then has its first low cycle in t + 2 as well.
  first_low = env.cycle + 4;
  setup_at = first_low + offset;
  pin_reset_length = length;
  forever begin
    if (env.cycle == first_low - 2) env.request_reset(length);
    if (env.cycle == setup_at - 2) begin
      if (write) request = env.apb_start(1, addr, spec_other_value(addr));
      else request = env.apb_start(0, addr);
    end
    if (env.cycle >= first_low - 2 && env.cycle >= setup_at - 2) break;
    @(ticked);
  end
  while (!request.done) @(ticked);
  while (env.rst_before == 0 || env.t_release < first_low) @(ticked);
  access_over_reset_count[write][place]++;

  // Timing of the completion. The host itself fails an access phase with s_apb_pready low
  // outside reset and the first cycle after it, so a wait state in the second cycle is
  // reported there and by the pin watch.
  if (place == SETUP_TWO_BEFORE) begin
    if (request.t_done != first_low - 1)
      env.fail($sformatf(
               "%s: done in cycle %0d, expected %0d before the reset",
               what,
               request.t_done,
               first_low - 1
               ));
  end else if (request.t_done != env.t_release + 1) begin
    env.fail($sformatf(
             "%s: done in cycle %0d, expected %0d, the second cycle with rst_n high",
             what,
             request.t_done,
             env.t_release + 1
             ));
  end
  if (env.t_release != first_low + length)
    env.fail(
        $sformatf(
        "%s: reset released in cycle %0d, expected %0d", what, env.t_release, first_low + length));
  if (request.slverr !== 1'b0) env.fail($sformatf("%s: pslverr %b", what, request.slverr));

  // Value read, or the write read back
  if (!write) begin
    expected = spec_reset_value(addr);
    if (place == SETUP_TWO_BEFORE) begin
      if (env.field_mask(
              addr
          ) >= 0 && !env.is_counter(
              addr
          ) && addr != ADDR_INT_STATUS && request.rdata !== held)
        env.fail($sformatf(
                 "%s: read %h, expected %h from before the reset", what, request.rdata, held));
    end else if (request.rdata !== expected) begin
      env.fail($sformatf("%s: read %h, expected the reset value %h", what, request.rdata, expected
               ));
    end
  end else begin
    expected = (place == SETUP_TWO_BEFORE) ? spec_reset_value(addr) : spec_other_value(addr);
    apb_read(addr, data);
    if (data !== expected)
      env.fail($sformatf("%s: read back %h, expected %h", what, data, expected));
  end
endtask

task automatic test_reset_apb_first();
  int readable[$];
  int writable[$];
  int place[2];
  int accesses;

  readable = '{
      ADDR_ID,
      ADDR_BUILD,
      ADDR_LIMITS,
      ADDR_PLANE_STATUS,
      ADDR_INT_STATUS,
      ADDR_ECC_CORR,
      ADDR_ECC_UNCORR,
      ADDR_ERRLOG0,
      ADDR_ERRLOG1
  };
  writable = '{ADDR_PLANE_EN, ADDR_INT_ENABLE};
  for (int c = 0; c < NUM_CLASSES; c++) begin
    writable.push_back(ADDR_CLASS_CFG + 4 * c);
    writable.push_back(ADDR_ISCH_WEIGHT + 4 * c);
    writable.push_back(ADDR_RESEQ_WEIGHT + 4 * c);
    writable.push_back(ADDR_POOL_MIN + 4 * c);
    writable.push_back(ADDR_POOL_CAP + 4 * c);
  end
  for (int i = 0; i < NUM_PORTS; i++) begin
    readable.push_back(ADDR_MALFORMED_COUNT + 4 * i);
    readable.push_back(ADDR_LENERR_COUNT + 4 * i);
  end
  readable.push_back(ADDR_DROP_COUNT);
  readable.push_back(ADDR_DROP_COUNT + 16 * NUM_PORTS - 4);
  if (HAS_FLOWSTATS) begin
    writable.push_back(ADDR_FLOW_SEL);
    for (int addr = ADDR_FLOW_STATUS; addr <= ADDR_FLOW_BYTES_HI; addr += 4)
    readable.push_back(addr);
  end
  if (HAS_MCAST) begin
    writable.push_back(ADDR_MCAST_GROUP);
    writable.push_back(ADDR_MCAST_GROUP + 4);
    writable.push_back(ADDR_MCAST_GROUP + 4 * (NUM_GROUPS - 1));
  end
  foreach (writable[k]) readable.push_back(writable[k]);

  random_setup(run_load, 0);
  pin_watch_apb = 1;
  pin_watch_start();
  place = '{0, 0};
  foreach (readable[k]) begin
    wait_cycles($urandom_range(150, 30));
    access_over_reset(0, readable[k], (accesses == 0) ? 2 : $urandom_range(20, 2),
                      setup_place_e'(place[0] % 6));
    place[0]++;
    accesses++;
  end
  foreach (writable[k]) begin
    wait_cycles($urandom_range(150, 30));
    access_over_reset(1, writable[k], $urandom_range(20, 2), setup_place_e'(place[1] % 6));
    place[1]++;
    accesses++;
  end
  wait_cycles(500);
  pin_watch = 0;

  for (int write = 0; write < 2; write++)
    for (int p = 0; p < 6; p++) begin
      setup_place_e name;
      name = setup_place_e'(p);
      $display("figure: %0s set up at %s: %0d accesses", write ? "writes" : "reads", name.name(),
               access_over_reset_count[write][p]);
      if (access_over_reset_count[write][p] == 0)
        env.fail($sformatf("no %0s set up at %s", write ? "write" : "read", name.name()));
    end
  $display("figure: %0d of %0d reads met a register that held another value before the reset",
           access_dirty_reads, readable.size());
  if (access_dirty_reads == 0) env.fail("no register read differed from its reset value");
  $display("figure: %0d of the %0d resets had an APB access phase in the first cycle",
           pin_high_before["an APB access phase in the first cycle"], pin_resets);
endtask

task automatic error_test(string name, output bit known);
  known = 1;
  case (name)
    "ecc_corrected":     test_ecc_corrected();
    "ecc_uncorrectable": test_ecc_uncorrectable();
    "ecc_fatal":         test_ecc_fatal();
    "ecc_packet_links":  test_ecc_packet_links();
    "ecc_egress_fatal":  test_ecc_egress_fatal();
    "drain_stability":   test_drain_stability();
    "drain_return":      test_drain_return();
    "flow_stats":        test_flow_stats();
    "mcast_rewrite":     test_mcast_rewrite();
    "reset_flow_stats":  test_reset_flow_stats();
    "reset_apb":         test_reset_apb();
    "reset_pins":        test_reset_pins();
    "reset_apb_first":   test_reset_apb_first();
    default:             known = 0;
  endcase
endtask
