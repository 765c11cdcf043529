// lpps_ing against a cycle model of admission, events and pause
`include "lpps_defs.vh"

// A stored packet at the input buffer stand-in: copies left per cell
class ing_stored_packet;
  int len;
  int copies_left[];

  function new(int cells, int copies);
    len = cells;
    copies_left = new[cells];
    foreach (copies_left[n]) copies_left[n] = copies;
  endfunction
endclass

// One copy waiting to leave, cell by cell
class ing_copy;
  ing_stored_packet packet;
  int next_cell;

  function new(ing_stored_packet stored);
    packet = stored;
    next_cell = 0;
  endfunction
endclass

module tb_lpps_ing;

  localparam int NUM_PORTS = `LPPS_NUM_PORTS;
  localparam int NUM_CLASSES = `LPPS_NUM_CLASSES;
  localparam int PORT_W = `LPPS_PORT_W;
  localparam int IBUF_CELLS = `LPPS_IBUF_CELLS;
  localparam int LMAX = `LPPS_LMAX;
  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int CNT_W = `LPPS_CNT_W;
  localparam int ALPHA_W = `LPPS_ALPHA_W;
  localparam int NUM_GROUPS = `LPPS_NUM_GROUPS;
  localparam int MAX_CYCLES = 600000;
`ifdef LPPS_NO_MCAST
  localparam bit HAS_MCAST = 1'b0;
`else
  localparam bit HAS_MCAST = 1'b1;
`endif

  logic                            clk;
  logic                            rst_n;
  logic                            s_axis_tvalid;
  logic                            s_axis_tready;
  logic [                   511:0] s_axis_tdata;
  logic [                    63:0] s_axis_tkeep;
  logic                            s_axis_tlast;
  logic [                    23:0] s_axis_tuser;
  logic [         NUM_CLASSES-1:0] s_pause;
  logic                            m_cell_valid;
  logic                            m_cell_ready;
  logic [                   511:0] m_cell_data;
  logic                            m_cell_first;
  logic                            m_cell_last;
  logic [              PORT_W-1:0] m_cell_dest;
  logic [                     1:0] m_cell_class;
  logic [                     7:0] m_cell_len;
  logic [                     5:0] m_cell_bcnt;
  logic                            m_cell_err;
  logic                            m_cell_mcast;
  logic [           NUM_PORTS-1:0] m_cell_dests;
  logic                            s_buf_ready;
  logic                            s_leave_valid;
  logic [              PORT_W-1:0] s_leave_dest;
  logic [                     1:0] s_leave_class;
  logic                            s_free_valid;
  logic [         NUM_CLASSES-1:0] cfg_lossless;
  logic [ NUM_CLASSES*ALPHA_W-1:0] cfg_alpha;
  logic [   NUM_CLASSES*CNT_W-1:0] cfg_headroom;
  logic [NUM_GROUPS*NUM_PORTS-1:0] cfg_mcast_group;
  logic                            m_drop_valid;
  logic [                     1:0] m_drop_class;
  logic                            m_malformed_valid;
  logic                            m_lenerr_valid;

  lpps_ing #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .IBUF_CELLS (IBUF_CELLS),
      .LMAX       (LMAX),
      .PORT_INDEX (2)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tuser     (s_axis_tuser),
      .s_pause          (s_pause),
      .m_cell_valid     (m_cell_valid),
      .m_cell_ready     (m_cell_ready),
      .m_cell_data      (m_cell_data),
      .m_cell_first     (m_cell_first),
      .m_cell_last      (m_cell_last),
      .m_cell_dest      (m_cell_dest),
      .m_cell_class     (m_cell_class),
      .m_cell_len       (m_cell_len),
      .m_cell_bcnt      (m_cell_bcnt),
      .m_cell_err       (m_cell_err),
      .m_cell_mcast     (m_cell_mcast),
      .m_cell_dests     (m_cell_dests),
      .s_buf_ready      (s_buf_ready),
      .s_leave_valid    (s_leave_valid),
      .s_leave_dest     (s_leave_dest),
      .s_leave_class    (s_leave_class),
      .s_free_valid     (s_free_valid),
      .cfg_lossless     (cfg_lossless),
      .cfg_alpha        (cfg_alpha),
      .cfg_headroom     (cfg_headroom),
      .cfg_mcast_group  (cfg_mcast_group),
      .m_drop_valid     (m_drop_valid),
      .m_drop_class     (m_drop_class),
      .m_malformed_valid(m_malformed_valid),
      .m_lenerr_valid   (m_lenerr_valid)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  typedef struct {
    logic [511:0] data;
    logic         first;
    logic         last;
    int           dest;
    int           class_id;
    int           len;
    int           bcnt;
    logic         err;
    logic         mcast;
    int           dests;
  } cell_t;

  // Traffic settings of the current phase
  int                                gap_percent;
  int                                one_cell_percent;
  int                                max_len_percent;
  int                                short_percent;
  int                                long_percent;
  int                                malformed_percent;
  int                                stall_percent;
  int                                drain_percent;
  int                                class_mask;
  int                                mcast_percent;
  int                                len_limit;
  int                                group_churn;
  bit                                running;
  bit                                churn;
  bit                                draining;
  bit                                sender_done;

  // Model
  int                                cycle;
  int                                errors;
  int                                free_cells;
  int                                queue_cells         [NUM_QUEUES];
  int                                leavable            [NUM_QUEUES];
  ing_copy                           copies_waiting      [NUM_QUEUES] [$];
  int                                copy_bound          [NUM_QUEUES];
  int                                copy_total;
  cell_t                             expected_cells      [         $];
  int                                drop_due            [int];
  bit                                malformed_due       [int];
  bit                                lenerr_due          [int];
  logic    [        NUM_CLASSES-1:0] pause_due           [int];
  logic    [        NUM_CLASSES-1:0] pause_model;

  // Packet as it arrives
  bit                                rx_open;
  bit                                rx_store;
  bit                                rx_pending;
  int                                rx_dest;
  int                                rx_class;
  int                                rx_len;
  int                                rx_count;
  bit                                rx_mcast;
  int                                rx_group;
  int                                rx_dests;
  bit                                rx_active;
  logic    [                  511:0] rx_first_data;
  int                                rx_first_bcnt;
  bit                                rx_first_last;
  bit                                hold_expected;
  int                                last_stall_cycle;
  int                                buf_ready_cycle;

  // Coverage
  int                                packets;
  int                                admitted;
  int                                drops;
  int                                malformed_seen;
  int                                short_seen;
  int                                long_seen;
  int                                short_first;
  int                                long_first;
  int                                flips_while_waiting;
  int                                waits;
  int                                wait_cycles;
  int                                pause_rises;
  int                                pause_falls;
  int                                room_stalls;
  int                                one_cell_runs;
  int                                line_rate_checks;
  int                                multicast_admitted;
  int                                multicast_drops;
  int                                multicast_empty;
  int                                descriptor_waits;
  int                                descriptor_drops;
  int                                bound_trims;
  int                                group_rewrites;
  int                                split_frees;

  // The ingress takes its class settings through a register of its own, so
  // the model uses them one cycle late
  logic    [        NUM_CLASSES-1:0] lossless_seen;
  logic    [NUM_CLASSES*ALPHA_W-1:0] alpha_seen;
  logic    [  NUM_CLASSES*CNT_W-1:0] headroom_seen;

  always @(posedge clk) begin
    lossless_seen <= cfg_lossless;
    alpha_seen    <= cfg_alpha;
    headroom_seen <= cfg_headroom;
  end

  function automatic void fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic int alpha_of(int class_id);
    return int'(alpha_seen[class_id*ALPHA_W+:ALPHA_W]);
  endfunction

  function automatic int headroom_of(int class_id);
    return int'(headroom_seen[class_id*CNT_W+:CNT_W]);
  endfunction

  // alpha_c times x, truncated
  function automatic int scale(int value, int class_id);
    int code;
    code = alpha_of(class_id);
    return (code >= 4) ? value << (code - 4) : value >> (4 - code);
  endfunction

  function automatic int free_lossy();
    int reserve;
    reserve = 0;
    if (lossless_seen != 0) begin
      reserve = LMAX;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (lossless_seen[c]) reserve += headroom_of(c);
      end
    end
    return (free_cells > reserve) ? free_cells - reserve : 0;
  endfunction

  function automatic int queue_of(int dest, int class_id);
    return dest * NUM_CLASSES + class_id;
  endfunction

  function automatic int fanout_of(int dests);
    return $countones(dests);
  endfunction

  // Cells of every destination queue of the packet being received
  function automatic void reserve(int cells);
    free_cells -= cells;
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      if (rx_dests[dest]) queue_cells[queue_of(dest, rx_class)] += cells;
    end
  endfunction

  function automatic void release_cells(int cells);
    free_cells += cells;
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      if (rx_dests[dest]) queue_cells[queue_of(dest, rx_class)] -= cells;
    end
  endfunction

  // Copy counts for descriptors: a packet's copies count from its last stored
  // cell, and a leave cuts the count back to the queue's cells outside the
  // packet still being received
  function automatic void count_copies();
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      if (rx_dests[dest]) copy_bound[queue_of(dest, rx_class)]++;
    end
    copy_total += fanout_of(rx_dests);
  endfunction

  function automatic void trim_copies(int queue);
    int settled;
    settled = queue_cells[queue];
    if (rx_active && queue % NUM_CLASSES == rx_class && rx_dests[queue/NUM_CLASSES]) begin
      settled -= rx_len;
    end
    if (copy_bound[queue] > settled) begin
      copy_total -= copy_bound[queue] - settled;
      copy_bound[queue] = settled;
      bound_trims++;
    end
  endfunction

  function automatic bit descriptors_fit();
    return !HAS_MCAST || copy_total + fanout_of(rx_dests) <= IBUF_CELLS;
  endfunction

  function automatic int group_of_table(int group);
    return int'(cfg_mcast_group[group*NUM_PORTS+:NUM_PORTS]);
  endfunction

  // One stored cell of the packet; the cell is the last when the packet
  // ends or reaches its declared length.
  function automatic void expect_cell(input logic [511:0] data, input int bcnt, input bit last,
                                      input int decided);
    cell_t expected_cell;
    bit cut;
    bit short_end;
    rx_count++;
    cut                    = (rx_count == rx_len) && !last;
    short_end              = last && (rx_count < rx_len);
    expected_cell.data     = data;
    expected_cell.first    = (rx_count == 1);
    expected_cell.last     = last || cut;
    expected_cell.dest     = rx_dest;
    expected_cell.class_id = rx_class;
    expected_cell.len      = rx_count;
    expected_cell.bcnt     = cut ? 63 : bcnt;
    expected_cell.err      = cut || short_end;
    expected_cell.mcast    = rx_mcast;
    expected_cell.dests    = rx_dests;
    expected_cells.push_back(expected_cell);
    if (cut || short_end) begin
      lenerr_due[decided+2] = 1'b1;
      if (cut) long_seen++;
      else short_seen++;
      if (rx_count == 1 && cut) long_first++;
      if (rx_count == 1 && short_end) short_first++;
    end
    if (short_end) release_cells(rx_len - rx_count);
    if (cut) rx_store = 1'b0;
    if (cut || last) begin
      rx_active = 1'b0;
      if (HAS_MCAST) count_copies();
    end
  endfunction

  function automatic void admit_pending(int decided);
    admitted++;
    if (rx_mcast) multicast_admitted++;
    rx_pending = 1'b0;
    rx_store   = 1'b1;
    rx_active  = 1'b1;
    reserve(rx_len);
    expect_cell(rx_first_data, rx_first_bcnt, rx_first_last, decided);
  endfunction

  // Pause of cycle c + 2 from the counters a first beat of cycle c sees
  function automatic logic [NUM_CLASSES-1:0] pause_step(logic [NUM_CLASSES-1:0] current);
    logic [NUM_CLASSES-1:0] next;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int level;
      bit above;
      bit calm;
      level = scale(free_lossy() > 2 * LMAX ? free_lossy() - 2 * LMAX : 0, c) - headroom_of(c);
      if (level < 0) level = 0;
      above = 1'b0;
      calm  = 1'b1;
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        if (queue_cells[queue_of(dest, c)] > level) above = 1'b1;
        if (queue_cells[queue_of(dest, c)] > level / 2) calm = 1'b0;
      end
      next[c] = lossless_seen[c] && (above || (current[c] && !calm));
    end
    return next;
  endfunction

  task automatic model_reset();
    free_cells = IBUF_CELLS;
    copy_total = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_cells[q] = 0;
      leavable[q]    = 0;
      copy_bound[q]  = 0;
      copies_waiting[q].delete();
    end
    expected_cells.delete();
    drop_due.delete();
    malformed_due.delete();
    lenerr_due.delete();
    pause_due.delete();
    pause_model   = '0;
    rx_open       = 1'b0;
    rx_store      = 1'b0;
    rx_pending    = 1'b0;
    rx_active     = 1'b0;
    hold_expected = 1'b0;
  endtask

  // Model, on the rising edge with the values of the cycle that ends
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
      if (s_axis_tready !== 1'b0) fail("s_axis_tready high during reset");
      if (s_pause !== '0) fail("s_pause high during reset");
    end else begin
      logic [NUM_CLASSES-1:0] pause_seen;

      // Ready
      if (s_axis_tready && (buf_ready_cycle < 0 || buf_ready_cycle >= cycle)) begin
        fail("s_axis_tready high before the input buffer was ready");
      end
      if (hold_expected) begin
        wait_cycles++;
        if (s_axis_tready !== 1'b0) fail("s_axis_tready high while a lossless packet waits");
      end else if (stall_percent == 0 && cycle - last_stall_cycle > 4 && buf_ready_cycle >= 0 &&
                   cycle > buf_ready_cycle + 1) begin
        line_rate_checks++;
        if (s_axis_tready !== 1'b1) fail("s_axis_tready low with nothing to wait for");
      end
      if (!s_axis_tready && !hold_expected && buf_ready_cycle >= 0 &&
          cycle > buf_ready_cycle + 1) begin
        room_stalls++;
      end
      if (!m_cell_ready) last_stall_cycle = cycle;

      // Events due now
      if (m_drop_valid !== drop_due.exists(
              cycle
          ) || (m_drop_valid && int'(m_drop_class) != drop_due[cycle])) begin
        fail($sformatf(
             "drop strobe %b class %0d, expected %b",
             m_drop_valid,
             m_drop_class,
             drop_due.exists(
                 cycle
             )
             ));
      end
      if (m_malformed_valid !== malformed_due.exists(cycle)) begin
        fail($sformatf(
             "malformed strobe %b, expected %b", m_malformed_valid, malformed_due.exists(cycle)));
      end
      if (m_lenerr_valid !== lenerr_due.exists(cycle)) begin
        fail($sformatf(
             "length error strobe %b, expected %b", m_lenerr_valid, lenerr_due.exists(cycle)));
      end
      drop_due.delete(cycle);
      malformed_due.delete(cycle);
      lenerr_due.delete(cycle);

      // Pause
      pause_seen = pause_due.exists(cycle) ? pause_due[cycle] : '0;
      if (s_pause !== pause_seen) begin
        fail($sformatf("s_pause %b, expected %b", s_pause, pause_seen));
      end
      pause_due.delete(cycle);

      // Stored cells
      if (m_cell_valid && m_cell_ready) begin
        if (expected_cells.size() == 0) begin
          fail("cell with none expected");
        end else begin
          cell_t want;
          want = expected_cells.pop_front();
          if (want.last && (m_cell_mcast !== (HAS_MCAST && want.mcast) || (HAS_MCAST &&
                            int'(m_cell_dests) != want.dests))) begin
            fail($sformatf(
                 "last cell mcast %b dests %b, expected %b %b",
                 m_cell_mcast,
                 m_cell_dests,
                 want.mcast,
                 NUM_PORTS'(want.dests)
                 ));
          end
          if (m_cell_data !== want.data || m_cell_first !== want.first ||
              m_cell_last !== want.last || m_cell_err !== (want.last && want.err)) begin
            fail($sformatf(
                 "cell first %b last %b err %b, expected %b %b %b (data %s)",
                 m_cell_first,
                 m_cell_last,
                 m_cell_err,
                 want.first,
                 want.last,
                 want.last && want.err,
                 (m_cell_data === want.data) ? "same" : "differs"
                 ));
          end
          if (want.last && (int'(m_cell_dest) != want.dest || int'(m_cell_class) !=
                            want.class_id || int'(m_cell_len) != want.len ||
                            int'(m_cell_bcnt) != want.bcnt)) begin
            fail($sformatf(
                 "last cell dest %0d class %0d len %0d bcnt %0d, expected %0d %0d %0d %0d",
                 m_cell_dest,
                 m_cell_class,
                 m_cell_len,
                 m_cell_bcnt,
                 want.dest,
                 want.class_id,
                 want.len,
                 want.bcnt
                 ));
          end
          if (want.last) begin
            ing_stored_packet stored;
            stored = new(want.len, fanout_of(want.dests));
            for (int dest = 0; dest < NUM_PORTS; dest++) begin
              if (want.dests[dest]) begin
                ing_copy copy;
                copy = new(stored);
                copies_waiting[queue_of(dest, want.class_id)].push_back(copy);
                leavable[queue_of(dest, want.class_id)] += want.len;
              end
            end
          end
        end
      end

      // Leaves and frees of this cycle count for this cycle's decision
      if (s_leave_valid) begin
        queue_cells[queue_of(int'(s_leave_dest), int'(s_leave_class))]--;
        if (HAS_MCAST) trim_copies(queue_of(int'(s_leave_dest), int'(s_leave_class)));
      end
      if (s_free_valid) free_cells++;

      pause_model = pause_step(pause_model);
      pause_due[cycle+2] = pause_model;
      if (pause_model != pause_seen) begin
        if ((pause_model & ~pause_seen) != 0) pause_rises++;
        if ((~pause_model & pause_seen) != 0) pause_falls++;
      end

      // A lossless packet waiting from an earlier cycle
      if (rx_pending && int'(rx_len) <= free_cells && descriptors_fit()) begin
        admit_pending(cycle);
      end

      // The beat accepted now
      if (s_axis_tvalid && s_axis_tready) begin
        if (!rx_open) begin
          packets++;
          rx_dest = int'(s_axis_tuser[`LPPS_TUI_DEST]);
          rx_class = int'(s_axis_tuser[`LPPS_TUI_CLASS]);
          rx_len = int'(s_axis_tuser[`LPPS_TUI_LEN]);
          rx_count = 0;
          rx_store = 1'b0;
          rx_first_data = s_axis_tdata;
          rx_first_bcnt = bcnt_of(s_axis_tkeep);
          rx_first_last = s_axis_tlast;
          rx_mcast = s_axis_tuser[`LPPS_TUI_MCAST];
          rx_group = int'(s_axis_tuser[`LPPS_TUI_GROUP]);
          rx_dests = rx_mcast ? group_of_table(int'(s_axis_tuser[`LPPS_TUI_GROUP])) :
              ((rx_dest < NUM_PORTS) ? 1 << rx_dest : 0);
          if (rx_mcast) rx_dest = 0;
          if (rx_len == 0 || rx_len > LMAX || (!rx_mcast && rx_dest >= NUM_PORTS) ||
              (rx_mcast && (!HAS_MCAST || rx_dests == 0))) begin
            malformed_seen++;
            if (rx_mcast && HAS_MCAST && rx_dests == 0) multicast_empty++;
            malformed_due[cycle+2] = 1'b1;
          end else if (lossless_seen[rx_class]) begin
            rx_pending = 1'b1;
            if (rx_len <= free_cells && descriptors_fit()) begin
              admit_pending(cycle);
            end else begin
              waits++;
              if (rx_len <= free_cells) descriptor_waits++;
            end
          end else begin
            bit fits;
            fits = rx_len <= free_lossy();
            for (int dest = 0; dest < NUM_PORTS; dest++) begin
              if (rx_dests[dest] && queue_cells[queue_of(
                      dest, rx_class
                  )] + rx_len > scale(
                      free_lossy(), rx_class
                  )) begin
                fits = 1'b0;
              end
            end
            if (fits && descriptors_fit()) begin
              rx_pending = 1'b1;
              admit_pending(cycle);
            end else begin
              drops++;
              if (rx_mcast) multicast_drops++;
              if (fits) descriptor_drops++;
              drop_due[cycle+2] = rx_class;
            end
          end
        end else if (rx_store) begin
          expect_cell(s_axis_tdata, bcnt_of(s_axis_tkeep), s_axis_tlast, cycle);
        end
        rx_open = !s_axis_tlast;
      end
      hold_expected = rx_pending;
    end
  end

  function automatic int bcnt_of(logic [63:0] keep);
    int bcnt;
    bcnt = 63;
    for (int b = 0; b < 64; b++) if (keep[b]) bcnt = b;
    return bcnt;
  endfunction

  // Sender. Every beat is held until it is taken; TUSER and TKEEP of the
  // other beats carry noise because they must be ignored.
  task automatic send_packet();
    int dest;
    int class_id;
    int len;
    int beats;
    int kind;
    logic [23:0] user;
    logic [63:0] last_keep;

    do class_id = $urandom_range(NUM_CLASSES - 1); while (!class_mask[class_id]);
    dest = $urandom_range(NUM_PORTS - 1);
    kind = $urandom_range(99);
    if (kind < one_cell_percent) len = 1;
    else if (kind < one_cell_percent + max_len_percent) len = LMAX;
    else len = $urandom_range(1, len_limit);
    beats = len;
    user  = 24'($urandom);
    kind  = $urandom_range(99);
    if (kind < malformed_percent) begin
      case ($urandom_range(
          3
      ))
        0: len = 0;
        1: len = $urandom_range(LMAX + 1, 255);
        2: user[`LPPS_TUI_MCAST] = 1'b1;
        default: begin
          if (NUM_PORTS < (1 << PORT_W)) dest = $urandom_range(NUM_PORTS, (1 << PORT_W) - 1);
          else user[`LPPS_TUI_MCAST] = 1'b1;
        end
      endcase
      beats = $urandom_range(1, 6);
    end else if (kind < malformed_percent + short_percent && len > 1) begin
      beats = ($urandom_range(3) == 0) ? 1 : $urandom_range(1, len - 1);
    end else if (kind < malformed_percent + short_percent + long_percent) begin
      if ($urandom_range(3) == 0) len = 1;
      beats = len + $urandom_range(1, 5);
    end
    if (kind >= malformed_percent) begin
      user[`LPPS_TUI_MCAST] = 1'b0;
      if ($urandom_range(99) < mcast_percent) begin
        user[`LPPS_TUI_MCAST] = 1'b1;
        user[`LPPS_TUI_GROUP] = 6'($urandom_range(7));
      end
    end
    user[`LPPS_TUI_DEST]  = PORT_W'(dest);
    user[`LPPS_TUI_CLASS] = 2'(class_id);
    user[`LPPS_TUI_LEN]   = 8'(len);
    case ($urandom_range(
        9
    ))
      0: last_keep = '0;
      1: last_keep = '1;
      default: last_keep = (64'd1 << $urandom_range(1, 63)) - 1;
    endcase
    if (len == 1 && beats == 1) one_cell_runs++;

    for (int beat = 0; beat < beats; beat++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        s_axis_tvalid = 1'b0;
        @(negedge clk);
      end
      s_axis_tvalid = 1'b1;
      for (int word = 0; word < 16; word++) s_axis_tdata[word*32+:32] = $urandom;
      s_axis_tlast = (beat == beats - 1);
      s_axis_tuser = (beat == 0) ? user : 24'($urandom);
      s_axis_tkeep = (beat == beats - 1) ?
          last_keep : (($urandom_range(3) == 0) ? 64'({$urandom, $urandom}) : '1);
      do @(posedge clk); while (!s_axis_tready);
      @(negedge clk);
    end
    s_axis_tvalid = 1'b0;
  endtask

  task automatic sender();
    @(negedge clk);
    while (running) send_packet();
    sender_done = 1'b1;
  endtask

  // Input buffer side: stalls and copy cells leaving for the planes. A
  // buffer cell is freed with the leave of its last copy.
  task automatic buffer_side();
    while (draining) begin
      @(negedge clk);
      m_cell_ready  = ($urandom_range(99) >= stall_percent);
      s_leave_valid = 1'b0;
      s_free_valid  = 1'b0;
      if ($urandom_range(99) < drain_percent) begin
        int start;
        start = $urandom_range(NUM_QUEUES - 1);
        for (int n = 0; n < NUM_QUEUES; n++) begin
          int q;
          q = (start + n) % NUM_QUEUES;
          if (copies_waiting[q].size() > 0) begin
            ing_copy copy;
            int pick;
            pick = $urandom_range(copies_waiting[q].size() - 1);
            copy = copies_waiting[q][pick];
            copy.packet.copies_left[copy.next_cell]--;
            s_leave_valid = 1'b1;
            s_free_valid  = (copy.packet.copies_left[copy.next_cell] == 0);
            if (!s_free_valid) split_frees++;
            s_leave_dest  = PORT_W'(q / NUM_CLASSES);
            s_leave_class = 2'(q % NUM_CLASSES);
            leavable[q]--;
            copy.next_cell++;
            if (copy.next_cell == copy.packet.len) copies_waiting[q].delete(pick);
            break;
          end
        end
      end
    end
    @(negedge clk);
    m_cell_ready  = 1'b1;
    s_leave_valid = 1'b0;
    s_free_valid  = 1'b0;
  endtask

  // Group table: groups 0 to 5 random, group 6 every output, group 7 empty
  task automatic set_groups();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      cfg_mcast_group[g*NUM_PORTS+:NUM_PORTS] = '0;
    end
    for (int g = 0; g < 6; g++) cfg_mcast_group[g*NUM_PORTS+:NUM_PORTS] = NUM_PORTS'($urandom);
    cfg_mcast_group[6*NUM_PORTS+:NUM_PORTS] = '1;
  endtask

  // Rewrites the group of a multicast packet while it is being received
  task automatic rewrite_groups();
    while (running) begin
      @(negedge clk);
      if (rx_open && rx_mcast && rx_group < 8 && $urandom_range(99) < group_churn) begin
        cfg_mcast_group[rx_group*NUM_PORTS+:NUM_PORTS] = NUM_PORTS'($urandom);
        group_rewrites++;
      end
    end
  endtask

  task automatic set_class(int class_id, bit lossless, int alpha, int headroom);
    cfg_lossless[class_id] = lossless;
    cfg_alpha[class_id*ALPHA_W+:ALPHA_W] = ALPHA_W'(alpha);
    cfg_headroom[class_id*CNT_W+:CNT_W] = CNT_W'(headroom);
  endtask

  task automatic traffic_defaults();
    gap_percent       = 0;
    one_cell_percent  = 30;
    max_len_percent   = 10;
    short_percent     = 0;
    long_percent      = 0;
    malformed_percent = 0;
    stall_percent     = 0;
    drain_percent     = 100;
    class_mask        = 4'b1111;
    mcast_percent     = 0;
    group_churn       = 0;
    len_limit         = LMAX;
  endtask

  // Runs traffic for a number of cycles, then lets the input buffer drain
  task automatic phase(input string name, input int cycles);
    int start_drops;
    int start_waits;
    start_drops = drops;
    start_waits = waits;
    running     = 1'b1;
    draining    = 1'b1;
    sender_done = 1'b0;
    fork
      sender();
      buffer_side();
      rewrite_groups();
      while (churn && running) begin
        repeat ($urandom_range(20, 300)) @(negedge clk);
        set_class($urandom_range(NUM_CLASSES - 1), $urandom_range(2) == 0, $urandom_range(7),
                  $urandom_range(LMAX * 2));
      end
      begin
        repeat (cycles) @(posedge clk);
        running = 1'b0;
        wait (sender_done);
        @(negedge clk);
        stall_percent = 0;
        drain_percent = 100;
        for (
            int wait_cycle = 0;
            rx_pending || expected_cells.size() != 0 || leavable.sum() != 0;
            wait_cycle++
        ) begin
          if (wait_cycle == 20000) begin
            fail($sformatf(
                 "phase %s: %0d cells still expected, %0d waiting to leave",
                 name,
                 expected_cells.size(),
                 leavable.sum()
                 ));
            finish();
          end
          @(posedge clk);
        end
        repeat (4) @(posedge clk);
        draining = 1'b0;
      end
    join
    $display("phase %s: packets %0d, drops %0d, waits %0d", name, packets, drops - start_drops,
             waits - start_waits);
    @(negedge clk);
  endtask

  initial begin
    errors           = 0;
    cycle            = 0;
    running          = 1'b0;
    churn            = 1'b0;
    buf_ready_cycle  = -1;
    last_stall_cycle = 0;
    rst_n            = 1'b0;
    s_axis_tvalid    = 1'b0;
    s_axis_tdata     = '0;
    s_axis_tkeep     = '0;
    s_axis_tlast     = 1'b0;
    s_axis_tuser     = '0;
    m_cell_ready     = 1'b1;
    s_buf_ready      = 1'b0;
    s_leave_valid    = 1'b0;
    s_leave_dest     = '0;
    s_leave_class    = '0;
    s_free_valid     = 1'b0;
    cfg_lossless     = '0;
    cfg_alpha        = '0;
    cfg_headroom     = '0;
    set_groups();
    for (int c = 0; c < NUM_CLASSES; c++) set_class(c, 1'b0, 7, 0);
    traffic_defaults();

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Nothing is taken until the input buffer is ready
    s_axis_tvalid = 1'b1;
    s_axis_tuser = '0;
    s_axis_tuser[`LPPS_TUI_LEN] = 8'd1;
    s_axis_tkeep = '1;
    s_axis_tlast = 1'b1;
    repeat (10) @(posedge clk);
    @(negedge clk);
    s_buf_ready     = 1'b1;
    buf_ready_cycle = cycle + 1;
    do @(posedge clk); while (!s_axis_tready);
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);

    // Line rate, one-cell packets back to back and long packets
    one_cell_percent = 100;
    phase("one-cell line rate", 1500);
    one_cell_percent = 50;
    max_len_percent  = 30;
    phase("line rate", 3000);

    // Malformed headers and length errors at line rate
    traffic_defaults();
    malformed_percent = 20;
    short_percent     = 25;
    long_percent      = 25;
    phase("errors", 3000);

    // Lossy drops under a slow drain, with a lossless reserve in place
    traffic_defaults();
    for (int c = 0; c < NUM_CLASSES; c++) set_class(c, 1'b0, $urandom_range(0, 4), 0);
    set_class(3, 1'b1, 4, LMAX / 2);
    class_mask    = 4'b0111;
    drain_percent = 25;
    phase("lossy drops", 4000);

    // Lossless classes fill the buffer: pause rises, packets wait
    traffic_defaults();
    set_class(0, 1'b1, 2, LMAX);
    set_class(1, 1'b1, 4, LMAX / 4);
    set_class(2, 1'b0, 3, 0);
    set_class(3, 1'b0, 5, 0);
    class_mask      = 4'b0011;
    max_len_percent = 40;
    drain_percent   = 20;
    phase("lossless wait", 5000);
    drain_percent = 100;
    gap_percent   = 60;
    phase("lossless drain", 1500);

    // A waiting lossless packet keeps its rule when its class turns lossy
    traffic_defaults();
    set_class(0, 1'b1, 4, 0);
    class_mask    = 4'b0001;
    drain_percent = 0;
    fork
      phase("class turned lossy while waiting", 3000);
      begin
        wait (hold_expected);
        repeat (5) @(negedge clk);
        set_class(0, 1'b0, 4, 0);
        flips_while_waiting++;
        repeat (20) @(negedge clk);
        drain_percent = 100;
      end
    join

    // Input buffer stalls
    traffic_defaults();
    for (int c = 0; c < NUM_CLASSES; c++) set_class(c, 1'b0, 6, 0);
    stall_percent = 40;
    short_percent = 10;
    phase("stalls", 3000);

    // Multicast at line rate, with the group of a packet rewritten while it
    // arrives. Its copies follow the bitmap of its first beat.
    traffic_defaults();
    for (int c = 0; c < NUM_CLASSES; c++) set_class(c, 1'b0, 7, 0);
    mcast_percent    = 40;
    group_churn      = 10;
    short_percent    = 10;
    long_percent     = 10;
    one_cell_percent = 50;
    max_len_percent  = 2;
    len_limit        = 8;
    phase("multicast", 5000);

    // Per-destination admission: lossy classes under a slow drain
    traffic_defaults();
    for (int c = 0; c < NUM_CLASSES; c++) set_class(c, 1'b0, $urandom_range(2, 5), 0);
    mcast_percent    = 40;
    drain_percent    = 30;
    one_cell_percent = 50;
    max_len_percent  = 2;
    len_limit        = 8;
    phase("multicast lossy", 5000);
    drain_percent = 100;
    phase("multicast drain", 1000);

    // Descriptors run short before cells do: single cells to every output
    traffic_defaults();
    for (int g = 0; g < 8; g++) cfg_mcast_group[g*NUM_PORTS+:NUM_PORTS] = '1;
    for (int c = 0; c < NUM_CLASSES; c++) set_class(c, 1'b0, 7, 0);
    set_class(1, 1'b1, 7, 0);
    one_cell_percent = 100;
    mcast_percent    = 100;
    drain_percent    = 40;
    phase("descriptors", 5000);
    set_groups();

    // Everything at once, settings changing under traffic
    traffic_defaults();
    malformed_percent = 5;
    short_percent     = 10;
    long_percent      = 10;
    mcast_percent     = 15;
    group_churn       = 3;
    len_limit         = 40;
    churn             = 1'b1;
    for (int round = 0; round < 6; round++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        set_class(c, $urandom_range(2) == 0, $urandom_range(7), $urandom_range(LMAX * 2));
      end
      stall_percent = $urandom_range(2) == 0 ? 0 : $urandom_range(50);
      drain_percent = $urandom_range(10, 100);
      gap_percent   = $urandom_range(30);
      phase("mixed", 2000);
    end

    if (HAS_MCAST && (multicast_admitted < 500 || multicast_drops == 0 || multicast_empty == 0 ||
                      descriptor_waits == 0 || descriptor_drops == 0 || bound_trims == 0 ||
                      group_rewrites < 20 || split_frees < 500)) begin
      fail($sformatf(
           "multicast cases not reached: admitted %0d, drops %0d, empty groups %0d, descriptor waits %0d, descriptor drops %0d, trims %0d, group rewrites %0d, split frees %0d",
           multicast_admitted,
           multicast_drops,
           multicast_empty,
           descriptor_waits,
           descriptor_drops,
           bound_trims,
           group_rewrites,
           split_frees
           ));
    end

    if (drops == 0 || malformed_seen == 0 || short_seen == 0 || long_seen == 0 || waits == 0 ||
        short_first == 0 || long_first == 0 || flips_while_waiting == 0 ||
        pause_rises == 0 || pause_falls == 0 || room_stalls == 0 || line_rate_checks < 5000) begin
      fail($sformatf(
           "cases not reached: drops %0d, malformed %0d, short %0d (%0d on the first beat), long %0d (%0d), waits %0d, pause up %0d down %0d, room stalls %0d, line-rate cycles %0d",
           drops,
           malformed_seen,
           short_seen,
           short_first,
           long_seen,
           long_first,
           waits,
           pause_rises,
           pause_falls,
           room_stalls,
           line_rate_checks
           ));
    end
    if (free_cells != IBUF_CELLS) fail($sformatf("model free count %0d at the end", free_cells));
    if (int'(u_dut.u_admit.free_reg) != IBUF_CELLS) begin
      fail($sformatf("free count %0d at the end", u_dut.u_admit.free_reg));
    end
    if (copy_total != 0) fail($sformatf("model copy count %0d at the end", copy_total));
`ifndef LPPS_NO_MCAST
    if (u_dut.u_admit.desc_room_reg != IBUF_CELLS) begin
      fail($sformatf("descriptor room %0d at the end", u_dut.u_admit.desc_room_reg));
    end
`endif

    finish();
  end

  task automatic finish();
    $display(
        "ing: packets %0d, admitted %0d, drops %0d, malformed %0d, short %0d, long %0d, waits %0d (%0d cycles), pause up %0d down %0d, room stalls %0d, one-cell %0d, line-rate cycles %0d",
        packets, admitted, drops, malformed_seen, short_seen, long_seen, waits, wait_cycles,
        pause_rises, pause_falls, room_stalls, one_cell_runs, line_rate_checks);
    $display(
        "ing multicast: admitted %0d, drops %0d, empty groups %0d, descriptor waits %0d, descriptor drops %0d, trims %0d, group rewrites %0d, split frees %0d",
        multicast_admitted, multicast_drops, multicast_empty, descriptor_waits, descriptor_drops,
        bound_trims, group_rewrites, split_frees);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
    $fatal(1, "watchdog");
  end

endmodule
