// Tests of the corner cases that the coverage plan names

// Copies of LMAX cells and one remainder to output 0, spread over the inputs
task automatic fill_class(int cls, int cells);
  int left, k;
  left = cells;
  k = 0;
  while (left > 0) begin
    int len;
    len = (left > LMAX) ? LMAX : left;
    void'(send(k % (NUM_PORTS - 1) + 1, 0, cls, len));
    left -= len;
    k++;
  end
endtask

function automatic longint used_total(int port);
  longint total = 0;
  for (int c = 0; c < NUM_CLASSES; c++) total += env.board.used_low[port][c];
  return total;
endfunction

// Output 0 keeps every class under m_xoff from the start, so it reads no cell and the
// cells in use seen at the observation points are exact. Class 0 fills its cap and the
// other classes their minimums, which fills the store.
task automatic test_pool_full();
  lpps_packet extra[$];
  longint start;
  int cap;
  cap = EBUF_CELLS - 3 * LMAX;
  env.sink[0].xoff_forced = '1;
  env.stall_limit = 0;

  // Class 0 up to its cap
  fill_class(0, cap);
  start = env.cycle;
  while (env.board.used_low[0][0] < cap && env.cycle - start < 8 * cap + 4000) @(ticked);
  report_space(0, "with class 0 at its cap");
  if (env.board.used_low[0][0] != cap)
    env.fail(
        $sformatf(
        "class 0 holds %0d cells at output 0, expected its cap %0d", env.board.used_low[0][0], cap
        ));

  // The other classes up to their minimums
  for (int c = 1; c < NUM_CLASSES; c++) void'(send(c, 0, c, LMAX));
  start = env.cycle;
  while (used_total(0) < EBUF_CELLS && env.cycle - start < 8 * LMAX + 4000) @(ticked);
  report_space(0, "with the store full");
  if (used_total(0) != EBUF_CELLS || env.board.claims(0) != EBUF_CELLS)
    env.fail($sformatf(
             "cells in use add up to %0d and claims to %0d at output 0, expected %0d",
             used_total(
                 0
             ),
             env.board.claims(
                 0
             ),
             EBUF_CELLS
             ));

  // No class gets a further cell, at its cap or past its minimum
  for (int c = 0; c < NUM_CLASSES; c++) extra.push_back(send(NUM_PORTS - 1, 0, c, 1));
  wait_cycles(3000);
  foreach (extra[k]) begin
    lpps_copy copy;
    copy = copy_of(extra[k], 0);
    if (copy == null) env.fail($sformatf("%s is not expected at output 0", extra[k].describe()));
    else if (copy.t_plane >= 0)
      env.fail($sformatf("%s was granted with output 0's store full", extra[k].describe()));
  end
  if (used_total(0) != EBUF_CELLS)
    env.fail($sformatf("cells in use at output 0 moved to %0d while it read nothing", used_total(0)
             ));

  // Released, every copy leaves in flow order
  env.sink[0].xoff_forced = '0;
  env.stall_limit = 20000;
  wait_delivered(100000);
endtask

// PLANE_EN cleared while a cell of a long copy is part way onto plane 2. The write is
// moved over the four beats of a cell, and the beat on the plane input in the first
// cycle with the plane disabled is recorded.
task automatic test_drain_mid_cell();
  int seen[BEATS_PER_CELL];
  int trials, missing;
  foreach (env.source[i]) begin
    uniform_classes(i);
    start_traffic(i, run_load, LEN_MIX);
  end
  wait_cycles(1500);

  trials  = 0;
  missing = BEATS_PER_CELL - 1;
  while (missing > 0 && trials < 3 * BEATS_PER_CELL) begin
    lpps_copy crossing;
    lpps_apb_request request;
    logic [31:0] data;
    longint start, last_sop, written;
    int index, beat;

    // A long copy half way onto plane 2
    crossing = null;
    start = env.cycle;
    while (crossing == null && env.cycle - start < 20000) begin
      @(ticked);
      for (int i = 0; i < NUM_PORTS; i++) begin
        int dest, cls, seq;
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
        begin
          crossing = copy;
          break;
        end
      end
    end
    if (crossing == null) begin
      env.fail("no long copy crossed plane 2");
      return;
    end
    index = 2 * NUM_PORTS + crossing.packet.src;
    last_sop = env.cycle;

    // The write completes 3 to BEATS_PER_CELL + 2 cycles after the sop, so the logic sees
    // it on every beat of a cell in turn
    repeat (trials % BEATS_PER_CELL) begin
      @(ticked);
      if (env.pin_valid[index] === 1'b1 && env.pin_sop[index] === 1'b1) last_sop = env.cycle;
    end
    request = env.apb_start(1, ADDR_PLANE_EN, PLANES_ALL & ~(1 << 2));
    while (!request.done) begin
      @(ticked);
      if (env.pin_valid[index] === 1'b1 && env.pin_sop[index] === 1'b1) last_sop = env.cycle;
    end
    written = request.t_done;
    @(ticked);
    beat = -1;
    if (env.pin_valid[index] === 1'b1)
      beat = (env.pin_sop[index] === 1'b1) ? 0 : env.cycle - last_sop;
    if (beat >= 0 && beat < BEATS_PER_CELL) seen[beat]++;
    trials++;
    $display("figure: trial %0d, PLANE_EN cleared in cycle %0d, beat %0d on plane 2 from input %0d",
             trials, written, beat, crossing.packet.src);

    // Drained, and the copy finished on plane 2
    data = 0;
    while (data[2] == 0 && env.cycle - written < 20000) apb_read(ADDR_PLANE_STATUS, data);
    $display("figure: trial %0d, plane 2 drained %0d cycles after its enable was cleared", trials,
             env.cycle - written);
    if (data != env.plane_status(1 << 2, PLANES_ALL & ~(1 << 2)))
      env.fail($sformatf("PLANE_STATUS %h with plane 2 disabled", data));
    if (crossing.cells_sent != crossing.packet.stored_cells)
      env.fail($sformatf(
               "plane 2 drained with %0d of %0d cells of %s sent",
               crossing.cells_sent,
               crossing.packet.stored_cells,
               crossing.describe()
               ));
    apb_read(ADDR_INT_STATUS, data);
    if (data[5] != 1'b1) env.fail("INT_STATUS.DRAINED not set");
    apb_write(ADDR_INT_STATUS, 32'h20);
    wait_cycles(200);
    for (int i = 0; i < NUM_PORTS; i++)
    if (env.pin_valid[2*NUM_PORTS+i] === 1'b1)
      env.fail($sformatf("input %0d sends a beat on plane 2 after it drained", i));

    apb_write(ADDR_PLANE_EN, PLANES_ALL);
    apb_expect(ADDR_PLANE_STATUS, env.plane_status(0, PLANES_ALL),
               "after plane 2 was enabled again");
    wait_cycles(300);
    missing = 0;
    for (int b = 1; b < BEATS_PER_CELL; b++) missing += (seen[b] == 0);
  end
  begin
    string counts;
    counts = "";
    foreach (seen[b]) counts = {counts, $sformatf(" %0d", seen[b])};
    $display("figure: %0d drains, enable cleared on beats 0 to %0d of a cell%s times", trials,
             BEATS_PER_CELL - 1, counts);
  end
  if (missing > 0) env.fail("the enable never fell on every beat inside a cell");
endtask

// Every interrupt bit alone, with irq following its enable and the W1C of its bit only

localparam string INT_NAMES[6] = '{
    "LENERR",
    "MALFORMED",
    "ECC_CORR",
    "ECC_UNCORR",
    "FATAL",
    "DRAINED"
};

task automatic cause_interrupt(int bit_index);
  lpps_packet packet;
  lpps_macro_tap tap;
  int port;
  port = $urandom_range(NUM_PORTS - 1);
  case (bit_index)
    0, 1: begin
      longint start;
      packet = send(port, (port + 1) % NUM_PORTS, 0, (bit_index == 0) ? 6 : 0);
      packet.beats = 3;
      start = env.cycle;
      while ((packet.t_first < 0 || env.source[port].current == packet) &&
             env.cycle - start < 20000)
      @(ticked);
    end
    2: begin
      lpps_flip_shot shot;
      shot = new(bit_mask($urandom_range(63)));
      flip_and_wait(0, port, 0, shot, tap);
      if (tap == null || tap.hits.size() == 0)
        env.fail($sformatf("no flipped cell of input %0d was read", port));
    end
    3: begin
      lpps_cell_shot shot;
      shot = new(bit_mask($urandom_range(62, 32), 2), catalog);
      flip_and_wait(0, port, 0, shot, tap);
      if (tap == null || tap.hits.size() == 0)
        env.fail($sformatf("no flipped cell of input %0d was read", port));
    end
    5: begin
      logic [31:0] data;
      longint start;
      apb_write(ADDR_PLANE_EN, PLANES_ALL & ~(1 << 1));
      start = env.cycle;
      data  = 0;
      while (data[1] == 0 && env.cycle - start < 20000) apb_read(ADDR_PLANE_STATUS, data);
      if (data[1] == 0) env.fail("plane 1 did not drain");
      apb_write(ADDR_PLANE_EN, PLANES_ALL);
    end
    default: ;
  endcase
endtask

// A table that is a macro in this build, for the fatal event
function automatic int fatal_store(output bit egress);
  lpps_macro_tap group[$];
  int stores[3] = '{`LPPS_TABLE_CELL_LINK, `LPPS_TABLE_VOQ_LINK, `LPPS_TABLE_PACKET_LINK};
  foreach (stores[k]) begin
    egress = (stores[k] == `LPPS_TABLE_PACKET_LINK);
    find_macros(group, egress, 0, stores[k], 0);
    if (group.size() > 0) return stores[k];
  end
  return -1;
endfunction

task automatic check_interrupt(int bit_index);
  logic [31:0] data, want;
  string name;
  name = INT_NAMES[bit_index];
  want = 1 << bit_index;
  wait_cycles(ERRLOG_WAIT);

  // An uncorrectable table error may also count as an uncorrectable memory error
  apb_read(ADDR_INT_STATUS, data);
  if ((data & ~((bit_index == 4) ? 32'h8 : 32'h0)) !== want)
    test_fail($sformatf("%s: INT_STATUS %h, expected %h", name, data, want));
  if (irq !== 1'b1) test_fail($sformatf("%s: irq low with its enable set", name));

  apb_write(ADDR_INT_ENABLE, 32'h3F & ~want);
  wait_cycles(3);
  if (irq !== 1'b0) test_fail($sformatf("%s: irq high with every other bit enabled", name));
  apb_write(ADDR_INT_ENABLE, want);
  wait_cycles(3);
  if (irq !== 1'b1) test_fail($sformatf("%s: irq low after its enable was set again", name));

  apb_write(ADDR_INT_STATUS, 32'h3F & ~want);
  wait_cycles(3);
  apb_read(ADDR_INT_STATUS, data);
  if (data[bit_index] !== 1'b1 || irq !== 1'b1)
    test_fail($sformatf("%s: cleared by a write of the other bits, INT_STATUS %h", name, data));
  apb_write(ADDR_INT_STATUS, want);
  wait_cycles(3);
  apb_read(ADDR_INT_STATUS, data);
  if (data[bit_index] !== 1'b0 || irq !== 1'b0)
    test_fail($sformatf("%s: INT_STATUS %h, irq %b after its W1C", name, data, irq));
endtask

task automatic test_interrupts();
  int order[6] = '{0, 1, 2, 3, 5, 4};
  longint corrected, uncorrectable;
  bit egress;
  int store;
  ecc_traffic(0);

  foreach (order[k]) begin
    int bit_index;
    bit_index = order[k];
    apb_write(ADDR_INT_STATUS, 32'h3F);
    apb_write(ADDR_ERRLOG0, 0);
    apb_write(ADDR_INT_ENABLE, 1 << bit_index);
    wait_cycles(3);
    if (irq !== 1'b0) env.fail($sformatf("%s: irq high before the event", INT_NAMES[bit_index]));

    if (bit_index != 4) begin
      cause_interrupt(bit_index);
      check_interrupt(bit_index);
      if (bit_index == 3) begin
        count_hits(corrected, uncorrectable);
        heal_flips();
        foreach (flipped[f]) flipped[f].forget();
        flipped.delete();
      end
      continue;
    end

    // Fatal last, because the core must be reset after it
    store = fatal_store(egress);
    if (store < 0) begin
      env.fail("FATAL: no control table of this build is a macro");
      continue;
    end
    begin
      lpps_flip_shot shot;
      lpps_macro_tap tap;
      int port;
      port = $urandom_range(NUM_PORTS - 1);
      shot = new(bit_mask(check_bit(store), 2));
      flip_and_wait(egress, port, store, shot, tap);
      if (tap == null || tap.hits.size() == 0) begin
        env.fail($sformatf("FATAL: no flipped word of the %s was read", store_name(egress, store)));
        continue;
      end
      $display("figure: FATAL from the %s of port %0d", store_name(egress, store), port);
      $assertoff(0, dut);
      env.muted = 1;
      check_interrupt(bit_index);
      heal_flips();
      foreach (flipped[f]) flipped[f].forget();
      flipped.delete();
      env.request_reset(4);
      while (env.rst_now) @(ticked);
      while (!env.rst_now) @(ticked);
      env.muted = 0;
      $asserton(0, dut);
      env.muted_count = 0;
      wait_cycles(2);
      apb_expect(ADDR_INT_ENABLE, 'h3B, "after the reset that follows FATAL");
      ecc_traffic(0);
    end
  end
  apb_write(ADDR_INT_ENABLE, 'h3B);
  wait_cycles(1000);
endtask

task automatic cover_test(string name, output bit known);
  known = 1;
  case (name)
    "pool_full":      test_pool_full();
    "drain_mid_cell": test_drain_mid_cell();
    "interrupts":     test_interrupts();
    default:          known = 0;
  endcase
endtask
