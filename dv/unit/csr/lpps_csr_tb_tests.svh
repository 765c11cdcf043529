// Directed and random tests of the CSR testbench, included in its module

task automatic test_reset_values();
  bit [31:0] build = {8'd1, 4'd0, DIE, HAS_FLOWSTATS, HAS_DRAIN, HAS_MCAST, 4'(NC), 4'(NK), 8'(NP)};
  bit [31:0] limits = {8'(LMAX), 12'(EBUF_CELLS / 8), 12'(IBUF_CELLS / 8)};
  event_percent = 0;
  expect_read(ID, 32'h4C50_5053, "ID");
  expect_read(BUILD, build, "BUILD");
  expect_read(LIMITS, limits, "LIMITS");
  expect_read(PLANE_EN, (NK > 4) ? 32'h0000_00FF : 32'h0000_000F, "PLANE_EN");
  expect_read(PLANE_STATUS, (NK > 4) ? 32'h0000_FF00 : 32'h0000_00F0, "PLANE_STATUS");
  for (int c = 0; c < 4; c++) begin
    expect_read(CLASS_CFG + 12'(4 * c), {4'd0, 12'(2 * LMAX), 16'h0008}, "CLASS_CFG");
    expect_read(ISCH_WEIGHT + 12'(4 * c), 32'(LMAX), "ISCH_WEIGHT");
    expect_read(RESEQ_WEIGHT + 12'(4 * c), 32'(LMAX), "RESEQ_WEIGHT");
    expect_read(POOL_MIN + 12'(4 * c), 32'(LMAX), "POOL_MIN");
    expect_read(POOL_CAP + 12'(4 * c), 32'(EBUF_CELLS - 3 * LMAX), "POOL_CAP");
  end
  expect_read(INT_STATUS, 32'd0, "INT_STATUS");
  expect_read(INT_ENABLE, DIE ? 32'h0000_007B : 32'h0000_003B, "INT_ENABLE");
  for (int port = 0; port < NP; port++) begin
    for (int c = 0; c < 4; c++) begin
      expect_read(DROP_COUNT + 12'(4 * (4 * port + c)), 32'd0, "DROP_COUNT");
    end
    expect_read(MALFORMED_COUNT + 12'(4 * port), 32'd0, "MALFORMED_COUNT");
    expect_read(LENERR_COUNT + 12'(4 * port), 32'd0, "LENERR_COUNT");
  end
  expect_read(ECC_CORR_COUNT, 32'd0, "ECC_CORR_COUNT");
  expect_read(ECC_UNCORR_COUNT, 32'd0, "ECC_UNCORR_COUNT");
  expect_read(ERRLOG0, 32'd0, "ERRLOG0");
  expect_read(ERRLOG1, 32'd0, "ERRLOG1");
  if (HAS_FLOWSTATS) begin
    expect_read(FLOW_SEL, 32'd0, "FLOW_SEL");
    expect_read(FLOW_STATUS, 32'd0, "FLOW_STATUS");
    expect_read(FLOW_PKTS, 32'd0, "FLOW_PKTS");
    expect_read(FLOW_BYTES_LO, 32'd0, "FLOW_BYTES_LO");
    expect_read(FLOW_BYTES_HI, 32'd0, "FLOW_BYTES_HI");
  end
  if (HAS_MCAST) begin
    for (int g = 0; g < NG; g++) expect_read(MCAST_GROUP + 12'(4 * g), 32'd0, "MCAST_GROUP");
  end
  if (irq !== 1'b0) fail("irq after reset");
endtask

task automatic test_read_write();
  bit [11:0] writable[$] = '{INT_ENABLE};
  bit error;
  event_percent = 0;
  if (HAS_DRAIN) writable.push_back(PLANE_EN);
  if (HAS_FLOWSTATS) writable.push_back(FLOW_SEL);
  if (HAS_MCAST) begin
    writable.push_back(MCAST_GROUP);
    writable.push_back(MCAST_GROUP + 12'(4 * (NG - 1)));
    writable.push_back(MCAST_GROUP + 12'(4 * $urandom_range(1, NG - 2)));
  end
  for (int c = 0; c < 4; c++) begin
    writable.push_back(CLASS_CFG + 12'(4 * c));
    writable.push_back(ISCH_WEIGHT + 12'(4 * c));
    writable.push_back(RESEQ_WEIGHT + 12'(4 * c));
    writable.push_back(POOL_MIN + 12'(4 * c));
    writable.push_back(POOL_CAP + 12'(4 * c));
  end
  repeat (400) begin
    bit [11:0] address = writable[$urandom_range(writable.size()-1)];
    bit [31:0] data = $urandom();
    bit [31:0] read_back;
    if (address[11:4] == 8'h05) begin
      data = $urandom_range(LMAX, EBUF_CELLS / 4);
    end else if (address[11:4] == 8'h09) begin
      data = $urandom_range(LMAX, EBUF_CELLS);
    end
    apb_write(address, data, 4'($urandom_range(1, 15)), error);
    apb_read(address, read_back, error);
  end
  // Walking ones through every writable bit, full strobes
  foreach (writable[index]) begin
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      bit [31:0] data = 32'd1 << bit_index;
      bit [31:0] read_back;
      if (writable[index][11:4] inside {8'h05, 8'h09}) continue;
      apb_write(writable[index], data, 4'hF, error);
      apb_read(writable[index], read_back, error);
    end
  end
endtask

task automatic test_w1c();
  bit error;
  event_percent = 0;
  expect_read(INT_STATUS, 32'd0, "INT_STATUS idle");

  // Raise both event bits
  event_next = no_events();
  event_next.lenerr[NP-1] = 1;
  step();
  event_next = no_events();
  event_next.malformed[0] = 1;
  step();
  expect_read(INT_STATUS, 32'h3, "INT_STATUS after events");
  if (irq !== 1'b1) fail("irq low with LENERR and MALFORMED enabled");

  // Zeros, disabled lanes and other bits leave them set
  apb_write(INT_STATUS, 32'hFFFF_FFFC, 4'hF, error);
  apb_write(INT_STATUS, 32'h0000_0003, 4'hE, error);
  expect_read(INT_STATUS, 32'h3, "INT_STATUS after writes that clear nothing");

  // Clear one, then the other
  apb_write(INT_STATUS, 32'h0000_0001, 4'h1, error);
  expect_read(INT_STATUS, 32'h2, "INT_STATUS after clearing LENERR");
  apb_write(INT_ENABLE, 32'h0000_0001, 4'h1, error);
  step();
  if (irq !== 1'b0) fail("irq high with MALFORMED masked");
  apb_write(INT_ENABLE, 32'h0000_003B, 4'h1, error);
  step();
  if (irq !== 1'b1) fail("irq low with MALFORMED enabled");
  apb_write(INT_STATUS, 32'h0000_0002, 4'h1, error);
  expect_read(INT_STATUS, 32'h0, "INT_STATUS after clearing MALFORMED");
  if (irq !== 1'b0) fail("irq high with status clear");

  // Reserved bits read back as zero
  apb_write(INT_ENABLE, 32'hFFFF_FFFF, 4'hF, error);
  expect_read(INT_ENABLE, DIE ? 32'h0000_00FF : 32'h0000_003F, "INT_ENABLE all ones");
endtask

task automatic test_rc();
  bit [31:0] data;
  bit error;
  bit [11:0] addresses[$];
  map_addresses(addresses);
  event_percent = 30;
  repeat (200) step();
  event_percent = 0;

  // Reads do not clear
  for (int port = 0; port < NP; port++) begin
    bit [11:0] address = MALFORMED_COUNT + 12'(4 * port);
    bit [31:0] first;
    apb_read(address, first, error);
    if (first == 0) fail($sformatf("MALFORMED_COUNT[%0d] did not count", port));
    expect_read(address, first, "MALFORMED_COUNT read twice");
  end

  // Any write clears the whole counter
  foreach (addresses[index]) begin
    int port;
    int c;
    if (model.decode(addresses[index], port, c) == KIND_RC) begin
      apb_write(addresses[index], $urandom(), 4'($urandom()), error);
      if (error) fail($sformatf("clearing write to %h refused", addresses[index]));
      expect_read(addresses[index], 32'd0, "counter after a clearing write");
    end
  end
endtask

task automatic test_errors();
  bit [11:0] outside[$] = '{
      12'h00C,
      12'h018,
      12'h01C,
      12'h068,
      12'h06C,
      12'h078,
      12'h07C,
      12'h088,
      12'h0FC,
      (PW > 4) ? 12'h100 : 12'h280,
      (PW > 4) ? 12'h1FC : 12'h2FC,
      (PW > 4) ? 12'h800 : 12'h5FC,
      12'h314,
      12'h3FC,
      12'h500,
      12'hFFC,
      12'h001,
      12'h002,
      12'h003,
      12'h065,
      12'h071,
      12'h106,
      12'h023,
      12'h302,
      12'h401
  };
  bit [31:0] data;
  bit error;
  event_percent = 0;
  if (DIE) begin
    outside = outside.find(address) with (address != LANE_UP);
    outside.push_back(12'h560);
    outside.push_back(12'h5FC);
    outside.push_back(12'h502);
    outside.push_back(12'h600);
  end
  if (NP < (1 << PW)) begin
    outside.push_back(DROP_COUNT + 12'(16 * NP));
    outside.push_back(MALFORMED_COUNT + 12'(4 * NP));
    outside.push_back(LENERR_COUNT + 12'(4 * NP));
    outside.push_back(DROP_COUNT + 12'((16 << PW) - 4));
  end
  if (!HAS_FLOWSTATS) begin
    outside.push_back(FLOW_SEL);
    outside.push_back(FLOW_STATUS);
    outside.push_back(FLOW_PKTS);
    outside.push_back(FLOW_BYTES_LO);
    outside.push_back(FLOW_BYTES_HI);
  end
  if (!HAS_MCAST) begin
    outside.push_back(MCAST_GROUP);
    outside.push_back(MCAST_GROUP + 12'(4 * $urandom_range(1, NG - 2)));
    outside.push_back(MCAST_GROUP + 12'(4 * (NG - 1)));
  end

  // Outside the map, reads and writes
  foreach (outside[index]) begin
    apb_read(outside[index], data, error);
    if (!error || data !== 0) fail($sformatf("read of %h: pslverr %b", outside[index], error));
    expect_write_error(outside[index], $urandom(), 4'hF, 1, "outside the map");
  end

  // Read-only registers
  expect_write_error(ID, 32'h0, 4'hF, 1, "ID");
  expect_write_error(BUILD, 32'h0, 4'hF, 1, "BUILD");
  expect_write_error(LIMITS, 32'h0, 4'hF, 1, "LIMITS");
  expect_write_error(PLANE_STATUS, 32'h0, 4'hF, 1, "PLANE_STATUS");
  expect_write_error(PLANE_EN, 32'h5, 4'hF, !HAS_DRAIN, "PLANE_EN");
  expect_write_error(ERRLOG1, 32'h0, 4'hF, 1, "ERRLOG1");
  if (HAS_FLOWSTATS) begin
    expect_write_error(FLOW_STATUS, 32'h0, 4'hF, 1, "FLOW_STATUS");
    expect_write_error(FLOW_PKTS, 32'h0, 4'hF, 1, "FLOW_PKTS");
    expect_write_error(FLOW_BYTES_LO, 32'h0, 4'hF, 1, "FLOW_BYTES_LO");
    expect_write_error(FLOW_BYTES_HI, 32'h0, 4'hF, 1, "FLOW_BYTES_HI");
  end

  // Zero weights, whole or through the strobes
  for (int c = 0; c < 4; c++) begin
    expect_write_error(ISCH_WEIGHT + 12'(4 * c), 32'h0, 4'hF, 1, "ISCH_WEIGHT 0");
    expect_write_error(RESEQ_WEIGHT + 12'(4 * c), 32'hFFFF_0000, 4'hF, 1, "RESEQ_WEIGHT 0");
  end
  expect_write_error(ISCH_WEIGHT, 32'h0000_0100, 4'hF, 0, "ISCH_WEIGHT 256");
  expect_write_error(ISCH_WEIGHT, 32'h0000_0000, 4'h2, 1, "ISCH_WEIGHT high byte to 0");
  expect_write_error(ISCH_WEIGHT, 32'h0000_0000, 4'h1, 0, "ISCH_WEIGHT low byte to 0");
  expect_write_error(ISCH_WEIGHT, 32'h0000_0000, 4'hC, 0, "ISCH_WEIGHT reserved lanes");

  // Pools, one rule at a time from the reset values
  expect_write_error(POOL_MIN, 32'(LMAX - 1), 4'hF, 1, "POOL_MIN below LMAX");
  expect_write_error(POOL_MIN, 32'(LMAX), 4'hF, 0, "POOL_MIN at LMAX");
  expect_write_error(POOL_CAP + 12'h4, 32'(LMAX + 4), 4'hF, 0, "POOL_CAP lowered");
  expect_write_error(POOL_MIN + 12'h4, 32'(LMAX + 5), 4'hF, 1, "POOL_MIN above its cap");
  expect_write_error(POOL_MIN + 12'h4, 32'(LMAX + 4), 4'hF, 0, "POOL_MIN at its cap");
  expect_write_error(POOL_CAP + 12'h4, 32'(LMAX + 3), 4'hF, 1, "POOL_CAP below its minimum");
  expect_write_error(POOL_CAP + 12'h8, 32'(EBUF_CELLS), 4'hF, 0, "POOL_CAP at EBUF_CELLS");
  expect_write_error(POOL_MIN + 12'h8, 32'(EBUF_CELLS - 3 * LMAX - 3), 4'hF, 1,
                     "POOL_MIN sum one above EBUF_CELLS");
  expect_write_error(POOL_MIN + 12'h8, 32'(EBUF_CELLS - 3 * LMAX - 4), 4'hF, 0,
                     "POOL_MIN sum at EBUF_CELLS");
  expect_write_error(POOL_MIN, 32'(LMAX + 1), 4'hF, 1, "POOL_MIN growing past the sum");
  expect_write_error(POOL_MIN + 12'h8, 32'(LMAX), 4'hF, 0, "POOL_MIN shrinking");
  expect_write_error(POOL_MIN, 32'(LMAX + 1), 4'hF, 0, "POOL_MIN growing into the room");
  expect_write_error(POOL_CAP + 12'hC, 32'(EBUF_CELLS + 1), 4'hF, 1, "POOL_CAP above EBUF_CELLS");
  expect_write_error(POOL_CAP + 12'hC, 32'h0000_F000 | 32'(EBUF_CELLS), 4'hF, 0,
                     "POOL_CAP reserved bits ignored");
  expect_write_error(POOL_CAP + 12'hC, 32'h0, 4'h0, 0, "POOL_CAP with no lanes");
  expect_write_error(POOL_CAP + 12'hC, 32'h0, 4'h2, 1, "POOL_CAP upper lane to 0");
  expect_write_error(POOL_MIN + 12'hC, 32'h0, 4'h3, 1, "POOL_MIN low lanes to 0");
endtask

// Counter events in the access cycle of a read and of a clearing write
task automatic test_same_cycle();
  apb_op op;
  bit error;
  event_percent = 0;

  // Read meets an increment: old value returned, increment kept
  for (int port = 0; port < NP; port++) begin
    event_next = no_events();
    event_next.lenerr[port] = 1;
    event_next.drop_valid[port] = 1;
    event_next.drop_class[port] = 2'(port);
    step();
    op = no_events();
    op.address = LENERR_COUNT + 12'(4 * port);
    op.lenerr[port] = 1;
    transfer(op);
    if (op.read_data !== 32'd1) fail($sformatf("LENERR_COUNT[%0d] read %h", port, op.read_data));
    expect_read(op.address, 32'd2, "LENERR_COUNT after the read");

    op = no_events();
    op.address = DROP_COUNT + 12'(4 * (4 * port + port % 4));
    op.drop_valid[port] = 1;
    op.drop_class[port] = 2'(port);
    transfer(op);
    if (op.read_data !== 32'd1) fail($sformatf("DROP_COUNT[%0d] read %h", port, op.read_data));
    expect_read(op.address, 32'd2, "DROP_COUNT after the read");
  end

  // Clear meets an increment: the counter is left at 1
  for (int port = 0; port < NP; port++) begin
    op = no_events();
    op.write = 1;
    op.address = LENERR_COUNT + 12'(4 * port);
    op.data = $urandom();
    op.strobe = 4'hF;
    op.lenerr[port] = 1;
    transfer(op);
    expect_read(op.address, 32'd1, "LENERR_COUNT cleared with an event");

    op = no_events();
    op.write = 1;
    op.address = MALFORMED_COUNT + 12'(4 * port);
    op.malformed[port] = 1;
    transfer(op);
    expect_read(op.address, 32'd1, "MALFORMED_COUNT cleared with an event");

    op = no_events();
    op.write = 1;
    op.address = DROP_COUNT + 12'(4 * (4 * port + port % 4));
    op.drop_valid[port] = 1;
    op.drop_class[port] = 2'(port);
    transfer(op);
    expect_read(op.address, 32'd1, "DROP_COUNT cleared with an event");
  end

  // W1C meets a new event of the same bit: it stays set
  op = no_events();
  op.write = 1;
  op.address = INT_STATUS;
  op.data = 32'h3;
  op.strobe = 4'h1;
  op.lenerr[0] = 1;
  transfer(op);
  expect_read(INT_STATUS, 32'h1, "INT_STATUS cleared with a LENERR event");

  // Saturation, from counters loaded close to the top
  $assertoff(0, dut.u_csr_chk.a_counters);
  dut.u_counters.g_port[0].g_drop[1].u_counter.count_reg = 32'hFFFF_FFFE;
  dut.u_counters.g_port[NP-1].u_malformed.count_reg = 32'hFFFF_FFFE;
  dut.u_counters.g_port[NP-1].u_lenerr.count_reg = 32'hFFFF_FFFF;
  dut.u_counters.g_port[0].g_drop[2].u_counter.count_reg = 32'h0000_FFFF;
  dut.u_counters.g_port[0].u_malformed.count_reg = 32'h0001_FFFF;
  model.drop_count[0][2] = 32'h0000_FFFF;
  model.malformed_count[0] = 32'h0001_FFFF;
  model.drop_count[0][1] = 32'hFFFF_FFFE;
  model.malformed_count[NP-1] = 32'hFFFF_FFFE;
  model.lenerr_count[NP-1] = 32'hFFFF_FFFF;
  step();
  step();
  $asserton(0, dut.u_csr_chk.a_counters);
  repeat (3) begin
    event_next = no_events();
    event_next.drop_valid[0] = 1;
    event_next.drop_class[0] = 1;
    event_next.malformed[NP-1] = 1;
    event_next.lenerr[NP-1] = 1;
    step();
  end
  expect_read(DROP_COUNT + 12'h004, 32'hFFFF_FFFF, "DROP_COUNT saturated");

  // A carry from the low half into the high half
  event_next = no_events();
  event_next.drop_valid[0] = 1;
  event_next.drop_class[0] = 2;
  event_next.malformed[0] = 1;
  step();
  expect_read(DROP_COUNT + 12'h008, 32'h0001_0000, "DROP_COUNT past 0xFFFF");
  expect_read(MALFORMED_COUNT, 32'h0002_0000, "MALFORMED_COUNT past 0x1FFFF");
  expect_read(MALFORMED_COUNT + 12'(4 * (NP - 1)), 32'hFFFF_FFFF, "MALFORMED_COUNT saturated");
  op = no_events();
  op.write = 1;
  op.address = LENERR_COUNT + 12'(4 * (NP - 1));
  op.lenerr[NP-1] = 1;
  transfer(op);
  expect_read(op.address, 32'd1, "saturated LENERR_COUNT cleared with an event");
endtask

// Setup in the last reset cycle and in the first cycle after it
task automatic test_first_cycle();
  apb_op op;
  bit error;
  event_percent = 0;
  gap_max = 0;
  apb_write(INT_ENABLE, 32'h0, 4'hF, error);
  apb_write(ISCH_WEIGHT + 12'h4, 32'h77, 4'hF, error);

  // Setup in the last reset cycle: the access phase waits one cycle
  reset_left = 3;
  step();
  step();
  op = no_events();
  op.address = INT_ENABLE;
  apb_queue.push_back(op);
  step();
  if (rst_n !== 1'b0 || !s_apb_psel || s_apb_penable) fail("setup phase not in reset");
  while (!op.done) step();
  if (op.done_after_reset != 2 || op.read_data !== (DIE ? 32'h7B : 32'h3B) || op.error) begin
    fail($sformatf(
         "access after reset done in cycle %0d, read %h error %b",
         op.done_after_reset,
         op.read_data,
         op.error
         ));
  end

  // Setup in the first cycle after reset: no wait state
  reset_left = 2;
  step();
  step();
  op = no_events();
  op.write = 1;
  op.address = ISCH_WEIGHT + 12'h4;
  op.data = 32'h99;
  op.strobe = 4'hF;
  apb_queue.push_back(op);
  step();
  if (cycles_out_of_reset != 1 || !s_apb_psel || s_apb_penable) begin
    fail("setup phase not in the first cycle after reset");
  end
  step();
  if (!op.done || op.done_after_reset != 2 || op.error) begin
    fail("write set up in the first cycle after reset did not complete in the second");
  end
  expect_read(ISCH_WEIGHT + 12'h4, 32'h99, "ISCH_WEIGHT[1] written right after reset");

  // A read set up there, then back-to-back accesses
  reset_left = 2;
  step();
  step();
  op = no_events();
  op.address = ID;
  apb_queue.push_back(op);
  step();
  step();
  if (!op.done || op.read_data !== 32'h4C50_5053) fail("ID right after reset");
  op = no_events();
  op.write = 1;
  op.address = INT_ENABLE;
  op.data = 32'h1;
  op.strobe = 4'h1;
  apb_queue.push_back(op);
  op = no_events();
  op.address = INT_ENABLE;
  transfer(op);
  if (op.read_data !== 32'h1) fail("back-to-back read after write");
endtask

// Accesses that span a reset complete in the second cycle after it and act
// on the reset register file
task automatic test_reset_access();
  apb_op op;
  bit error;
  event_percent = 0;
  gap_max = 0;
  apb_write(ISCH_WEIGHT, 32'h77, 4'hF, error);
  apb_write(POOL_MIN, 32'(LMAX + 2), 4'hF, error);
  if (error) fail("POOL_MIN raise refused");

  // This cap is below the minimum written above but not below the reset one
  reset_left = 5;
  step();
  op = no_events();
  op.write = 1;
  op.address = POOL_CAP;
  op.data = 32'(LMAX + 1);
  op.strobe = 4'hF;
  transfer(op);
  if (op.done_after_reset != 2 || op.error) begin
    fail($sformatf(
         "POOL_CAP write across reset done in cycle %0d, error %b", op.done_after_reset, op.error));
  end
  expect_read(POOL_CAP, 32'(LMAX + 1), "POOL_CAP written across reset");
  expect_read(POOL_MIN, 32'(LMAX), "POOL_MIN after reset");

  // A read returns the reset value
  apb_write(ISCH_WEIGHT, 32'h77, 4'hF, error);
  reset_left = 3;
  step();
  op = no_events();
  op.address = ISCH_WEIGHT;
  transfer(op);
  if (op.done_after_reset != 2 || op.read_data !== 32'(LMAX) || op.error) begin
    fail($sformatf(
         "ISCH_WEIGHT read across reset done in cycle %0d, read %h",
         op.done_after_reset,
         op.read_data
         ));
  end

  // Setup before reset, access phase in it
  op = no_events();
  op.write = 1;
  op.address = RESEQ_WEIGHT + 12'h8;
  op.data = 32'h1234;
  op.strobe = 4'hF;
  apb_queue.push_back(op);
  step();
  if (!rst_n || !s_apb_psel || s_apb_penable) fail("setup phase not before reset");
  reset_left = 3;
  while (!op.done) step();
  if (op.done_after_reset != 2 || op.error) begin
    fail($sformatf("write started before reset done in cycle %0d", op.done_after_reset));
  end
  expect_read(RESEQ_WEIGHT + 12'h8, 32'h1234, "RESEQ_WEIGHT[2] written across reset");

  // A refused write and a clearing write across reset
  reset_left = 2;
  step();
  op = no_events();
  op.write = 1;
  op.address = ISCH_WEIGHT + 12'hC;
  op.data = 32'h0;
  op.strobe = 4'hF;
  transfer(op);
  if (op.done_after_reset != 2 || !op.error) fail("zero weight across reset not refused");
  expect_read(ISCH_WEIGHT + 12'hC, 32'(LMAX), "ISCH_WEIGHT[3] after a refused write");
  reset_left = 2;
  step();
  op = no_events();
  op.write = 1;
  op.address = LENERR_COUNT;
  op.lenerr[0] = 1;
  transfer(op);
  if (op.done_after_reset != 2 || op.error) fail("clearing write across reset");
  expect_read(LENERR_COUNT, 32'd1, "LENERR_COUNT cleared across reset with an event");
endtask

// Pool registers in service: the order software uses, then random writes
task automatic test_pools();
  bit [31:0] data;
  bit error;
  event_percent = 0;
  for (int c = 0; c < 4; c++) begin
    expect_read(POOL_MIN + 12'(4 * c), 32'(LMAX), "POOL_MIN reset");
    expect_read(POOL_CAP + 12'(4 * c), 32'(EBUF_CELLS - 3 * LMAX), "POOL_CAP reset");
  end

  // Back to back, so each check meets the write just before it
  gap_max = 0;

  // A minimum above the cap goes in after the cap is raised
  expect_write_error(POOL_MIN + 12'h4, 32'(EBUF_CELLS - 3 * LMAX + 1), 4'hF, 1,
                     "POOL_MIN[1] above the reset cap");
  expect_write_error(POOL_CAP + 12'h4, 32'(EBUF_CELLS), 4'hF, 0, "POOL_CAP[1] raised");
  expect_write_error(POOL_MIN + 12'h4, 32'(EBUF_CELLS - 3 * LMAX + 1), 4'hF, 1,
                     "POOL_MIN[1] past the sum");
  expect_write_error(POOL_MIN + 12'h4, 32'(EBUF_CELLS - 3 * LMAX), 4'hF, 0,
                     "POOL_MIN[1] filling the store");

  // Moving room from one class to another: lower first, then raise
  expect_write_error(POOL_CAP + 12'h8, 32'(EBUF_CELLS), 4'hF, 0, "POOL_CAP[2] raised");
  expect_write_error(POOL_MIN + 12'h8, 32'(LMAX + 8), 4'hF, 1, "POOL_MIN[2] before room");
  expect_write_error(POOL_MIN + 12'h4, 32'(EBUF_CELLS - 3 * LMAX - 8), 4'hF, 0,
                     "POOL_MIN[1] lowered");
  expect_write_error(POOL_MIN + 12'h8, 32'(LMAX + 8), 4'hF, 0, "POOL_MIN[2] into the room");
  expect_write_error(POOL_CAP + 12'h4, 32'(EBUF_CELLS - 3 * LMAX - 9), 4'hF, 1,
                     "POOL_CAP[1] under its minimum");

  // Random writes of both against the model, with a reset among them
  gap_max = 1;
  repeat (300) begin
    int c = $urandom_range(3);
    bit [11:0] address = ($urandom_range(1) ? POOL_MIN : POOL_CAP) + 12'(4 * c);
    if ($urandom_range(3) == 0) begin
      apb_read(address, data, error);
    end else begin
      apb_write(address, $urandom_range(LMAX - 2, EBUF_CELLS + 2), 4'($urandom()), error);
    end
    if ($urandom_range(199) == 0) reset_left = 2;
  end
endtask

// ERRLOG0 as the register table lays it out
function automatic bit [31:0] errlog0_value(bit [1:0] kind, bit egress, int port,
                                            bit [11:0] address);
  return {4'd0, address, 3'd0, 5'(port), 3'd0, egress, 1'b0, kind, 1'b1};
endfunction

function automatic apb_op all_ecc_events();
  apb_op op = no_events();
  for (int port = 0; port < NP; port++) begin
    op.ibuf_corr[port]   = 2'b11;
    op.ibuf_uncorr[port] = 2'b11;
    op.ebuf_corr[port]   = 2'b11;
    op.ebuf_uncorr[port] = 2'b11;
    op.eseq_corr[port]   = 1'b1;
    op.eseq_uncorr[port] = 1'b1;
  end
  return op;
endfunction

task automatic test_ecc_counters();
  apb_op op;
  bit [31:0] data;
  bit error;
  event_percent = 0;
  gap_max = 0;

  // Events of one cycle add up, whatever buffer or memory they come from
  event_next = no_events();
  event_next.ibuf_corr[0] = 2'b11;
  event_next.ebuf_corr[NP-1] = 2'b01;
  event_next.ebuf_uncorr[1] = 2'b10;
  step();
  expect_read(ECC_CORR_COUNT, 32'd3, "ECC_CORR_COUNT after three events");
  expect_read(ECC_UNCORR_COUNT, 32'd1, "ECC_UNCORR_COUNT after one event");
  event_next = all_ecc_events();
  step();
  expect_read(ECC_CORR_COUNT, 32'(3 + 5 * NP), "ECC_CORR_COUNT after every strobe");
  expect_read(ECC_UNCORR_COUNT, 32'(1 + 5 * NP), "ECC_UNCORR_COUNT after every strobe");

  // Random strobes under reads
  ecc_percent = 30;
  repeat (300) apb_read($urandom_range(1) ? ECC_CORR_COUNT : ECC_UNCORR_COUNT, data, error);
  ecc_percent = 0;
  repeat (2) step();

  // A read returns the count before the events of its cycle
  op = no_events();
  op.address = ECC_CORR_COUNT;
  op.ibuf_corr[NP/2] = 2'b01;
  op.ebuf_corr[0] = 2'b10;
  data = model.ecc_corr_count;
  transfer(op);
  if (op.read_data !== data)
    fail($sformatf("ECC_CORR_COUNT read %h, expected %h", op.read_data, data));
  expect_read(ECC_CORR_COUNT, data + 2, "ECC_CORR_COUNT after the read");

  // A clearing write keeps every event of its cycle
  op = no_events();
  op.write = 1;
  op.address = ECC_CORR_COUNT;
  op.data = $urandom();
  op.strobe = 4'($urandom());
  op.ibuf_corr[0] = 2'b11;
  op.ebuf_corr[NP-1] = 2'b11;
  op.ibuf_corr[1] = 2'b10;
  transfer(op);
  if (op.error) fail("clearing write to ECC_CORR_COUNT refused");
  expect_read(ECC_CORR_COUNT, 32'd5, "ECC_CORR_COUNT cleared with five events");

  // Events of the setup phase reach the counter in the access phase
  event_next = no_events();
  event_next.ebuf_corr[1] = 2'b11;
  event_next.ibuf_corr[NP-1] = 2'b01;
  apb_write(ECC_CORR_COUNT, 32'd0, 4'hF, error);
  expect_read(ECC_CORR_COUNT, 32'd3, "ECC_CORR_COUNT cleared as its events arrive");
  op = no_events();
  op.write = 1;
  op.address = ECC_UNCORR_COUNT;
  op.ebuf_uncorr[NP-1] = 2'b01;
  transfer(op);
  expect_read(ECC_UNCORR_COUNT, 32'd1, "ECC_UNCORR_COUNT cleared with one event");
  apb_write(ECC_UNCORR_COUNT, 32'd0, 4'h0, error);
  expect_read(ECC_UNCORR_COUNT, 32'd0, "ECC_UNCORR_COUNT cleared");

  // Saturation, from counts loaded close to the top
  $assertoff(0, dut.u_csr_chk.a_ecc_counters);
  dut.u_counters.u_ecc_corr.count_reg = 32'hFFFF_FFF0;
  dut.u_counters.u_ecc_uncorr.count_reg = 32'hFFFF_FFFE;
  model.ecc_corr_count = 32'hFFFF_FFF0;
  model.ecc_uncorr_count = 32'hFFFF_FFFE;
  step();
  step();
  $asserton(0, dut.u_csr_chk.a_ecc_counters);
  event_next = all_ecc_events();
  step();
  expect_read(ECC_CORR_COUNT, 32'hFFFF_FFFF, "ECC_CORR_COUNT saturated");
  expect_read(ECC_UNCORR_COUNT, 32'hFFFF_FFFF, "ECC_UNCORR_COUNT saturated");
  op = all_ecc_events();
  op.write = 1;
  op.address = ECC_CORR_COUNT;
  transfer(op);
  expect_read(ECC_CORR_COUNT, 32'(5 * NP), "saturated ECC_CORR_COUNT cleared with events");
endtask

task automatic test_error_log();
  apb_op op;
  bit [31:0] data;
  bit error;
  int high = NP - 1;
  int middle = NP / 2;
  event_percent = 0;
  expect_read(ERRLOG0, 32'd0, "ERRLOG0 empty");

  // The lowest port wins, whichever buffer reports it
  event_next = no_events();
  event_next.ebuf_log_valid[2] = 1;
  event_next.ebuf_log_kind[2] = 2'd1;
  event_next.ebuf_log_addr[2] = 12'hA5C;
  event_next.ebuf_log_syndrome[2] = 11'h5A3;
  event_next.ibuf_log_valid[high] = 1;
  event_next.ebuf_log_valid[high] = 1;
  step();
  expect_read(ERRLOG0, errlog0_value(2'd1, 1'b1, 2, 12'hA5C), "ERRLOG0, output 2 first");
  expect_read(ERRLOG1, 32'h5A3, "ERRLOG1, output 2 first");

  // Later errors leave the log alone
  event_next = no_events();
  event_next.ibuf_log_valid[0] = 1;
  event_next.ibuf_log_kind[0] = 2'd3;
  step();
  expect_read(ERRLOG0, errlog0_value(2'd1, 1'b1, 2, 12'hA5C), "ERRLOG0 after a later error");

  // A clearing write empties both words
  apb_write(ERRLOG0, $urandom(), 4'($urandom()), error);
  if (error) fail("clearing write to ERRLOG0 refused");
  expect_read(ERRLOG0, 32'd0, "ERRLOG0 after a clearing write");
  expect_read(ERRLOG1, 32'd0, "ERRLOG1 after a clearing write");

  // The input buffer wins over the output buffer of the same port
  event_next = no_events();
  event_next.ebuf_log_valid[1] = 1;
  event_next.ibuf_log_valid[1] = 1;
  event_next.ibuf_log_kind[1] = 2'd2;
  event_next.ibuf_log_addr[1] = 12'h123;
  event_next.ibuf_log_syndrome[1] = 11'h7FF;
  event_next.ibuf_log_valid[high] = 1;
  step();
  expect_read(ERRLOG0, errlog0_value(2'd2, 1'b0, 1, 12'h123), "ERRLOG0, input 1 first");
  expect_read(ERRLOG1, 32'h7FF, "ERRLOG1, input 1 first");

  // A clearing write that meets an error logs that error
  op = no_events();
  op.write = 1;
  op.address = ERRLOG0;
  op.ebuf_log_valid[high] = 1;
  op.ebuf_log_kind[high] = 2'd0;
  op.ebuf_log_addr[high] = 12'hFFF;
  op.ebuf_log_syndrome[high] = 11'h001;
  transfer(op);
  expect_read(ERRLOG0, errlog0_value(2'd0, 1'b1, high, 12'hFFF), "ERRLOG0 cleared with an error");
  expect_read(ERRLOG1, 32'h001, "ERRLOG1 cleared with an error");

  // A read returns the log before an error of its cycle
  apb_write(ERRLOG0, 32'd0, 4'hF, error);
  op = no_events();
  op.address = ERRLOG0;
  op.ibuf_log_valid[middle] = 1;
  op.ibuf_log_kind[middle] = 2'd3;
  op.ibuf_log_addr[middle] = 12'h0F0;
  transfer(op);
  if (op.read_data !== 32'd0)
    fail($sformatf("ERRLOG0 read %h with an error in its cycle", op.read_data));
  expect_read(ERRLOG0, errlog0_value(2'd3, 1'b0, middle, 12'h0F0), "ERRLOG0 after the read");

  // Random errors, reads and clears
  ecc_percent = 15;
  repeat (400) begin
    case ($urandom_range(
        3
    ))
      0: apb_write(ERRLOG0, $urandom(), 4'($urandom()), error);
      1: apb_read(ERRLOG1, data, error);
      default: apb_read(ERRLOG0, data, error);
    endcase
  end
  ecc_percent = 0;
endtask

task automatic test_interrupts();
  apb_op op;
  bit error;
  event_percent = 0;
  apb_write(INT_STATUS, 32'h3F, 4'h1, error);

  // A corrected error sets ECC_CORR, which is masked after reset
  event_next = no_events();
  event_next.ebuf_corr[NP-1] = 2'b10;
  step();
  expect_read(INT_STATUS, 32'h04, "INT_STATUS after a corrected error");
  if (irq !== 1'b0) fail("irq from ECC_CORR with the reset enables");
  apb_write(INT_ENABLE, 32'h3F, 4'h1, error);
  step();
  if (irq !== 1'b1) fail("irq low with ECC_CORR enabled");
  apb_write(INT_STATUS, 32'h04, 4'h1, error);
  step();
  if (irq !== 1'b0) fail("irq high after ECC_CORR was cleared");

  // An uncorrectable cell sets ECC_UNCORR only, a table FATAL only
  event_next = no_events();
  event_next.ibuf_uncorr[0] = 2'b01;
  step();
  expect_read(INT_STATUS, 32'h08, "INT_STATUS after an uncorrectable cell");
  apb_write(INT_STATUS, 32'h08, 4'h1, error);
  event_next = no_events();
  event_next.ebuf_uncorr[NP/2] = 2'b10;
  step();
  expect_read(INT_STATUS, 32'h10, "INT_STATUS after an uncorrectable table word");
  if (irq !== 1'b1) fail("irq low with FATAL set");

  // Each enable bit masks its own status bit
  apb_write(INT_ENABLE, 32'h2F, 4'h1, error);
  step();
  if (irq !== 1'b0) fail("irq high with FATAL masked");
  apb_write(INT_ENABLE, 32'h10, 4'h1, error);
  step();
  if (irq !== 1'b1) fail("irq low with only FATAL enabled");

  // A clear that meets a new event of the same bit leaves it set
  op = no_events();
  op.write = 1;
  op.address = INT_STATUS;
  op.data = 32'h1C;
  op.strobe = 4'h1;
  op.ibuf_uncorr[NP-1] = 2'b11;
  op.ebuf_corr[0] = 2'b01;
  transfer(op);
  expect_read(INT_STATUS, 32'h1C, "INT_STATUS cleared with new memory errors");
  apb_write(INT_STATUS, 32'h3F, 4'h1, error);
  expect_read(INT_STATUS, 32'h00, "INT_STATUS after clearing every bit");
  apb_write(INT_ENABLE, 32'h3B, 4'h1, error);

  // Random events against the model
  ecc_percent   = 5;
  event_percent = 5;
  repeat (200) begin
    if ($urandom_range(1)) apb_write(INT_STATUS, $urandom(), 4'($urandom()), error);
    else apb_write(INT_ENABLE, $urandom(), 4'($urandom()), error);
  end
  ecc_percent   = 0;
  event_percent = 0;
endtask

// Resequencer link reports: counting, interrupts, log kind, table and order
task automatic test_eseq_errors();
  apb_op op;
  bit [31:0] data;
  bit error;
  int high = NP - 1;
  event_percent = 0;
  gap_max = 0;
  apb_write(INT_ENABLE, 32'h3F, 4'h1, error);

  // Every output in one cycle, corrected
  event_next = no_events();
  for (int port = 0; port < NP; port++) begin
    event_next.eseq_corr[port] = 1;
    event_next.eseq_log_valid[port] = 1;
    event_next.eseq_log_addr[port] = 12'(16 * port + 3);
    event_next.eseq_log_syndrome[port] = 11'(port + 1);
  end
  step();
  expect_read(ECC_CORR_COUNT, 32'(NP), "ECC_CORR_COUNT after every output");
  expect_read(ECC_UNCORR_COUNT, 32'd0, "ECC_UNCORR_COUNT after corrected reports");
  expect_read(INT_STATUS, 32'h04, "INT_STATUS after corrected reports");
  expect_read(ERRLOG0, errlog0_value(2'd2, 1'b1, 0, 12'h003), "ERRLOG0, output 0 links");
  expect_read(ERRLOG1, {16'd0, TABLE_PACKET_LINK, 12'h001}, "ERRLOG1, output 0 links");

  // Uncorrectable: FATAL like any table, and kind 3 in the log
  apb_write(ERRLOG0, 32'd0, 4'hF, error);
  event_next = no_events();
  event_next.eseq_uncorr[high] = 1;
  event_next.eseq_log_valid[high] = 1;
  event_next.eseq_log_addr[high] = 12'hABC;
  event_next.eseq_log_syndrome[high] = 11'h2D5;
  event_next.ebuf_uncorr[0] = 2'b01;
  step();
  expect_read(ECC_UNCORR_COUNT, 32'd2, "ECC_UNCORR_COUNT after two reports");
  expect_read(INT_STATUS, 32'h1C, "INT_STATUS after an uncorrectable link");
  expect_read(ERRLOG0, errlog0_value(2'd3, 1'b1, high, 12'hABC), "ERRLOG0, uncorrectable link");
  expect_read(ERRLOG1, {16'd0, TABLE_PACKET_LINK, 1'b0, 11'h2D5}, "ERRLOG1, uncorrectable link");
  apb_write(INT_STATUS, 32'h3F, 4'h1, error);
  event_next = no_events();
  event_next.eseq_uncorr[0] = 1;
  step();
  expect_read(INT_STATUS, 32'h10, "INT_STATUS, FATAL alone from the links");

  // At one output the output buffer comes first, with its own table code
  apb_write(ERRLOG0, 32'd0, 4'hF, error);
  event_next = no_events();
  event_next.eseq_corr[1] = 1;
  event_next.eseq_log_valid[1] = 1;
  event_next.ebuf_log_valid[1] = 1;
  event_next.ebuf_log_kind[1] = 2'd2;
  event_next.ebuf_log_addr[1] = 12'h055;
  event_next.ebuf_log_table[1] = 4'd10;
  event_next.ebuf_log_syndrome[1] = 11'h011;
  step();
  expect_read(ERRLOG0, errlog0_value(2'd2, 1'b1, 1, 12'h055), "ERRLOG0, output buffer first");
  expect_read(ERRLOG1, {16'd0, 4'd10, 12'h011}, "ERRLOG1, output buffer table code");

  // The input buffer of the same port comes before the links
  apb_write(ERRLOG0, 32'd0, 4'hF, error);
  event_next = no_events();
  event_next.eseq_corr[1] = 1;
  event_next.eseq_log_valid[1] = 1;
  event_next.ibuf_log_valid[1] = 1;
  event_next.ibuf_log_kind[1] = 2'd3;
  event_next.ibuf_log_addr[1] = 12'h7E7;
  event_next.ibuf_log_table[1] = 4'd5;
  event_next.ibuf_log_syndrome[1] = 11'h400;
  step();
  expect_read(ERRLOG0, errlog0_value(2'd3, 1'b0, 1, 12'h7E7), "ERRLOG0, input buffer first");
  expect_read(ERRLOG1, {16'd0, 4'd5, 12'h400}, "ERRLOG1, input buffer table code");

  // Links of a lower port come before both buffers of a higher one
  apb_write(ERRLOG0, 32'd0, 4'hF, error);
  event_next = no_events();
  event_next.eseq_uncorr[0] = 1;
  event_next.eseq_log_valid[0] = 1;
  event_next.eseq_log_addr[0] = 12'h100;
  event_next.ibuf_log_valid[1] = 1;
  event_next.ebuf_log_valid[1] = 1;
  step();
  expect_read(ERRLOG0, errlog0_value(2'd3, 1'b1, 0, 12'h100), "ERRLOG0, output 0 links first");

  // A clearing write keeps the link reports of its cycle
  op = no_events();
  op.write = 1;
  op.address = ECC_CORR_COUNT;
  op.eseq_corr[high] = 1;
  op.eseq_corr[0] = 1;
  op.ibuf_corr[0] = 2'b10;
  transfer(op);
  expect_read(ECC_CORR_COUNT, 32'd3, "ECC_CORR_COUNT cleared with link reports");

  // Random reports of every source
  ecc_percent = 15;
  repeat (400) begin
    case ($urandom_range(
        4
    ))
      0: apb_write(ERRLOG0, $urandom(), 4'($urandom()), error);
      1: apb_read(ERRLOG1, data, error);
      2: apb_read(ECC_CORR_COUNT, data, error);
      3: apb_read(ECC_UNCORR_COUNT, data, error);
      default: apb_read(ERRLOG0, data, error);
    endcase
  end
  ecc_percent = 0;
endtask

// Steps until irq is high, at most limit cycles; the number of steps taken
task automatic wait_irq(int limit, output int waited);
  waited = 0;
  while (irq !== 1'b1 && waited < limit) begin
    step();
    waited++;
  end
endtask

task automatic test_drain();
  bit [31:0] data;
  bit error;
  int waited;
  int port;
  bit [31:0] all = 32'((1 << NK) - 1);
  event_percent = 0;
  gap_max = 0;
  if (!HAS_DRAIN) begin
    busy_percent = 0;
    expect_write_error(PLANE_EN, 32'h0, 4'hF, 1, "PLANE_EN in a build without drain");
    repeat (10) step();
    expect_read(PLANE_STATUS, all << NK, "PLANE_STATUS in a build without drain");
    return;
  end

  // With every plane idle, plane 0 reads drained in the fifth cycle after
  // the access that disables it
  apb_write(INT_ENABLE, 32'h20, 4'h1, error);
  apb_write(PLANE_EN, all & ~32'h1, 4'h1, error);
  wait_irq(20, waited);
  if (waited != 5)
    fail($sformatf("plane 0 drained %0d cycles after the write, expected 5", waited));
  expect_read(PLANE_STATUS, ((all & ~32'h1) << NK) | 32'h1, "PLANE_STATUS with plane 0 drained");

  // Each busy flag holds plane 1 off, and it reads drained from the second
  // cycle after the flag falls
  for (int source = 0; source < 4; source++) begin
    int hold = (source == 3) ? 2 : $urandom_range(3, 12);
    port = $urandom_range(NP - 1);
    apb_write(PLANE_EN, all, 4'h1, error);
    apb_write(INT_STATUS, 32'h20, 4'h1, error);
    case (source)
      0: hold_disp_busy[port][1] = 1;
      1: hold_ibuf_busy[port][1] = 1;
      2: hold_reasm_busy[port][1] = 1;
      default: hold_not_empty[1] = 1;
    endcase
    apb_write(PLANE_EN, all & ~32'h2, 4'h1, error);
    repeat (hold) step();
    if (irq !== 1'b0) fail($sformatf("plane 1 drained with busy source %0d held", source));
    hold_disp_busy[port][1]  = 0;
    hold_ibuf_busy[port][1]  = 0;
    hold_reasm_busy[port][1] = 0;
    hold_not_empty[1]        = 0;

    // A flag that falls early still leaves the four cycles with the enable low
    wait_irq(20, waited);
    if (waited != ((hold >= 3) ? 2 : 5 - hold)) begin
      fail($sformatf(
           "plane 1 drained %0d cycles after busy source %0d fell after %0d", waited, source, hold
           ));
    end
    expect_read(PLANE_STATUS, ((all & ~32'h2) << NK) | 32'h2, "PLANE_STATUS with plane 1 drained");
  end

  // Enabling a plane clears its drained bit in the same cycle
  apb_write(PLANE_EN, all, 4'h1, error);
  step();
  if (dut.drained !== '0) fail("drained bit still set as the plane is enabled");
  expect_read(PLANE_STATUS, all << NK, "PLANE_STATUS with every plane enabled");

  // A drained plane that turns busy again drops the bit and sets DRAINED
  // again once idle
  apb_write(PLANE_EN, all & ~32'h8, 4'h1, error);
  wait_irq(20, waited);
  apb_write(INT_STATUS, 32'h20, 4'h1, error);
  port = $urandom_range(NP - 1);
  hold_reasm_busy[port][3] = 1;
  step();
  step();
  expect_read(PLANE_STATUS, (all & ~32'h8) << NK, "PLANE_STATUS with plane 3 busy again");
  hold_reasm_busy[port][3] = 0;
  wait_irq(5, waited);
  if (waited != 2) fail($sformatf("plane 3 drained again %0d cycles after it went idle", waited));

  // Random busy flags and enables against the model
  apb_write(INT_ENABLE, 32'h3B, 4'h1, error);
  busy_percent = 30;
  gap_max = 2;
  repeat (600) begin
    case ($urandom_range(
        3
    ))
      0: apb_write(PLANE_EN, $urandom(), 4'($urandom()), error);
      1: apb_write(INT_STATUS, 32'h20, 4'h1, error);
      default: apb_read(PLANE_STATUS, data, error);
    endcase
  end
  busy_percent = 0;
endtask

task automatic test_flow_stats();
  apb_op write_op;
  apb_op status_op;
  bit [31:0] data;
  bit error;
  event_percent = 0;
  gap_max = 0;
  if (!HAS_FLOWSTATS) return;

  repeat (60) begin
    int input_index = $urandom_range((1 << PW) - 1);
    int output_index = $urandom_range((1 << PW) - 1);
    int c = $urandom_range(3);
    bit [31:0] expected_pkts;
    bit [47:0] expected_bytes;
    int start;
    if ($urandom_range(3) != 0) begin
      input_index  = input_index % NP;
      output_index = output_index % NP;
    end
    stat_percent = $urandom_range(1) ? 90 : 20;

    // The snapshot holds the counters the resequencers show for the new
    // select, which are those of the cycle after the write
    if ($urandom_range(1)) begin
      apb_write(FLOW_SEL, 32'({2'(c), PW'(output_index), PW'(input_index)}), 4'hF, error);
      step();
      expected_pkts  = (output_index < NP) ? stat_pkts_next[output_index] : 0;
      expected_bytes = (output_index < NP) ? stat_bytes_next[output_index] : 0;
      step();
      step();
      expect_read(FLOW_STATUS, 32'd0, "FLOW_STATUS after the fetch");
      expect_read(FLOW_PKTS, expected_pkts, "FLOW_PKTS");
      expect_read(FLOW_BYTES_LO, expected_bytes[31:0], "FLOW_BYTES_LO");
      expect_read(FLOW_BYTES_HI, {16'd0, expected_bytes[47:32]}, "FLOW_BYTES_HI");
      expect_read(FLOW_SEL, 32'({2'(c), PW'(output_index), PW'(input_index)}), "FLOW_SEL");
    end else begin
      // BUSY is seen right behind the write and falls within 8 cycles
      write_op = no_events();
      write_op.write = 1;
      write_op.address = FLOW_SEL;
      write_op.data = $urandom();
      write_op.strobe = 4'($urandom());
      status_op = no_events();
      status_op.address = FLOW_STATUS;
      apb_queue.push_back(write_op);
      transfer(status_op);
      if (status_op.read_data !== 32'd1) begin
        fail("FLOW_STATUS not busy right after a FLOW_SEL write");
      end
      start = cycle - 2;
      do begin
        apb_read(FLOW_STATUS, data, error);
      end while (data[0] && cycle - start < 20);
      if (cycle - start > 8) fail($sformatf("fetch busy for %0d cycles", cycle - start));
      apb_read(FLOW_PKTS, data, error);
      apb_read(FLOW_BYTES_LO, data, error);
      apb_read(FLOW_BYTES_HI, data, error);
    end
  end
  stat_percent = 30;
endtask

task automatic test_mcast_groups();
  bit [31:0] data;
  bit error;
  bit [31:0] all_ports = 32'((64'd1 << NP) - 1);
  event_percent = 0;
  if (!HAS_MCAST) return;

  // Bits past the last port are not kept
  expect_write_error(MCAST_GROUP + 12'h14, 32'hFFFF_FFFF, 4'hF, 0, "MCAST_GROUP[5] all ones");
  expect_read(MCAST_GROUP + 12'h14, all_ports, "MCAST_GROUP[5]");

  // Byte lanes
  apb_write(MCAST_GROUP + 12'h14, 32'h0000_0000, 4'h2, error);
  expect_read(MCAST_GROUP + 12'h14, all_ports & ~32'h0000_FF00, "MCAST_GROUP[5] lane 1 cleared");
  apb_write(MCAST_GROUP + 12'h14, 32'h0000_0000, 4'hC, error);
  expect_read(MCAST_GROUP + 12'h14, all_ports & 32'h0000_00FF, "MCAST_GROUP[5] upper lanes");

  // Every group, then random writes and reads
  for (int g = 0; g < NG; g++) begin
    apb_write(MCAST_GROUP + 12'(4 * g), $urandom(), 4'hF, error);
  end
  for (int g = 0; g < NG; g++) apb_read(MCAST_GROUP + 12'(4 * g), data, error);
  repeat (300) begin
    bit [11:0] address = MCAST_GROUP + 12'(4 * $urandom_range(NG - 1));
    if ($urandom_range(1)) apb_write(address, $urandom(), 4'($urandom()), error);
    else apb_read(address, data, error);
  end
endtask

task automatic test_random();
  bit [11:0] addresses[$];
  map_addresses(addresses);
  gap_max = 2;
  event_percent = 10;
  ecc_percent = 5;
  busy_percent = 20;
  repeat (3000) begin
    apb_op op = random_events(event_percent);
    int pick = $urandom_range(99);
    op.write  = $urandom_range(1);
    op.strobe = 4'($urandom());
    op.data   = $urandom();
    if (pick < 80) begin
      op.address = addresses[$urandom_range(addresses.size()-1)];
    end else begin
      op.address = 12'($urandom());
    end
    if (op.address[11:4] == 8'h05 && $urandom_range(1)) begin
      op.data = $urandom_range(LMAX - 2, EBUF_CELLS / 3);
    end else if (op.address[11:4] == 8'h09 && $urandom_range(1)) begin
      op.data = $urandom_range(LMAX - 2, EBUF_CELLS + 2);
    end
    if ($urandom_range(99) < 5) begin
      reset_left = $urandom_range(2, 4);
    end
    if ($urandom_range(1)) begin
      transfer(op);
    end else begin
      apb_queue.push_back(op);
    end
  end
  while (apb_queue.size() > 0) step();
endtask

