// CSR testbench
`include "lpps_defs.vh"

module lpps_csr_tb;

  import lpps_csr_tb_pkg::*;

  localparam int NP = `LPPS_NUM_PORTS;
  localparam int NK = `LPPS_NUM_PLANES;
  localparam int NC = `LPPS_NUM_CLASSES;
  localparam int LMAX = `LPPS_LMAX;
  localparam int EBUF_CELLS = `LPPS_EBUF_CELLS;
  localparam int IBUF_CELLS = `LPPS_IBUF_CELLS;
  localparam int WATCHDOG_CYCLES = 200000;
`ifdef LPPS_NO_MCAST
  localparam bit HAS_MCAST = 0;
`else
  localparam bit HAS_MCAST = 1;
`endif
`ifdef LPPS_NO_DRAIN
  localparam bit HAS_DRAIN = 0;
`else
  localparam bit HAS_DRAIN = 1;
`endif
`ifdef LPPS_NO_FLOWSTATS
  localparam bit HAS_FLOWSTATS = 0;
`else
  localparam bit HAS_FLOWSTATS = 1;
`endif

  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic                               s_apb_psel;
  logic                               s_apb_penable;
  logic                               s_apb_pwrite;
  logic [                       11:0] s_apb_paddr;
  logic [                       31:0] s_apb_pwdata;
  logic [                        3:0] s_apb_pstrb;
  logic [                        2:0] s_apb_pprot;
  logic [                       31:0] s_apb_prdata;
  logic                               s_apb_pready;
  logic                               s_apb_pslverr;
  logic [                     NK-1:0] cfg_plane_enable;
  logic [        NC*`LPPS_CNT_W-1:0]  cfg_pool_size;
  logic [     NC*`LPPS_WEIGHT_W-1:0]  cfg_isch_weight;
  logic [     NC*`LPPS_WEIGHT_W-1:0]  cfg_reseq_weight;
  logic [                     NC-1:0] cfg_lossless;
  logic [      NC*`LPPS_ALPHA_W-1:0]  cfg_alpha;
  logic [        NC*`LPPS_CNT_W-1:0]  cfg_headroom;
  logic [                     NK-1:0] s_plane_empty;
  logic [                     NP-1:0] s_drop_valid;
  logic [      NP*`LPPS_CLASS_W-1:0]  s_drop_class;
  logic [                     NP-1:0] s_malformed_valid;
  logic [                     NP-1:0] s_lenerr_valid;
  logic                               irq;

  always #5 clk = !clk;

  lpps_csr #(
      .NUM_PORTS  (NP),
      .NUM_PLANES (NK),
      .NUM_CLASSES(NC),
      .EBUF_CELLS (EBUF_CELLS),
      .LMAX       (LMAX)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .cfg_plane_enable (cfg_plane_enable),
      .cfg_pool_size    (cfg_pool_size),
      .cfg_isch_weight  (cfg_isch_weight),
      .cfg_reseq_weight (cfg_reseq_weight),
      .cfg_lossless     (cfg_lossless),
      .cfg_alpha        (cfg_alpha),
      .cfg_headroom     (cfg_headroom),
      .s_plane_empty    (s_plane_empty),
      .s_drop_valid     (s_drop_valid),
      .s_drop_class     (s_drop_class),
      .s_malformed_valid(s_malformed_valid),
      .s_lenerr_valid   (s_lenerr_valid),
      .irq              (irq)
  );

  // APB transfers and the events that go with their access phase
  class apb_op;
    bit write;
    bit [11:0] address;
    bit [31:0] data;
    bit [3:0] strobe;
    bit [31:0] read_data;
    bit error;
    bit done;
    bit [NP-1:0] drop_valid;
    bit [1:0] drop_class[NP];
    bit [NP-1:0] malformed;
    bit [NP-1:0] lenerr;
  endclass

  typedef enum {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS
  } apb_phase_e;

  string      test_name;
  int         cycle;
  int         errors;
  csr_model   model;
  apb_op      apb_queue[$];
  apb_op      apb_current;
  apb_phase_e apb_phase;
  int         gap_max;
  int         gap_left;
  int         reset_left;
  int         event_percent;
  apb_op      event_next;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic apb_op no_events();
    apb_op op = new();
    op.drop_valid = '0;
    op.malformed = '0;
    op.lenerr = '0;
    foreach (op.drop_class[port]) op.drop_class[port] = 0;
    return op;
  endfunction

  function automatic apb_op random_events(int percent);
    apb_op op = no_events();
    for (int port = 0; port < NP; port++) begin
      op.drop_valid[port] = $urandom_range(99) < percent;
      op.drop_class[port] = 2'($urandom_range(3));
      op.malformed[port] = $urandom_range(99) < percent / 2;
      op.lenerr[port] = $urandom_range(99) < percent / 2;
    end
    return op;
  endfunction

  function automatic void drive_events(apb_op op);
    s_drop_valid = op.drop_valid;
    s_malformed_valid = op.malformed;
    s_lenerr_valid = op.lenerr;
    for (int port = 0; port < NP; port++) begin
      s_drop_class[port*`LPPS_CLASS_W+:`LPPS_CLASS_W] = op.drop_class[port];
    end
  endfunction

  // Configuration outputs against the model
  task automatic check_config();
    bit [NK-1:0] enable_expected = HAS_DRAIN ? model.plane_enable[NK-1:0] : '1;
    if (cfg_plane_enable !== enable_expected) begin
      fail($sformatf("cfg_plane_enable %b, expected %b", cfg_plane_enable, enable_expected));
    end
    for (int c = 0; c < NC; c++) begin
      if (cfg_lossless[c] !== model.lossless[c] ||
          cfg_alpha[c*`LPPS_ALPHA_W+:`LPPS_ALPHA_W] !== model.alpha[c] ||
          cfg_headroom[c*`LPPS_CNT_W+:`LPPS_CNT_W] !== model.headroom[c] ||
          cfg_isch_weight[c*`LPPS_WEIGHT_W+:`LPPS_WEIGHT_W] !== model.isch_weight[c] ||
          cfg_reseq_weight[c*`LPPS_WEIGHT_W+:`LPPS_WEIGHT_W] !== model.reseq_weight[c] ||
          cfg_pool_size[c*`LPPS_CNT_W+:`LPPS_CNT_W] !== model.pool_size[c]) begin
        fail($sformatf("class %0d configuration outputs differ from the model", c));
      end
    end
    if (irq !== model.irq()) begin
      fail($sformatf("irq %b, status %h enable %h", irq, model.int_status, model.int_enable));
    end
  endtask

  // One clock: drive the cycle, check the response against the model, and
  // move the model past the clock edge that ends the cycle
  task automatic step();
    apb_op events_now;
    bit [1:0] drop_class[] = new[NP];

    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end

    // Inputs of this cycle
    rst_n = (reset_left == 0);
    if (reset_left > 0) reset_left--;
    if (apb_phase == PHASE_SETUP) begin
      apb_phase = PHASE_ACCESS;
    end else begin
      apb_phase   = PHASE_IDLE;
      apb_current = null;
      if (gap_left > 0) begin
        gap_left--;
      end else if (apb_queue.size() > 0) begin
        apb_current = apb_queue.pop_front();
        apb_phase = PHASE_SETUP;
        gap_left = $urandom_range(gap_max);
      end
    end
    s_apb_psel    = (apb_phase != PHASE_IDLE);
    s_apb_penable = (apb_phase == PHASE_ACCESS);
    s_apb_pprot   = 3'($urandom());
    if (apb_current != null) begin
      s_apb_pwrite = apb_current.write;
      s_apb_paddr  = apb_current.address;
      s_apb_pwdata = apb_current.write ? apb_current.data : 32'($urandom());
      s_apb_pstrb  = apb_current.write ? apb_current.strobe : 4'd0;
    end else begin
      s_apb_pwrite = 1'($urandom());
      s_apb_paddr  = 12'($urandom());
      s_apb_pwdata = 32'($urandom());
      s_apb_pstrb  = 4'($urandom());
    end
    if (apb_phase == PHASE_ACCESS) begin
      events_now = apb_current;
    end else if (event_next != null) begin
      events_now = event_next;
    end else begin
      events_now = random_events(event_percent);
    end
    event_next = null;
    drive_events(events_now);
    s_plane_empty = NK'($urandom());
    #1;

    // Response of this cycle
    if (s_apb_pready !== 1'b1) fail("pready low");
    if (!rst_n) begin
      if (s_apb_prdata !== '0 || s_apb_pslverr !== 1'b0) fail("response during reset");
      if (apb_phase == PHASE_ACCESS) begin
        apb_current.read_data = s_apb_prdata;
        apb_current.error = s_apb_pslverr;
        apb_current.done = 1;
      end
      model.reset();
      return;
    end
    check_config();
    if (apb_phase == PHASE_ACCESS) begin
      bit [31:0] expected_data = '0;
      bit expected_error;
      if (apb_current.write) begin
        expected_error = model.write(apb_current.address, apb_current.data, apb_current.strobe);
      end else begin
        expected_error = model.read(apb_current.address, expected_data);
      end
      if (s_apb_pslverr !== expected_error || s_apb_prdata !== expected_data) begin
        fail($sformatf("%s %h: prdata %h pslverr %b, expected %h %b",
                       apb_current.write ? "write" : "read", apb_current.address, s_apb_prdata,
                       s_apb_pslverr, expected_data, expected_error));
      end
      apb_current.read_data = s_apb_prdata;
      apb_current.error = s_apb_pslverr;
      apb_current.done = 1;
    end else if (s_apb_prdata !== '0 || s_apb_pslverr !== 1'b0) begin
      fail("response outside an access phase");
    end
    for (int port = 0; port < NP; port++) begin
      drop_class[port] = s_drop_class[port*`LPPS_CLASS_W+:`LPPS_CLASS_W];
    end
    model.events(32'(s_drop_valid), drop_class, 32'(s_malformed_valid), 32'(s_lenerr_valid));
  endtask

  // Transfers that wait for their access phase
  task automatic transfer(apb_op op);
    op.done = 0;
    apb_queue.push_back(op);
    while (!op.done) step();
  endtask

  task automatic apb_read(bit [11:0] address, output bit [31:0] data, output bit error);
    apb_op op = random_events(event_percent);
    op.write = 0;
    op.address = address;
    transfer(op);
    data = op.read_data;
    error = op.error;
  endtask

  task automatic apb_write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                           output bit error);
    apb_op op = random_events(event_percent);
    op.write = 1;
    op.address = address;
    op.data = data;
    op.strobe = strobe;
    transfer(op);
    error = op.error;
  endtask

  task automatic expect_read(bit [11:0] address, bit [31:0] expected, string what);
    bit [31:0] data;
    bit error;
    apb_read(address, data, error);
    if (error || data !== expected) begin
      fail($sformatf("%s at %h reads %h (error %b), expected %h", what, address, data, error,
                     expected));
    end
  endtask

  task automatic expect_write_error(bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                                    bit expected, string what);
    bit error;
    bit [31:0] current;
    bit [31:0] previous = model.value(address);
    apb_write(address, data, strobe, error);
    if (error !== expected) begin
      fail($sformatf("%s: write %h to %h strobe %b gave pslverr %b", what, data, address,
                     strobe, error));
    end
    if (expected && model.read(address, current) == 0) begin
      expect_read(address, previous, {what, ", value after a refused write"});
    end
  endtask

  // Every address of the map in this build
  function automatic void map_addresses(ref bit [11:0] addresses[$]);
    addresses = '{ID, BUILD, LIMITS, PLANE_EN, PLANE_STATUS, INT_STATUS, INT_ENABLE};
    for (int c = 0; c < 4; c++) begin
      addresses.push_back(CLASS_CFG + 12'(4 * c));
      addresses.push_back(ISCH_WEIGHT + 12'(4 * c));
      addresses.push_back(RESEQ_WEIGHT + 12'(4 * c));
      addresses.push_back(POOL_SIZE + 12'(4 * c));
    end
    for (int port = 0; port < NP; port++) begin
      for (int c = 0; c < 4; c++) addresses.push_back(DROP_COUNT + 12'(4 * (4 * port + c)));
      addresses.push_back(MALFORMED_COUNT + 12'(4 * port));
      addresses.push_back(LENERR_COUNT + 12'(4 * port));
    end
  endfunction

  // Tests

  task automatic test_reset_values();
    bit [31:0] build = {
      8'd1, 5'd0, HAS_FLOWSTATS, HAS_DRAIN, HAS_MCAST, 4'(NC), 4'(NK), 8'(NP)
    };
    bit [31:0] limits = {8'(LMAX), 12'(EBUF_CELLS / 8), 12'(IBUF_CELLS / 8)};
    event_percent = 0;
    expect_read(ID, 32'h4C50_5053, "ID");
    expect_read(BUILD, build, "BUILD");
    expect_read(LIMITS, limits, "LIMITS");
    expect_read(PLANE_EN, 32'h0000_000F, "PLANE_EN");
    expect_read(PLANE_STATUS, 32'h0000_00F0, "PLANE_STATUS");
    for (int c = 0; c < 4; c++) begin
      expect_read(CLASS_CFG + 12'(4 * c), {4'd0, 12'(2 * LMAX), 16'h0008}, "CLASS_CFG");
      expect_read(ISCH_WEIGHT + 12'(4 * c), 32'(LMAX), "ISCH_WEIGHT");
      expect_read(RESEQ_WEIGHT + 12'(4 * c), 32'(LMAX), "RESEQ_WEIGHT");
      expect_read(POOL_SIZE + 12'(4 * c), 32'(EBUF_CELLS / 4), "POOL_SIZE");
    end
    expect_read(INT_STATUS, 32'd0, "INT_STATUS");
    expect_read(INT_ENABLE, 32'h0000_003B, "INT_ENABLE");
    for (int port = 0; port < NP; port++) begin
      for (int c = 0; c < 4; c++) begin
        expect_read(DROP_COUNT + 12'(4 * (4 * port + c)), 32'd0, "DROP_COUNT");
      end
      expect_read(MALFORMED_COUNT + 12'(4 * port), 32'd0, "MALFORMED_COUNT");
      expect_read(LENERR_COUNT + 12'(4 * port), 32'd0, "LENERR_COUNT");
    end
    if (irq !== 1'b0) fail("irq after reset");
  endtask

  task automatic test_read_write();
    bit [11:0] writable[$] = '{INT_ENABLE};
    bit error;
    event_percent = 0;
    if (HAS_DRAIN) writable.push_back(PLANE_EN);
    for (int c = 0; c < 4; c++) begin
      writable.push_back(CLASS_CFG + 12'(4 * c));
      writable.push_back(ISCH_WEIGHT + 12'(4 * c));
      writable.push_back(RESEQ_WEIGHT + 12'(4 * c));
      writable.push_back(POOL_SIZE + 12'(4 * c));
    end
    repeat (400) begin
      bit [11:0] address = writable[$urandom_range(writable.size() - 1)];
      bit [31:0] data = $urandom();
      bit [31:0] read_back;
      if (address[11:4] == 8'h05) begin
        data = $urandom_range(LMAX, EBUF_CELLS / 4);
      end
      apb_write(address, data, 4'($urandom_range(1, 15)), error);
      apb_read(address, read_back, error);
    end
    // Walking ones through every writable bit, full strobes
    foreach (writable[index]) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        bit [31:0] data = 32'd1 << bit_index;
        bit [31:0] read_back;
        if (writable[index][11:4] == 8'h05) continue;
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
    expect_read(INT_ENABLE, 32'h0000_003F, "INT_ENABLE all ones");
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
      if (addresses[index] >= DROP_COUNT) begin
        apb_write(addresses[index], $urandom(), 4'($urandom()), error);
        if (error) fail($sformatf("clearing write to %h refused", addresses[index]));
        expect_read(addresses[index], 32'd0, "counter after a clearing write");
      end
    end
  endtask

  task automatic test_errors();
    bit [11:0] outside[$] = '{
        12'h00C, 12'h018, 12'h01C, 12'h068, 12'h06C, 12'h070, 12'h074, 12'h080, 12'h084,
        12'h0FC, 12'h280, 12'h2FC, 12'h300, 12'h304, 12'h308, 12'h30C, 12'h310, 12'h400,
        12'h4FC, 12'hFFC, 12'h001, 12'h002, 12'h003, 12'h065, 12'h106, 12'h023
    };
    bit [31:0] data;
    bit error;
    event_percent = 0;
    if (NP < 16) begin
      outside.push_back(DROP_COUNT + 12'(16 * NP));
      outside.push_back(MALFORMED_COUNT + 12'(4 * NP));
      outside.push_back(LENERR_COUNT + 12'(4 * NP));
      outside.push_back(12'h1FC);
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

    // Zero weights, whole or through the strobes
    for (int c = 0; c < 4; c++) begin
      expect_write_error(ISCH_WEIGHT + 12'(4 * c), 32'h0, 4'hF, 1, "ISCH_WEIGHT 0");
      expect_write_error(RESEQ_WEIGHT + 12'(4 * c), 32'hFFFF_0000, 4'hF, 1, "RESEQ_WEIGHT 0");
    end
    expect_write_error(ISCH_WEIGHT, 32'h0000_0100, 4'hF, 0, "ISCH_WEIGHT 256");
    expect_write_error(ISCH_WEIGHT, 32'h0000_0000, 4'h2, 1, "ISCH_WEIGHT high byte to 0");
    expect_write_error(ISCH_WEIGHT, 32'h0000_0000, 4'h1, 0, "ISCH_WEIGHT low byte to 0");
    expect_write_error(ISCH_WEIGHT, 32'h0000_0000, 4'hC, 0, "ISCH_WEIGHT reserved lanes");

    // Pool sizes: below LMAX, and a sum above EBUF_CELLS
    expect_write_error(POOL_SIZE, 32'(LMAX - 1), 4'hF, 1, "POOL_SIZE below LMAX");
    expect_write_error(POOL_SIZE, 32'(LMAX), 4'hF, 0, "POOL_SIZE at LMAX");
    expect_write_error(POOL_SIZE + 12'h4, 32'(EBUF_CELLS / 4 + (EBUF_CELLS / 4 - LMAX) + 1),
                       4'hF, 1, "POOL_SIZE sum one above EBUF_CELLS");
    expect_write_error(POOL_SIZE + 12'h4, 32'(EBUF_CELLS / 4 + (EBUF_CELLS / 4 - LMAX)), 4'hF,
                       0, "POOL_SIZE sum at EBUF_CELLS");
    expect_write_error(POOL_SIZE, 32'(LMAX + 1), 4'hF, 1, "POOL_SIZE growing past the sum");
    expect_write_error(POOL_SIZE + 12'h4, 32'(LMAX), 4'hF, 0, "POOL_SIZE shrinking");
    expect_write_error(POOL_SIZE, 32'h0000_F000 | 32'(EBUF_CELLS / 4), 4'hF, 0,
                       "POOL_SIZE reserved bits ignored");
    expect_write_error(POOL_SIZE + 12'h8, 32'h0, 4'h0, 0, "POOL_SIZE with no lanes");
    expect_write_error(POOL_SIZE + 12'h8, 32'h0, 4'h3, 1, "POOL_SIZE low lanes to 0");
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
    dut.g_port[0].g_drop[1].count_reg = 32'hFFFF_FFFE;
    dut.g_port[NP-1].malformed_reg = 32'hFFFF_FFFE;
    dut.g_port[NP-1].lenerr_reg = 32'hFFFF_FFFF;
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
    expect_read(MALFORMED_COUNT + 12'(4 * (NP - 1)), 32'hFFFF_FFFF, "MALFORMED_COUNT saturated");
    op = no_events();
    op.write = 1;
    op.address = LENERR_COUNT + 12'(4 * (NP - 1));
    op.lenerr[NP-1] = 1;
    transfer(op);
    expect_read(op.address, 32'd1, "saturated LENERR_COUNT cleared with an event");
  endtask

  // Accesses across a reset: ignored inside it, answered from the first cycle after
  task automatic test_first_cycle();
    apb_op op;
    bit error;
    event_percent = 0;
    gap_max = 0;
    apb_write(INT_ENABLE, 32'h0, 4'hF, error);
    apb_write(ISCH_WEIGHT, 32'h77, 4'hF, error);

    // Accesses inside reset are answered with zero and have no effect
    reset_left = 6;
    step();
    op = no_events();
    op.write = 1;
    op.address = ISCH_WEIGHT;
    op.data = 32'h55;
    op.strobe = 4'hF;
    transfer(op);
    if (op.error !== 1'b0) fail("pslverr during reset");
    op = no_events();
    op.address = ID;
    transfer(op);
    if (op.read_data !== '0) fail("read data during reset");
    while (reset_left > 0) step();
    step();
    expect_read(ISCH_WEIGHT, 32'(LMAX), "ISCH_WEIGHT after a write inside reset");

    // Setup in the last reset cycle, access in the first cycle after it
    reset_left = 3;
    step();
    step();
    op = no_events();
    op.address = INT_ENABLE;
    apb_queue.push_back(op);
    step();
    if (rst_n !== 1'b0 || !s_apb_psel || s_apb_penable) fail("setup phase not in reset");
    step();
    if (rst_n !== 1'b1 || !s_apb_penable) fail("access phase not after reset");
    step();
    if (!op.done || op.read_data !== 32'h3B || op.error) begin
      fail($sformatf("first access after reset read %h error %b", op.read_data, op.error));
    end

    // Setup in the first cycle after reset, then back-to-back accesses
    reset_left = 2;
    step();
    step();
    op = no_events();
    op.address = ID;
    apb_queue.push_back(op);
    step();
    if (rst_n !== 1'b1 || !s_apb_psel || s_apb_penable) fail("setup phase not after reset");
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

  task automatic test_random();
    bit [11:0] addresses[$];
    map_addresses(addresses);
    gap_max = 2;
    event_percent = 10;
    repeat (3000) begin
      apb_op op = random_events(event_percent);
      int pick = $urandom_range(99);
      op.write = $urandom_range(1);
      op.strobe = 4'($urandom());
      op.data = $urandom();
      if (pick < 80) begin
        op.address = addresses[$urandom_range(addresses.size() - 1)];
      end else begin
        op.address = 12'($urandom());
      end
      if (op.address[11:4] == 8'h05 && $urandom_range(1)) begin
        op.data = $urandom_range(LMAX - 2, EBUF_CELLS / 3);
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

  initial begin
    model = new(NP, LMAX, IBUF_CELLS, EBUF_CELLS, HAS_MCAST, HAS_DRAIN, HAS_FLOWSTATS);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    $display("lpps_csr_tb: test %s, %0d ports", test_name, NP);
    apb_phase = PHASE_IDLE;
    gap_max = 1;
    event_percent = 0;
    s_apb_psel = 0;
    s_apb_penable = 0;
    drive_events(no_events());
    reset_left = 3;
    repeat (5) step();

    case (test_name)
      "reset_values": test_reset_values();
      "read_write": test_read_write();
      "w1c": test_w1c();
      "rc": test_rc();
      "errors": test_errors();
      "same_cycle": test_same_cycle();
      "first_cycle": test_first_cycle();
      "random": test_random();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (4) step();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
