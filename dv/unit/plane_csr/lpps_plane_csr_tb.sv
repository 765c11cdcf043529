// Plane die register block testbench
`include "lpps_defs.vh"

module lpps_plane_csr_tb;

  localparam int NP = `LPPS_NUM_PORTS;
  localparam int PLANE_INDEX = 2;
  localparam int XP_CELLS = `LPPS_XP_CELLS_DIE;
  localparam int COUNTERS = 4 * NP + 6;
  localparam int WATCHDOG_CYCLES = 200000;

  // Register map, as the interface document gives it
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_BUILD = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h010;
  localparam bit [11:0] REG_LANE_UP = 12'h014;
  localparam bit [11:0] REG_LANE_DOWN = 12'h018;
  localparam bit [11:0] REG_INT_STATUS = 12'h020;
  localparam bit [11:0] REG_INT_ENABLE = 12'h024;
  localparam bit [11:0] REG_ECC_BASE = 12'h040;
  localparam bit [11:0] REG_LANE_BASE = 12'h100;
  localparam bit [31:0] ID_VALUE = 32'h4C505044;
  localparam bit [4:0] INT_ENABLE_RESET = 5'h19;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic [  11:0] paddr;
  logic [  31:0] pwdata;
  logic [   3:0] pstrb;
  logic [  31:0] prdata;
  logic          pready;
  logic          pslverr;
  logic [NP-1:0] lane_up;
  bit            lanes_held = 1'b0;
  logic [NP-1:0] tx_phy_up;
  logic [NP-1:0] lane_down;
  logic [NP-1:0] tx_limit;
  logic [NP-1:0] crc_err;
  logic [NP-1:0] nak_sent;
  logic [NP-1:0] replay;
  logic          plane_empty;
  logic          flushing;
  logic [NP-1:0] ecc_events        [6];
  logic          irq;

  always #5 clk = !clk;

  lpps_plane_csr #(
      .NUM_PORTS  (NP),
      .PLANE_INDEX(PLANE_INDEX),
      .XP_CELLS   (XP_CELLS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_presetn      (rst_n),
      .s_apb_psel         (psel),
      .s_apb_penable      (penable),
      .s_apb_pwrite       (pwrite),
      .s_apb_paddr        (paddr),
      .s_apb_pwdata       (pwdata),
      .s_apb_pstrb        (pstrb),
      .s_apb_pprot        (3'b000),
      .s_apb_prdata       (prdata),
      .s_apb_pready       (pready),
      .s_apb_pslverr      (pslverr),
      .s_lane_up          (lane_up),
      .s_tx_phy_up        (tx_phy_up),
      .s_lane_down        (lane_down),
      .s_tx_limit         (tx_limit),
      .s_crc_err          (crc_err),
      .s_nak_sent         (nak_sent),
      .s_replay           (replay),
      .s_plane_empty      (plane_empty),
      .s_flushing         (flushing),
      .s_xp_ecc_corr      (ecc_events[0]),
      .s_xp_ecc_uncorr    (ecc_events[1]),
      .s_xp_ecc_fatal     (ecc_events[2]),
      .s_replay_ecc_corr  (ecc_events[3]),
      .s_replay_ecc_uncorr(ecc_events[4]),
      .s_replay_ecc_fatal (ecc_events[5]),
      .irq                (irq)
  );

  // Reference model
  longint unsigned          counter            [COUNTERS];
  bit              [NP-1:0] down_status;
  bit              [NP-1:0] limit_status;
  bit              [   4:0] int_status;
  bit              [   4:0] int_enable;
  bit                       all_up_before;
  bit              [NP-1:0] lane_up_seen;
  bit              [NP-1:0] tx_up_seen;
  bit                       empty_seen;
  bit                       flushing_seen;
  bit                       irq_expected;
  int                       cycles_since_reset;

  int                       cycle;
  int                       errors;
  int                       reads_checked;
  int                       writes_checked;
  int                       event_percent = 20;
  string                    test_name;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic void model_reset();
    foreach (counter[index]) counter[index] = 0;
    down_status = '0;
    limit_status = '0;
    int_status = '0;
    int_enable = INT_ENABLE_RESET;
    all_up_before = 1'b0;
    lane_up_seen = '0;
    tx_up_seen = '0;
    empty_seen = 1'b0;
    flushing_seen = 1'b0;
    irq_expected = 1'b0;
  endfunction

  // Address decode: kind 0 constant, 1 status, 2 lane up, 3 lane down,
  // 4 interrupt status, 5 interrupt enable, 6 counter
  function automatic int decode(bit [11:0] address, output bit writable, output int index);
    writable = 1'b0;
    index = 0;
    if (address[1:0] != 0) return -1;
    if (address >= REG_LANE_BASE && address < REG_LANE_BASE + 12'h100) begin
      int lane = (address - REG_LANE_BASE) / 4 % 16;
      if (lane >= NP) return -1;
      writable = 1'b1;
      index = (address - REG_LANE_BASE) / 64 * NP + lane;
      return 6;
    end
    if (address >= REG_ECC_BASE && address < REG_ECC_BASE + 24) begin
      writable = 1'b1;
      index = 4 * NP + (address - REG_ECC_BASE) / 4;
      return 6;
    end
    case (address)
      REG_ID, REG_BUILD: return 0;
      REG_STATUS: return 1;
      REG_LANE_UP: return 2;
      REG_LANE_DOWN: begin
        writable = 1'b1;
        return 3;
      end
      REG_INT_STATUS: begin
        writable = 1'b1;
        return 4;
      end
      REG_INT_ENABLE: begin
        writable = 1'b1;
        return 5;
      end
      default: return -1;
    endcase
  endfunction

  function automatic bit [31:0] model_read(bit [11:0] address);
    bit writable;
    int index;
    case (decode(
        address, writable, index
    ))
      0:
      return (address == REG_ID) ? ID_VALUE : {8'd1, 4'd0, 8'(XP_CELLS), 4'(PLANE_INDEX), 8'(NP)};
      1: return {29'd0, &lane_up_seen, flushing_seen, empty_seen};
      2: return (32'(tx_up_seen) << 16) | 32'(lane_up_seen);
      3: return (32'(limit_status) << 16) | 32'(down_status);
      4: return 32'(int_status);
      5: return 32'(int_enable);
      6: return 32'(counter[index]);
      default: return 32'd0;
    endcase
  endfunction

  function automatic bit [31:0] byte_mask(bit [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic int ones(bit [NP-1:0] events);
    return $countones(events);
  endfunction

  // The model steps at every rising edge with the inputs of the cycle that
  // ends there, and checks a completing access against its state before
  // the edge. Status reads return the inputs of the cycle before.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      cycles_since_reset <= 0;
      if (pready !== 1'b0) fail("pready high in reset");
    end else begin
      automatic bit [31:0] expected;
      automatic bit writable;
      automatic int index;
      automatic int kind;
      automatic bit complete;
      automatic longint unsigned increment[COUNTERS];
      automatic bit [4:0] events;
      automatic bit [4:0] clear = '0;
      automatic bit [NP-1:0] down_clear = '0;
      automatic bit [NP-1:0] limit_clear = '0;
      automatic bit counter_clear[COUNTERS];

      cycles_since_reset <= cycles_since_reset + 1;
      if (pready !== (cycles_since_reset > 0)) begin
        fail($sformatf("pready %b in cycle %0d after reset", pready, cycles_since_reset));
      end
      if (irq !== irq_expected) fail($sformatf("irq %b, model %b", irq, irq_expected));
      irq_expected = |(int_status & int_enable);

      foreach (counter_clear[index_clear]) counter_clear[index_clear] = 1'b0;
      complete = psel && penable && pready;
      if (complete) begin
        kind = decode(paddr, writable, index);
        if (pslverr !== (kind < 0 || (pwrite && !writable))) begin
          fail($sformatf("pslverr %b for %s at %h", pslverr, pwrite ? "write" : "read", paddr));
        end
        if (!pwrite) begin
          expected = model_read(paddr);
          reads_checked++;
          if (prdata !== expected) begin
            fail($sformatf("read of %h gives %h, model %h", paddr, prdata, expected));
          end
        end else if (kind >= 0 && writable) begin
          automatic bit [31:0] data = pwdata & byte_mask(pstrb);
          writes_checked++;
          case (kind)
            3: begin
              down_clear  = data[NP-1:0];
              limit_clear = data[16+:NP];
            end
            4: clear = data[4:0];
            5: int_enable = (int_enable & ~byte_mask(pstrb)) | data[4:0];
            6: counter_clear[index] = 1'b1;
            default: ;
          endcase
        end
      end

      // Events of the cycle
      for (int lane = 0; lane < NP; lane++) begin
        increment[0*NP+lane] = crc_err[lane];
        increment[1*NP+lane] = nak_sent[lane];
        increment[2*NP+lane] = replay[lane];
        increment[3*NP+lane] = lane_down[lane];
      end
      for (int kind_index = 0; kind_index < 6; kind_index++) begin
        increment[4*NP+kind_index] = ones(ecc_events[kind_index]);
      end
      foreach (counter[index_count]) begin
        automatic longint unsigned base = counter_clear[index_count] ? 0 : counter[index_count];
        counter[index_count] = (base + increment[index_count] > 32'hFFFFFFFF) ? 32'hFFFFFFFF :
            base + increment[index_count];
      end
      events[0] = |lane_down;
      events[1] = &lane_up_seen && !all_up_before;
      events[2] = |{ecc_events[0], ecc_events[3]};
      events[3] = |{ecc_events[1], ecc_events[4]};
      events[4] = |{ecc_events[2], ecc_events[5]};
      int_status = (int_status & ~clear) | events;
      down_status = (down_status & ~down_clear) | lane_down;
      limit_status = (limit_status & ~limit_clear) | tx_limit;
      all_up_before = &lane_up_seen;
      lane_up_seen = lane_up;
      tx_up_seen = lane_up & tx_phy_up;
      empty_seen = plane_empty;
      flushing_seen = flushing;
    end
  end

  // Inputs for the next cycle, set at the falling edge
  function automatic logic [NP-1:0] random_events(int percent);
    logic [NP-1:0] value;
    foreach (value[lane]) value[lane] = ($urandom_range(99) < percent);
    return value;
  endfunction

  task automatic drive_events();
    crc_err   = random_events(event_percent);
    nak_sent  = random_events(event_percent);
    replay    = random_events(event_percent);
    lane_down = random_events(event_percent / 4);
    tx_limit  = random_events(event_percent / 4);
    foreach (ecc_events[kind]) ecc_events[kind] = random_events(event_percent / 2);
    if (!lanes_held) begin
      if ($urandom_range(99) < 10) lane_up = random_events(90);
      if ($urandom_range(99) < 5) lane_up = '1;
    end
    if ($urandom_range(99) < 10) tx_phy_up = random_events(90);
    plane_empty = $urandom_range(1);
    flushing = $urandom_range(1);
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    drive_events();
  endtask

  // One APB transfer: setup phase, then access until pready
  task automatic transfer(bit write, bit [11:0] address, bit [31:0] data, bit [3:0] strobe);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = write ? strobe : 4'b0000;
    step();
    penable = 1'b1;
    do begin
      step();
    end while (!pready);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  function automatic bit [11:0] random_address();
    case ($urandom_range(
        5
    ))
      0: return 12'($urandom_range(0, 15) * 4);
      1: return REG_ECC_BASE + 12'($urandom_range(0, 7) * 4);
      2, 3: return REG_LANE_BASE + 12'($urandom_range(0, 63) * 4);
      4: return 12'($urandom_range(0, 12'hFFF));
      default: return 12'($urandom_range(0, 1023) * 4);
    endcase
  endfunction

  task automatic random_accesses(int count);
    repeat (count) begin
      bit write = $urandom_range(2) == 0;
      transfer(write, random_address(), $urandom(), 4'($urandom_range(15)));
      repeat ($urandom_range(0, 2)) step();
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  // Every register after reset with no events
  task automatic test_reset_values();
    event_percent = 0;
    step();
    for (int address = 0; address < 12'h200; address += 4) begin
      transfer(1'b0, 12'(address), 0, 0);
    end
    event_percent = 20;
    random_accesses(300);
  endtask

  // Saturation of a counter needs 2^32 events, so we load one from the
  // testbench and watch it stop at all ones
  task automatic test_saturate();
    event_percent = 100;
    step();
    dut.g_counter[0].u_counter.count_reg = 32'hFFFFFFF0;
    counter[0] = 32'hFFFFFFF0;
    repeat (40) step();
    transfer(1'b0, REG_LANE_BASE, 0, 0);
    event_percent = 20;
    random_accesses(100);
  endtask

  // LANES_UP is set on the rise of all lanes up only. A clear must hold while
  // the lanes stay up, and a single cycle with every lane up must set it.
  task automatic test_lanes_up();
    event_percent = 0;
    lanes_held = 1'b1;
    transfer(1'b1, REG_INT_ENABLE, 32'h1F, 4'hF);
    repeat (30) begin
      lane_up = '1;
      if ($urandom_range(1) == 0) begin
        step();
        lane_up = '0;
        repeat (2) step();
        transfer(1'b0, REG_INT_STATUS, 0, 0);
        transfer(1'b1, REG_INT_STATUS, 32'h1F, 4'hF);
      end else begin
        repeat ($urandom_range(1, 4)) step();
        transfer(1'b1, REG_INT_STATUS, 32'h1F, 4'hF);
        repeat ($urandom_range(0, 3)) step();
        transfer(1'b0, REG_INT_STATUS, 0, 0);
        lane_up = random_events(50) & ~(NP'(1) << $urandom_range(NP - 1));
        repeat ($urandom_range(1, 3)) step();
      end
    end
    lanes_held = 1'b0;
    event_percent = 20;
    random_accesses(200);
  endtask

  // Resets in the middle of traffic and of transfers, and an access whose
  // setup phase is the first cycle after reset
  task automatic test_reset_traffic();
    random_accesses(100);
    repeat (6) begin
      fork
        random_accesses(50);
        begin
          repeat ($urandom_range(20, 200)) @(negedge clk);
          rst_n = 1'b0;
          repeat ($urandom_range(2, 4)) @(negedge clk);
          rst_n = 1'b1;
        end
      join
      apply_reset(2);
      transfer(1'b0, REG_INT_ENABLE, 0, 0);
      apply_reset(3);
      transfer(1'b1, REG_LANE_BASE + 12'h40, 0, 4'hF);
      random_accesses(20);
    end
  endtask

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    lane_up = '0;
    tx_phy_up = '0;
    drive_events();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    $display("lpps_plane_csr_tb: test %s, %0d lanes", test_name, NP);
    apply_reset(3);
    case (test_name)
      "reset_values": test_reset_values();
      "random": random_accesses(3000);
      "saturate": test_saturate();
      "reset_traffic": test_reset_traffic();
      "lanes_up": test_lanes_up();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (4) step();
    $display("%0d reads and %0d writes checked in %0d cycles", reads_checked, writes_checked,
             cycle);
    if (errors == 0 && reads_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
