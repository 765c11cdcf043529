// Environment: ties sources, sinks, host, model and scoreboard to the core's ports

localparam int ADDR_ID = 'h000;
localparam int ADDR_BUILD = 'h004;
localparam int ADDR_LIMITS = 'h008;
localparam int ADDR_PLANE_EN = 'h010;
localparam int ADDR_PLANE_STATUS = 'h014;
localparam int ADDR_CLASS_CFG = 'h020;
localparam int ADDR_ISCH_WEIGHT = 'h030;
localparam int ADDR_RESEQ_WEIGHT = 'h040;
localparam int ADDR_POOL_MIN = 'h050;
localparam int ADDR_INT_STATUS = 'h060;
localparam int ADDR_INT_ENABLE = 'h064;
localparam int ADDR_ECC_CORR = 'h070;
localparam int ADDR_ECC_UNCORR = 'h074;
localparam int ADDR_ERRLOG0 = 'h080;
localparam int ADDR_ERRLOG1 = 'h084;
localparam int ADDR_POOL_CAP = 'h090;
localparam int ADDR_MALFORMED_COUNT = 'h200;

// Counters by input, moved in the 32-port family to make room for 32 inputs
`ifdef LPPS_32
localparam int ADDR_DROP_COUNT = 'h600;
localparam int ADDR_LENERR_COUNT = 'h280;
`else
localparam int ADDR_DROP_COUNT = 'h100;
localparam int ADDR_LENERR_COUNT = 'h240;
`endif
localparam int ADDR_FLOW_SEL = 'h300;
localparam int ADDR_FLOW_STATUS = 'h304;
localparam int ADDR_FLOW_PKTS = 'h308;
localparam int ADDR_FLOW_BYTES_LO = 'h30C;
localparam int ADDR_FLOW_BYTES_HI = 'h310;
localparam int ADDR_MCAST_GROUP = 'h400;

// Link registers of the port die, one word per plane
localparam int ADDR_LANE_UP = 'h500;
localparam int ADDR_LANE_DOWN = 'h510;
localparam int ADDR_CRC_ERR_COUNT = 'h520;
localparam int ADDR_NAK_COUNT = 'h530;
localparam int ADDR_REPLAY_COUNT = 'h540;
localparam int ADDR_DOWN_COUNT = 'h550;

localparam int INT_LENERR = 0;
localparam int INT_MALFORMED = 1;

class lpps_apb_request;
  bit write;
  int addr;
  logic [31:0] data;
  logic [3:0] strb;
  bit done;
  logic [31:0] rdata;
  bit slverr;
  longint t_done;
  int wait_states;
endclass

typedef enum {
  APB_IDLE,
  APB_SETUP,
  APB_ACCESS
} apb_phase_e;

typedef struct {
  longint from;
  int addr;
  logic [31:0] value;
} pending_write_t;

class lpps_env;
  longint cycle;
  bit started;
  int error_count;

  lpps_config settings;
  lpps_stats stats;
  lpps_scoreboard board;
  lpps_source source[NUM_PORTS];
  lpps_sink sink[NUM_PORTS];
  lpps_input_model model[NUM_PORTS];

  // Sampled from the core
  bit rst_now;
  logic [NUM_PORTS-1:0] s_tready;
  logic [NUM_PORTS*NUM_CLASSES-1:0] s_pause;
  logic [NUM_PORTS-1:0] m_tvalid;
  logic [NUM_PORTS*CELL_W-1:0] m_tdata;
  logic [NUM_PORTS*KEEP_W-1:0] m_tkeep;
  logic [NUM_PORTS-1:0] m_tlast;
  logic [NUM_PORTS*TUSER_OUT_W-1:0] m_tuser;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [NUM_PORTS-1:0] disp_req_valid;
  logic [NUM_PORTS-1:0] disp_req_ready;
  logic [NUM_PORTS-1:0] disp_res_valid;
  logic [NUM_PORTS*`LPPS_PLANE_W-1:0] disp_res_plane;
  logic [NUM_PORTS*`LPPS_PORT_W-1:0] disp_res_dest;
  logic [NUM_PORTS*`LPPS_CLASS_W-1:0] disp_res_class;
  logic [NUM_PORTS*`LPPS_SEQ_W-1:0] disp_res_seq;
  logic [NUM_PLANES*NUM_PORTS-1:0] pin_valid;
  logic [NUM_PLANES*NUM_PORTS-1:0] pin_sop;
  logic [NUM_PLANES*NUM_PORTS*HDR_W-1:0] pin_hdr;

  // Effective plane enable of the port die, which takes the place of PLANE_EN there
  logic [NUM_PLANES-1:0] plane_enable;
  logic [NUM_PLANES-1:0] plane_enable_before;

  // Driven in the next cycle
  bit rst_next;
  int reset_left;
  logic [NUM_PORTS-1:0] m_tready_next;
  logic [NUM_PORTS*NUM_CLASSES-1:0] m_xoff_next;
  logic [NUM_PORTS*NUM_CLASSES-1:0] m_xoff_now;
  logic [NUM_PORTS*NUM_CLASSES-1:0] m_xoff_before;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;

  // Reset bookkeeping
  bit rst_before;
  int reset_cycles;
  bit hold_apb_in_reset;
  longint t_release = -1;
  logic [NUM_PORTS-1:0] tready_seen;
  logic [NUM_PORTS-1:0] valid_at_release;

  // Register host and mirror
  lpps_apb_request apb_queue[$];
  lpps_apb_request apb_active;
  apb_phase_e apb_phase;
  logic [31:0] mirror[int];
  pending_write_t pending[$];
  logic [5:0] int_status;

  // Per-input dispatch cycles waiting for their result
  longint dispatch_cycle[NUM_PORTS][$];

  bit trace;
  longint voq_profile;
  longint voq_profile_sum;
  int shown_errors = 30;
  longint voq_cells;
  longint last_progress;
  int stall_limit = 20000;
  longint tready_low_run[NUM_PORTS];
  longint tready_low_max[NUM_PORTS];
  longint ingress_cells[NUM_PORTS];

  function new();
    stats = new();
    board = new(stats);
    for (int k = 0; k < NUM_PORTS; k++) begin
      source[k] = new(k);
      source[k].stats = stats;
      sink[k] = new(k);
    end
    restart();
    rst_next = 0;
  endfunction

  // Checks muted between an uncorrectable table error and the reset that must follow it
  bit muted;
  int muted_count;

  function void fail(string text);
    if (muted) begin
      muted_count++;
      return;
    end
    report(text);
  endfunction

  function void report(string text);
    error_count++;
    if (error_count <= shown_errors) $error("cycle %0d: %s", cycle, text);
    else if (error_count == shown_errors + 1)
      $display("cycle %0d: further errors are counted only", cycle);

    // A core that fails every cycle would fill the disk with assertion messages
    if (error_count >= 1000) begin
      $display("TEST FAILED: stopped after %0d errors", error_count);
      $fatal(1, "too many errors");
    end
  endfunction

  // Known outputs from the first edge after reset
  // This check stays on while the traffic checks are muted after a fatal table error,
  // because an unknown handshake output is never allowed, not even then.
  bit released;

  function void check_known();
    if (rst_now) released = 1;
    if (!released) return;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if ($isunknown(s_tready[i])) report($sformatf("s_axis_tready[%0d] is %b", i, s_tready[i]));
      if ($isunknown(s_pause[i*NUM_CLASSES+:NUM_CLASSES]))
        report($sformatf("s_pause of input %0d is %b", i, s_pause[i*NUM_CLASSES+:NUM_CLASSES]));
      if ($isunknown(m_tvalid[i])) report($sformatf("m_axis_tvalid[%0d] is %b", i, m_tvalid[i]));
      if (m_tvalid[i] === 1'b1) begin
        if ($isunknown(m_tkeep[i*KEEP_W+:KEEP_W]))
          report($sformatf("m_axis_tkeep of output %0d is %h", i, m_tkeep[i*KEEP_W+:KEEP_W]));
        if ($isunknown(m_tlast[i])) report($sformatf("m_axis_tlast[%0d] is %b", i, m_tlast[i]));
        if ($isunknown(m_tuser[i*TUSER_OUT_W+:TUSER_OUT_W]))
          report($sformatf(
                 "m_axis_tuser of output %0d is %b", i, m_tuser[i*TUSER_OUT_W+:TUSER_OUT_W]));
      end
    end
    if ($isunknown(pready)) report($sformatf("s_apb_pready is %b", pready));
    if ($isunknown(pslverr)) report($sformatf("s_apb_pslverr is %b", pslverr));
    if ($isunknown(irq)) report($sformatf("irq is %b", irq));
  endfunction

  // State that reset clears
  function void restart();
    settings = new();
    foreach (model[k]) model[k] = new(k, settings);
    board.clear();
    foreach (dispatch_cycle[k]) dispatch_cycle[k].delete();
    pending.delete();
    reset_mirror();
    int_status = 0;
    voq_cells  = 0;
    foreach (source[k]) source[k].abandon();

    // The port die starts with every plane out of use until its lanes are up
    if (DIE_BUILD) begin
      settings.plane_era[0].mask = 0;
      plane_enable_before = '0;
    end
  endfunction

  function void reset_mirror();
    mirror.delete();
    mirror[ADDR_PLANE_EN] = PLANES_ALL;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      mirror[ADDR_CLASS_CFG+4*c] = {4'h0, 12'(2 * LMAX), 12'h0, 3'd4, 1'b0};
      mirror[ADDR_ISCH_WEIGHT+4*c] = LMAX;
      mirror[ADDR_RESEQ_WEIGHT+4*c] = LMAX;
      mirror[ADDR_POOL_MIN+4*c] = LMAX;
      mirror[ADDR_POOL_CAP+4*c] = EBUF_CELLS - 3 * LMAX;
    end
    mirror[ADDR_INT_ENABLE] = DIE_BUILD ? 'h7B : 'h3B;
    mirror[ADDR_FLOW_SEL]   = 0;
    for (int g = 0; g < NUM_GROUPS; g++) mirror[ADDR_MCAST_GROUP+4*g] = 0;
  endfunction

  function void request_reset(int cycles);
    reset_left = cycles;
  endfunction

  // Fields that hold a port or a plane map take the width of the build
  function int flow_select(int src, int dest, int cls);
    return src | (dest << PORT_W) | (cls << (2 * PORT_W));
  endfunction

  function int plane_status(int drained, int enabled);
    return (drained & PLANES_ALL) | ((enabled & PLANES_ALL) << NUM_PLANES);
  endfunction

  function int errlog_port(int port);
    return port << 8;
  endfunction

  // Register map: writable bits, or -1 for read-only, -2 outside the map
  function longint field_mask(int addr);
    if (addr[1:0] != 0) return -2;
    if (!HAS_FLOWSTATS && addr >= ADDR_FLOW_SEL && addr <= ADDR_FLOW_BYTES_HI) return -2;
    if (!HAS_MCAST && addr >= ADDR_MCAST_GROUP && addr < ADDR_MCAST_GROUP + 4 * NUM_GROUPS)
      return -2;
    if (addr == ADDR_ID || addr == ADDR_BUILD || addr == ADDR_LIMITS || addr == ADDR_PLANE_STATUS ||
        addr == ADDR_ERRLOG1 || (addr >= ADDR_FLOW_STATUS && addr <= ADDR_FLOW_BYTES_HI))
      return -1;
    if (addr == ADDR_PLANE_EN) return HAS_DRAIN ? PLANES_ALL : 0;
    if (addr >= ADDR_CLASS_CFG && addr < ADDR_CLASS_CFG + 16) return 'h0FFF_000F;
    if (addr >= ADDR_ISCH_WEIGHT && addr < ADDR_RESEQ_WEIGHT + 16) return 'hFFFF;
    if (is_pool_min(addr) || is_pool_cap(addr)) return 'hFFF;
    if (addr == ADDR_INT_STATUS || addr == ADDR_INT_ENABLE) return DIE_BUILD ? 'hFF : 'h3F;
    if (DIE_BUILD && addr >= ADDR_LANE_UP && addr < ADDR_LANE_UP + 4 * NUM_PLANES) return -1;
    if (DIE_BUILD && addr >= ADDR_LANE_DOWN && addr < ADDR_LANE_DOWN + 4 * NUM_PLANES)
      return PORT_MASK;
    if (DIE_BUILD && addr >= ADDR_CRC_ERR_COUNT && addr < ADDR_DOWN_COUNT + 4 * NUM_PLANES)
      return 'hFFFF_FFFF;
    if (addr == ADDR_ECC_CORR || addr == ADDR_ECC_UNCORR || addr == ADDR_ERRLOG0)
      return 'hFFFF_FFFF;
    if (addr >= ADDR_DROP_COUNT && addr < ADDR_DROP_COUNT + 16 * NUM_PORTS) return 'hFFFF_FFFF;
    if (addr >= ADDR_MALFORMED_COUNT && addr < ADDR_MALFORMED_COUNT + 4 * NUM_PORTS)
      return 'hFFFF_FFFF;
    if (addr >= ADDR_LENERR_COUNT && addr < ADDR_LENERR_COUNT + 4 * NUM_PORTS) return 'hFFFF_FFFF;
    if (addr == ADDR_FLOW_SEL) return (1 << (2 * PORT_W + 2)) - 1;
    if (addr >= ADDR_MCAST_GROUP && addr < ADDR_MCAST_GROUP + 4 * NUM_GROUPS) return PORT_MASK;
    return -2;
  endfunction

  function bit is_pool_min(int addr);
    return addr >= ADDR_POOL_MIN && addr < ADDR_POOL_MIN + 4 * NUM_CLASSES;
  endfunction

  function bit is_pool_cap(int addr);
    return addr >= ADDR_POOL_CAP && addr < ADDR_POOL_CAP + 4 * NUM_CLASSES;
  endfunction

  function logic [31:0] merge(int addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] old, lanes;
    old = mirror.exists(addr) ? mirror[addr] : 0;
    for (int b = 0; b < 4; b++) lanes[b*8+:8] = {8{strb[b]}};
    return ((old & ~lanes) | (data & lanes)) & field_mask(addr);
  endfunction

  // Expected PSLVERR of a write
  function bit write_refused(int addr, logic [31:0] data, logic [3:0] strb);
    longint mask;
    logic [31:0] value;
    mask = field_mask(addr);
    if (mask < 0) return 1;
    value = merge(addr, data, strb);
    if ((addr >= ADDR_ISCH_WEIGHT && addr < ADDR_RESEQ_WEIGHT + 16) && value[15:0] == 0) return 1;

    // Pool writes are checked against the register values, one register at a time
    if (is_pool_min(addr)) begin
      int total;
      if (value < LMAX || value > mirror[addr-ADDR_POOL_MIN+ADDR_POOL_CAP]) return 1;
      total = 0;
      for (int c = 0; c < NUM_CLASSES; c++)
      total += (ADDR_POOL_MIN + 4 * c == addr) ? value : mirror[ADDR_POOL_MIN+4*c];
      if (total > EBUF_CELLS) return 1;
    end
    if (is_pool_cap(addr)) begin
      if (value < mirror[addr-ADDR_POOL_CAP+ADDR_POOL_MIN] || value > EBUF_CELLS) return 1;
    end
    return 0;
  endfunction

  function bit is_counter(int addr);
    return addr == ADDR_ECC_CORR || addr == ADDR_ECC_UNCORR || addr == ADDR_ERRLOG0 ||
        (addr >= ADDR_DROP_COUNT && addr < ADDR_DROP_COUNT + 16 * NUM_PORTS) ||
        (addr >= ADDR_MALFORMED_COUNT && addr < ADDR_MALFORMED_COUNT + 4 * NUM_PORTS) ||
        (addr >= ADDR_LENERR_COUNT && addr < ADDR_LENERR_COUNT + 4 * NUM_PORTS);
  endfunction

  function void write_done(lpps_apb_request request);
    logic [31:0] value;
    pending_write_t entry;
    bit refused;
    refused = write_refused(request.addr, request.data, request.strb);
    if (request.slverr != refused)
      fail($sformatf(
           "write of %h to %03h: pslverr %0d, expected %0d",
           request.data,
           request.addr,
           request.slverr,
           refused
           ));

    // Follow the core when it refuses a write it should take, so one fault is reported once
    if (refused || request.slverr) return;

    if (request.addr == ADDR_INT_STATUS) begin
      int_status &= ~request.data[5:0];
      return;
    end
    if (DIE_BUILD && request.addr >= ADDR_LANE_DOWN &&
        request.addr < ADDR_DOWN_COUNT + 4 * NUM_PLANES)
      return;
    if (is_counter(request.addr)) begin
      clear_counter(request.addr);
      return;
    end
    value = merge(request.addr, request.data, request.strb);
    mirror[request.addr] = value;
    entry.addr = request.addr;
    entry.value = value;
    entry.from = request.t_done + 1;

    // The ingress takes class settings for the first beats of the second cycle after the
    // write, and the pause levels follow in step.
    if (request.addr >= ADDR_CLASS_CFG && request.addr < ADDR_CLASS_CFG + 16)
      entry.from = request.t_done + 2;
    pending.push_back(entry);
    if (request.addr == ADDR_PLANE_EN && !DIE_BUILD)
      settings.set_planes(request.t_done + 2, value & PLANES_ALL);
  endfunction

  function void clear_counter(int addr);
    int index;
    if (addr >= ADDR_DROP_COUNT && addr < ADDR_DROP_COUNT + 16 * NUM_PORTS) begin
      index = (addr - ADDR_DROP_COUNT) / 4;
      model[index/NUM_CLASSES].drops[index%NUM_CLASSES] = 0;
    end else if (addr >= ADDR_MALFORMED_COUNT && addr < ADDR_MALFORMED_COUNT + 4 * NUM_PORTS) begin
      model[(addr-ADDR_MALFORMED_COUNT)/4].malformed = 0;
    end else if (addr >= ADDR_LENERR_COUNT && addr < ADDR_LENERR_COUNT + 4 * NUM_PORTS) begin
      model[(addr-ADDR_LENERR_COUNT)/4].length_errors = 0;
    end
  endfunction

  function void apply_pending();
    while (pending.size() > 0 && pending[0].from <= cycle) begin
      pending_write_t entry;
      int c;
      entry = pending.pop_front();
      c = (entry.addr >> 2) & 3;
      if (entry.addr >= ADDR_CLASS_CFG && entry.addr < ADDR_CLASS_CFG + 16) begin
        settings.lossless[c]   = entry.value[0];
        settings.alpha_code[c] = entry.value[3:1];
        settings.headroom[c]   = entry.value[27:16];
        foreach (model[k]) model[k].dirty = 1;
      end else if (is_pool_min(entry.addr)) begin
        board.set_min(c, entry.value);
      end else if (is_pool_cap(entry.addr)) begin
        board.set_cap(c, entry.value);
      end else if (entry.addr >= ADDR_MCAST_GROUP) begin
        settings.group_map[(entry.addr-ADDR_MCAST_GROUP)/4] = entry.value & PORT_MASK;
      end
    end
  endfunction

  function lpps_apb_request apb_start(bit write, int addr, logic [31:0] data = 0,
                                      logic [3:0] strb = 4'hF);
    lpps_apb_request request;
    request = new();
    request.write = write;
    request.addr = addr;
    request.data = data;
    request.strb = strb;
    apb_queue.push_back(request);
    return request;
  endfunction

  function void apb_step();
    // Wait states are allowed in reset and in the first cycle after it
    if (apb_phase == APB_ACCESS && pready !== 1'b1 && (!rst_now || cycle == t_release)) begin
      apb_active.wait_states++;
    end else if (apb_phase == APB_ACCESS) begin
      if (pready !== 1'b1) fail("pready low in an access phase");
      apb_active.rdata  = prdata;
      apb_active.slverr = pslverr;
      apb_active.t_done = cycle;
      apb_active.done   = 1;
      if (apb_active.write && rst_now) write_done(apb_active);
      if (!apb_active.write && rst_now && pslverr !== (field_mask(apb_active.addr) == -2))
        fail($sformatf("read of %03h: pslverr %b", apb_active.addr, pslverr));
      apb_phase = APB_IDLE;
    end else if (apb_phase == APB_SETUP) begin
      apb_phase = APB_ACCESS;
    end
    if (apb_phase == APB_IDLE && apb_queue.size() > 0 && !(hold_apb_in_reset && !rst_next)) begin
      apb_active = apb_queue.pop_front();
      apb_phase  = APB_SETUP;
    end
    psel = (apb_phase != APB_IDLE);
    penable = (apb_phase == APB_ACCESS);
    if (apb_phase == APB_SETUP) begin
      pwrite = apb_active.write;
      paddr  = apb_active.addr;
      pwdata = apb_active.write ? apb_active.data : $urandom;
      pstrb  = apb_active.write ? apb_active.strb : 4'h0;
    end
  endfunction

  function void drain_model_errors();
    foreach (model[k]) begin
      while (model[k].errors.size() > 0) fail(model[k].errors.pop_front());
      while (model[k].new_copies.size() > 0) board.add(model[k].new_copies.pop_front());
      voq_cells += model[k].voq_delta;
      model[k].voq_delta = 0;
    end
    while (board.errors.size() > 0) fail(board.errors.pop_front());
  endfunction

  // PRDATA may still carry the response of the cycle before in the first reset
  // cycle, so it is checked from the second
  function void check_reset_outputs(bit check_response);
    if (s_tready !== '0) fail($sformatf("s_axis_tready %h during reset", s_tready));
    if (m_tvalid !== '0) fail($sformatf("m_axis_tvalid %h during reset", m_tvalid));
    if (s_pause !== '0) fail($sformatf("s_pause %h during reset", s_pause));
    if (irq !== 1'b0) fail("irq high during reset");
    if (check_response && prdata !== '0) fail($sformatf("APB prdata %h during reset", prdata));
  endfunction

  // A change of the effective enable seen in this cycle holds for dispatches from the next
  // one, as a PLANE_EN write does in the single-die core.
  function void follow_plane_enable();
    if ($isunknown(plane_enable)) begin
      fail($sformatf("effective plane enable is %b", plane_enable));
      return;
    end
    if (plane_enable != plane_enable_before) settings.set_planes(cycle + 1, plane_enable);
    plane_enable_before = plane_enable;
  endfunction

  function void observe_planes();
    for (int p = 0; p < NUM_PLANES; p++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        int index;
        index = p * NUM_PORTS + i;
        if (pin_valid[index] === 1'b1 && pin_sop[index] === 1'b1) begin
          lpps_copy copy;
          if (trace)
            $display(
                "trace %0d: plane %0d input %0d header %h", cycle, p, i, pin_hdr[index*HDR_W+:HDR_W]
            );
          copy = model[i].departed(cycle, p, pin_hdr[index*HDR_W+:HDR_W]);
          if (copy != null) board.reached_plane(copy, cycle);
        end
      end
    end
  endfunction

  function void observe_dispatch();
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (disp_res_valid[i] === 1'b1) begin
        longint when;
        if (dispatch_cycle[i].size() == 0) begin
          fail($sformatf("input %0d: dispatch result with no dispatch", i));
        end else begin
          when = dispatch_cycle[i].pop_front();
          if (when != cycle - 2)
            fail($sformatf(
                 "input %0d: dispatch result in cycle %0d for the dispatch of cycle %0d",
                 i,
                 cycle,
                 when
                 ));
          model[i].dispatched(cycle - 2, disp_res_dest[i*`LPPS_PORT_W+:`LPPS_PORT_W],
                              disp_res_class[i*`LPPS_CLASS_W+:`LPPS_CLASS_W],
                              disp_res_seq[i*`LPPS_SEQ_W+:`LPPS_SEQ_W],
                              disp_res_plane[i*`LPPS_PLANE_W+:`LPPS_PLANE_W]);
        end
      end
      if (disp_req_valid[i] === 1'b1 && disp_req_ready[i] === 1'b1)
        dispatch_cycle[i].push_back(cycle);
    end
  endfunction

  function void observe_ingress();
    for (int i = 0; i < NUM_PORTS; i++) begin
      lpps_source src;
      src = source[i];
      if (s_tready[i] === 1'b1) tready_seen[i] = 1;

      // A waiting lossless packet holds tready low until the cycle after it fits
      if (model[i].released && s_tready[i] !== 1'b1)
        fail($sformatf(
             "input %0d: s_axis_tready low in the cycle after the waiting packet fitted", i));
      else if (model[i].rx_waiting && s_tready[i] !== 1'b0)
        fail($sformatf(
             "input %0d: s_axis_tready high while %s waits for buffer space",
             i,
             model[i].rx.describe()
             ));
      model[i].released = 0;

      if (src.valid && s_tready[i] === 1'b1) begin
        if (trace)
          $display(
              "trace %0d: input %0d beat %0d of %s", cycle, i, src.beat, src.current.describe()
          );
        model[i].ingress_beat(cycle, src.current, src.beat, src.last, src.keep);
        if (src.beat == 0 && src.current.malformed) int_status[INT_MALFORMED] = 1;
        ingress_cells[i]++;
      end
      if (src.valid && s_tready[i] !== 1'b1 && src.beat > 0 && model[i].rx == src.current &&
          model[i].rx_discard)
        fail($sformatf(
             "input %0d: s_axis_tready low during beat %0d of discarded %s",
             i,
             src.beat,
             src.current.describe()
             ));
      if (src.valid && s_tready[i] !== 1'b1) begin
        tready_low_run[i]++;
        if (tready_low_run[i] > tready_low_max[i]) tready_low_max[i] = tready_low_run[i];
      end else begin
        tready_low_run[i] = 0;
      end
      model[i].retry_waiting(cycle);
    end
  endfunction

  function void observe_egress();
    for (int j = 0; j < NUM_PORTS; j++) begin
      bit valid;
      valid = (m_tvalid[j] === 1'b1);
      if (trace && valid)
        $display(
            "trace %0d: out %0d beat ready %b last %b user %h id %0d",
            cycle,
            j,
            m_tready_next[j],
            m_tlast[j],
            m_tuser[j*TUSER_OUT_W+:TUSER_OUT_W],
            m_tdata[j*CELL_W+:32]
        );
      if (m_tvalid[j] === 1'bx) fail($sformatf("out %0d: m_axis_tvalid unknown", j));
      board.egress(cycle, j, valid, m_tready_next[j], m_tdata[j*CELL_W+:CELL_W],
                   m_tkeep[j*KEEP_W+:KEEP_W], m_tlast[j], m_tuser[j*TUSER_OUT_W+:TUSER_OUT_W],
                   m_xoff_before[j*NUM_CLASSES+:NUM_CLASSES]);
      if (valid && m_tready_next[j]) last_progress = cycle;
    end
  endfunction

  function void check_pause();
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [NUM_CLASSES-1:0] seen;
      seen = s_pause[i*NUM_CLASSES+:NUM_CLASSES];
      model[i].next_pause();
      if (seen !== model[i].pause_expected)
        fail($sformatf(
             "input %0d: s_pause %b, expected %b (free %0d)",
             i,
             seen,
             model[i].pause_expected,
             model[i].free_cells
             ));
      model[i].update_pause();
    end
  endfunction

  function longint length_error_total();
    longint total = 0;
    foreach (model[k]) total += model[k].length_errors;
    return total;
  endfunction

  // One clock edge: everything sampled belongs to the cycle that just ended
  function void tick();
    longint lenerr_before;
    cycle++;
    check_known();

    if (!rst_now) begin
      if (rst_before || !started) begin
        started = 1;
        reset_cycles = 0;
        restart();
      end
      reset_cycles++;
      check_reset_outputs(reset_cycles >= 2);
      rst_before = 0;
    end else if (started) begin
      if (!rst_before) begin
        t_release   = cycle;
        tready_seen = '0;
        foreach (source[k]) valid_at_release[k] = source[k].valid;
        last_progress = cycle;
        if (m_tvalid !== '0 || irq !== 1'b0)
          fail("m_axis_tvalid or irq high in the first cycle after reset");
      end
      rst_before = 1;
      // The ready of the cycle 16 after the release still counts, so the check waits for the
      // cycle after it.
      if (t_release >= 0 && cycle == t_release + 17 && tready_seen != '1)
        fail($sformatf("s_axis_tready %b has not risen 16 cycles after reset", tready_seen));

      lenerr_before = length_error_total();
      apply_pending();
      if (DIE_BUILD) follow_plane_enable();
      observe_planes();
      observe_dispatch();
      check_pause();
      observe_ingress();
      drain_model_errors();
      if (length_error_total() != lenerr_before) int_status[INT_LENERR] = 1;
      observe_egress();
      board.check_space(cycle);
      drain_model_errors();
      stats.sample_voq(cycle, voq_cells);
      if (voq_profile > 0) begin
        voq_profile_sum += voq_cells;
        if (cycle % voq_profile == 0) begin
          $display("voq: mean %.2f cells per input over the %0d cycles to %0d",
                   real'(voq_profile_sum) / voq_profile / NUM_PORTS, voq_profile, cycle);
          voq_profile_sum = 0;
        end
      end
      if (stall_limit > 0 && board.outstanding > 0 && cycle - last_progress > stall_limit) begin
        report_pending(10);
        $display("TEST FAILED: no egress beat for %0d cycles with %0d packets pending",
                 stall_limit, board.outstanding);
        $fatal(1, "no progress");
      end
    end

    if (reset_left > 0) begin
      reset_left--;
      rst_next = 0;
    end else begin
      rst_next = 1;
    end
    apb_step();
    drive();
  endfunction

  function void drive();
    for (int j = 0; j < NUM_PORTS; j++) begin
      sink[j].step();
      m_tready_next[j] = sink[j].ready;
    end
    m_xoff_before = m_xoff_now;
    for (int j = 0; j < NUM_PORTS; j++) m_xoff_now[j*NUM_CLASSES+:NUM_CLASSES] = sink[j].xoff;
    foreach (board.xoff_rise[k])
    if (m_xoff_now[k] && !m_xoff_before[k]) board.xoff_rise[k] = cycle + 1;
    m_xoff_next = m_xoff_now;
    for (int i = 0; i < NUM_PORTS; i++) begin
      source[i].step(cycle, source[i].valid && rst_now && s_tready[i] === 1'b1,
                     s_pause[i*NUM_CLASSES+:NUM_CLASSES], !rst_next);
    end
  endfunction

  // Where the oldest pending copies are, for a stuck test
  function void report_pending(int limit);
    int shown;
    shown = 0;
    foreach (board.expected[i, j, c]) begin
      if (board.expected[i][j][c].size() == 0 || shown >= limit) continue;
      begin
        lpps_copy copy;
        copy = board.expected[i][j][c][0];
        $display(
            "pending: %s, %0d in flow, dispatched %0s, plane %0d, %0d of %0d cells on the plane",
            copy.describe(), board.expected[i][j][c].size(), (copy.t_dispatch >= 0) ? $sformatf
            ("in cycle %0d", copy.t_dispatch) : "no", copy.plane, copy.cells_sent,
            copy.packet.stored_cells);
        shown++;
      end
    end
    foreach (board.current[j])
    if (board.current[j] != null)
      $display(
          "pending: out %0d is inside %s at beat %0d", j, board.current[j].describe(), board.beat[j]
      );
  endfunction

  function bit sources_idle();
    foreach (source[k]) if (!source[k].idle() || source[k].generating) return 0;
    return 1;
  endfunction
endclass
