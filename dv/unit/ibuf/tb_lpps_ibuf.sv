// Unit testbench for lpps_ibuf
`include "lpps_defs.vh"

// Reads of each cell of a packet, shared by its copies
class ibuf_reads;
  int count[];

  function new(int cells);
    count = new[cells];
    foreach (count[n]) count[n] = 0;
  endfunction
endclass

// A stored packet, and after dispatch one copy of it for one destination
class ibuf_packet;
  rand int unsigned dest;
  rand int unsigned cls;
  rand int unsigned kind;
  rand int unsigned size;
  rand int unsigned bcnt;
  rand int unsigned err_pick;

  int unsigned num_ports;
  int unsigned lmax;
  int unsigned len;
  bit err;
  bit [`LPPS_CELL_W-1:0] cells[];
  bit mcast;
  int dests;
  int fanout;
  ibuf_reads reads;

  // Filled in as the copy moves through the buffer
  int id;
  int tag;
  int seq;
  int plane;
  int sent;
  bit bad;
  longint request_due;

  constraint c_fields {
    dest < num_ports;
    cls < `LPPS_NUM_CLASSES;
    kind < 100;
    size < 1024;
    bcnt < 64;
    err_pick < 100;
  }

  function new(int unsigned ports, int unsigned longest);
    num_ports = ports;
    lmax = longest;
  endfunction

  // Half single cells, a third short packets, the rest up to LMAX
  function void post_randomize();
    if (kind < 50) begin
      len = 1;
    end else if (kind < 83) begin
      len = 2 + size % 9;
    end else begin
      len = 1 + size % lmax;
    end
    err = (err_pick < 5);
    mcast = 1'b0;
    dests = 1 << dest;
    fanout = 1;
    fill();
  endfunction

  // The copy for one destination, sharing the read counts
  function ibuf_packet copy_to(int copy_dest);
    ibuf_packet copy;
    copy = new(num_ports, lmax);
    copy.dest = copy_dest;
    copy.cls = cls;
    copy.bcnt = bcnt;
    copy.len = len;
    copy.err = err;
    copy.cells = cells;
    copy.mcast = mcast;
    copy.dests = dests;
    copy.fanout = fanout;
    copy.reads = reads;
    copy.id = id;
    return copy;
  endfunction

  function void fill();
    cells = new[len];
    reads = new(len);
    foreach (cells[i]) begin
      for (int word = 0; word < `LPPS_CELL_W / 32; word++) begin
        cells[i][word*32+:32] = $urandom;
      end
    end
  endfunction
endclass

module tb_lpps_ibuf;

  localparam NUM_PORTS = `LPPS_NUM_PORTS;
  localparam NUM_PLANES = `LPPS_NUM_PLANES;
  localparam NUM_CLASSES = `LPPS_NUM_CLASSES;
  localparam IBUF_CELLS = `LPPS_IBUF_CELLS;
  localparam LMAX = `LPPS_LMAX;
  localparam PORT_INDEX = NUM_PORTS - 2;
  localparam IBUF_AW = $clog2(IBUF_CELLS);
  localparam NUM_FLOWS = NUM_PORTS * NUM_CLASSES;
  localparam NUM_VOQS = NUM_PLANES * NUM_FLOWS;
  localparam CNT_W = `LPPS_CNT_W;
  localparam PORT_W = `LPPS_PORT_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam PLANE_W = `LPPS_PLANE_W;
  localparam SEQ_W = `LPPS_SEQ_W;
  localparam BEAT_W = `LPPS_BEAT_W;
  localparam HDR_W = `LPPS_HDR_W;
  localparam BEATS = `LPPS_BEATS_PER_CELL;
  localparam CODE_W = `LPPS_CELL_CODE_W;
  localparam REQ_DEPTH = `LPPS_REQ_FIFO_DEPTH;
  localparam XP_CREDITS = 2;

  // DUT signals
  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          s_cell_valid;
  logic                          s_cell_ready;
  logic [      `LPPS_CELL_W-1:0] s_cell_data;
  logic                          s_cell_first;
  logic                          s_cell_last;
  logic [            PORT_W-1:0] s_cell_dest;
  logic [           CLASS_W-1:0] s_cell_class;
  logic [       `LPPS_LEN_W-1:0] s_cell_len;
  logic [      `LPPS_BCNT_W-1:0] s_cell_bcnt;
  logic                          s_cell_err;
  logic                          s_cell_mcast;
  logic [         NUM_PORTS-1:0] s_cell_dests;
  logic                          m_buf_ready;
  logic                          m_leave_valid;
  logic [            PORT_W-1:0] m_leave_dest;
  logic [           CLASS_W-1:0] m_leave_class;
  logic                          m_free_valid;
  logic                          m_disp_valid;
  logic                          m_disp_ready;
  logic [            PORT_W-1:0] m_disp_dest;
  logic [           CLASS_W-1:0] m_disp_class;
  logic [       `LPPS_LEN_W-1:0] m_disp_len;
  logic [           IBUF_AW-1:0] m_disp_tag;
  logic                          m_disp_mcast;
  logic [         NUM_PORTS-1:0] m_disp_dests;
  logic                          s_disp_valid;
  logic [            PORT_W-1:0] s_disp_dest;
  logic [           CLASS_W-1:0] s_disp_class;
  logic [           PLANE_W-1:0] s_disp_plane;
  logic [             SEQ_W-1:0] s_disp_seq;
  logic [           IBUF_AW-1:0] s_disp_tag;
  logic                          m_req_valid;
  logic [            PORT_W-1:0] m_req_dest;
  logic [           CLASS_W-1:0] m_req_class;
  logic [       `LPPS_LEN_W-1:0] m_req_len;
  logic [           PLANE_W-1:0] m_req_plane;
  logic [         NUM_FLOWS-1:0] s_grant;
  logic [          NUM_VOQS-1:0] m_voq_ready;
  logic [    NUM_VOQS*CNT_W-1:0] m_voq_cells;
  logic [          NUM_VOQS-1:0] m_voq_bank;
  logic [        NUM_PLANES-1:0] s_sched_valid;
  logic [ NUM_PLANES*PORT_W-1:0] s_sched_dest;
  logic [NUM_PLANES*CLASS_W-1:0] s_sched_class;
  logic [        NUM_PLANES-1:0] s_sched_bank;
  logic [        NUM_PLANES-1:0] m_plane_valid;
  logic [        NUM_PLANES-1:0] m_plane_sop;
  logic [ NUM_PLANES*BEAT_W-1:0] m_plane_data;
  logic [  NUM_PLANES*HDR_W-1:0] m_plane_hdr;
  logic [        NUM_PLANES-1:0] m_plane_busy;
  logic [                   1:0] m_ecc_corr;
  logic [                   1:0] m_ecc_uncorr;
  logic                          m_ecc_log_valid;
  logic [  `LPPS_ERR_KIND_W-1:0] m_ecc_log_kind;
  logic [  `LPPS_ERR_ADDR_W-1:0] m_ecc_log_addr;
  logic [   `LPPS_ERR_SYN_W-1:0] m_ecc_log_syndrome;
  logic [ `LPPS_ERR_TABLE_W-1:0] m_ecc_log_table;

  lpps_ibuf #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_PLANES (NUM_PLANES),
      .NUM_CLASSES(NUM_CLASSES),
      .IBUF_CELLS (IBUF_CELLS),
      .LMAX       (LMAX),
      .PORT_INDEX (PORT_INDEX)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_cell_valid      (s_cell_valid),
      .s_cell_ready      (s_cell_ready),
      .s_cell_data       (s_cell_data),
      .s_cell_first      (s_cell_first),
      .s_cell_last       (s_cell_last),
      .s_cell_dest       (s_cell_dest),
      .s_cell_class      (s_cell_class),
      .s_cell_len        (s_cell_len),
      .s_cell_bcnt       (s_cell_bcnt),
      .s_cell_err        (s_cell_err),
      .s_cell_mcast      (s_cell_mcast),
      .s_cell_dests      (s_cell_dests),
      .m_buf_ready       (m_buf_ready),
      .m_leave_valid     (m_leave_valid),
      .m_leave_dest      (m_leave_dest),
      .m_leave_class     (m_leave_class),
      .m_free_valid      (m_free_valid),
      .m_disp_valid      (m_disp_valid),
      .m_disp_ready      (m_disp_ready),
      .m_disp_dest       (m_disp_dest),
      .m_disp_class      (m_disp_class),
      .m_disp_len        (m_disp_len),
      .m_disp_tag        (m_disp_tag),
      .m_disp_mcast      (m_disp_mcast),
      .m_disp_dests      (m_disp_dests),
      .s_disp_valid      (s_disp_valid),
      .s_disp_dest       (s_disp_dest),
      .s_disp_class      (s_disp_class),
      .s_disp_plane      (s_disp_plane),
      .s_disp_seq        (s_disp_seq),
      .s_disp_tag        (s_disp_tag),
      .m_req_valid       (m_req_valid),
      .m_req_dest        (m_req_dest),
      .m_req_class       (m_req_class),
      .m_req_len         (m_req_len),
      .m_req_plane       (m_req_plane),
      .s_grant           (s_grant),
      .m_voq_ready       (m_voq_ready),
      .m_voq_cells       (m_voq_cells),
      .m_voq_bank        (m_voq_bank),
      .s_sched_valid     (s_sched_valid),
      .s_sched_dest      (s_sched_dest),
      .s_sched_class     (s_sched_class),
      .s_sched_bank      (s_sched_bank),
      .m_plane_valid     (m_plane_valid),
      .m_plane_sop       (m_plane_sop),
      .m_plane_data      (m_plane_data),
      .m_plane_hdr       (m_plane_hdr),
      .m_plane_busy      (m_plane_busy),
      .m_ecc_corr        (m_ecc_corr),
      .m_ecc_uncorr      (m_ecc_uncorr),
      .m_ecc_log_valid   (m_ecc_log_valid),
      .m_ecc_log_kind    (m_ecc_log_kind),
      .m_ecc_log_addr    (m_ecc_log_addr),
      .m_ecc_log_syndrome(m_ecc_log_syndrome),
      .m_ecc_log_table   (m_ecc_log_table)
  );

  always #5 clk = ~clk;

  // Scenario knobs
  string                  test_name;
  int                     total_packets;
  int                     max_cycles;
  int                     cell_gap_pct;
  int                     disp_stall_pct;
  int                     disp_hold_period;
  int                     disp_hold_length;
  int                     grant_delay_min;
  int                     grant_delay_max;
  int                     grant_hold_period;
  int                     grant_hold_length;
  int                     sched_idle_pct;
  int                     credit_delay_max;
  bit                     one_flow;
  bit                     single_cells;
  bit                     slot_rule;
  bit                     early_cells;
  int                     ecc_period;
  int                     table_ecc_period;
  int                     reset_period;
  int                     mcast_pct;
  int                     fanout_max;
  bit                     hold_head;
  bit                     block_grants;

  // Model state
  longint                 cyc;
  longint                 reset_release;
  int                     errors;
  int                     free_cells;
  int                     live_copies;
  int                     offer_sent;
  int                     generated;
  int                     delivered_cells;
  ibuf_packet             cur_packet;
  int                     cur_cell;
  ibuf_packet             offer_q           [         $];
  ibuf_packet             req_q             [ NUM_FLOWS] [        $];
  ibuf_packet             voq_q             [  NUM_VOQS] [        $];
  int                     voq_count         [  NUM_VOQS];
  longint                 blackout          [  NUM_VOQS];
  bit         [SEQ_W-1:0] frontier          [ NUM_FLOWS];
  bit         [SEQ_W-1:0] next_seq          [ NUM_FLOWS];
  int                     next_plane        [ NUM_FLOWS];
  int                     outstanding       [ NUM_FLOWS];
  longint                 grant_at          [ NUM_FLOWS] [        $];
  longint                 last_grant        [ NUM_FLOWS];
  int                     xp_credit         [NUM_PLANES] [NUM_PORTS];
  longint                 credit_back       [NUM_PLANES] [NUM_PORTS] [$];
  ibuf_packet             disp_new;
  ibuf_packet             disp_old;
  ibuf_packet             disp_result;
  ibuf_packet             append_packet;
  ibuf_packet             next_packet;
  int                     granted           [ NUM_FLOWS];
  int                     held_voq;
  bit                     holding;
  bit                     grants_blocked;

  typedef struct {
    longint start;
    logic [HDR_W-1:0] hdr;
    logic [`LPPS_CELL_W-1:0] data;
  } expect_cell_t;

  typedef struct {
    longint cycle;
    int dest;
    int cls;
    bit free;
  } expect_leave_t;

  // Memory error reports, registered on entry to the log, so due three cycles
  // after a cell store read and two after a side-table read
  typedef struct {
    longint cycle;
    int kind;
    int addr;
    int syndrome;
    int table_code;
  } expect_report_t;

  expect_report_t report_expect[$];

  // Table codes of the cell, flow and VOQ link tables, from the interface specification
  localparam int LINK_TABLE_CODE[3] = '{1, 4, 5};

  // Read addresses at the RAM ports, and the last cell read
  int                         read_cell_seen;
  int                         link_addr_seen    [         3];
  ibuf_reads                  last_read_packet;
  int                         last_read_cell;
  longint                     last_read_cycle;

  expect_cell_t               plane_expect      [NUM_PLANES] [$];
  expect_leave_t              leave_expect      [         $];
  bit                         busy_before       [NUM_PLANES];

  // Bit flips for the cell read of this cycle's decision, forced by the injection process
  bit                         inject_request;
  logic          [CODE_W-1:0] inject_flip;
  logic          [      63:0] table_flip;

  // Coverage of the directed cases
  int                         cov_same_voq;
  int                         cov_same_voq_last;
  int                         cov_req_grant;
  int                         cov_realloc;
  int                         cov_backpressure;
  int                         cov_bank_wait;
  int                         cov_rw_cycles;
  int                         cov_seq_wrap;
  int                         cov_singles;
  int                         cov_doubles;
  int                         cov_table_errors;
  int                         cov_resets;
  int                         cov_ready_wait;
  int                         cov_req_limit;
  int                         cov_unloaded;
  int                         cov_early_offer;
  int                         cov_mcast_packets;
  int                         cov_mcast_copies;
  int                         cov_full_fanout;
  int                         cov_split_free;
  int                         cov_count_bypass;
  int                         cov_busy_checks;
  int                         cov_cell_reports;
  int                         cov_table_reports;
  int                         cov_table_corr;
  int                         cov_cell_corr;
  int                         cov_cell_uncorr;
  int                         cov_offer_depth;
  int                         cov_held_ready;
  int                         cov_held_half;
  int                         cov_ungranted_max;

  function automatic int voq_index(int plane, int dest, int cls);
    return (plane * NUM_PORTS + dest) * NUM_CLASSES + cls;
  endfunction

  function automatic int flow_index(int dest, int cls);
    return dest * NUM_CLASSES + cls;
  endfunction

  function automatic bit is_credited(bit [SEQ_W-1:0] frontier_value, bit [SEQ_W-1:0] seq);
    bit [SEQ_W-1:0] distance;
    distance = frontier_value - seq;
    return (distance >= 1) && (distance <= `LPPS_SEQ_HALF);
  endfunction

  function automatic bit model_ready(int voq);
    int flow;
    if (voq_q[voq].size() == 0 || blackout[voq] == cyc) begin
      return 1'b0;
    end
    flow = voq % NUM_FLOWS;
    return is_credited(frontier[flow], voq_q[voq][0].seq[SEQ_W-1:0]);
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cyc, message);
  endtask

  // Reset the model along with the DUT
  task automatic reset_model();
    cur_packet = null;
    cur_cell   = 0;
    offer_q.delete();
    free_cells  = IBUF_CELLS;
    live_copies = 0;
    offer_sent  = 0;
    report_expect.delete();
    disp_new = null;
    disp_old = null;
    disp_result = null;
    append_packet = null;
    leave_expect.delete();
    busy_before = '{default: 1'b0};
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      req_q[flow].delete();
      grant_at[flow].delete();
      frontier[flow] = '0;
      granted[flow] = 0;
      next_seq[flow] = '0;
      next_plane[flow] = flow % NUM_PLANES;
      outstanding[flow] = 0;
      last_grant[flow] = 0;
    end
    for (int voq = 0; voq < NUM_VOQS; voq++) begin
      voq_q[voq].delete();
      voq_count[voq] = 0;
      blackout[voq]  = -1;
    end
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      plane_expect[plane].delete();
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        xp_credit[plane][dest] = XP_CREDITS;
        credit_back[plane][dest].delete();
      end
    end
  endtask

  task automatic drive_cell();
    s_cell_valid <= 1'b1;
    s_cell_data  <= cur_packet.cells[cur_cell];
    s_cell_first <= (cur_cell == 0);
    s_cell_last  <= (cur_cell == cur_packet.len - 1);
    s_cell_dest  <= PORT_W'(cur_packet.dest);
    s_cell_class <= CLASS_W'(cur_packet.cls);
    s_cell_len   <= `LPPS_LEN_W'(cur_packet.len);
    s_cell_bcnt  <= `LPPS_BCNT_W'(cur_packet.bcnt);
    s_cell_err   <= cur_packet.err;
    s_cell_mcast <= cur_packet.mcast;
    s_cell_dests <= NUM_PORTS'(cur_packet.dests);
  endtask

  task automatic idle_inputs();
    s_cell_valid  <= 1'b0;
    s_cell_data   <= '0;
    s_cell_first  <= 1'b0;
    s_cell_last   <= 1'b0;
    s_cell_dest   <= '0;
    s_cell_class  <= '0;
    s_cell_len    <= '0;
    s_cell_bcnt   <= '0;
    s_cell_err    <= 1'b0;
    s_cell_mcast  <= 1'b0;
    s_cell_dests  <= '0;
    m_disp_ready  <= 1'b0;
    s_disp_valid  <= 1'b0;
    s_disp_dest   <= '0;
    s_disp_class  <= '0;
    s_disp_plane  <= '0;
    s_disp_seq    <= '0;
    s_disp_tag    <= '0;
    s_grant       <= '0;
    s_sched_valid <= '0;
    s_sched_dest  <= '0;
    s_sched_class <= '0;
    s_sched_bank  <= '0;
  endtask

  function automatic ibuf_packet new_packet();
    ibuf_packet packet;
    packet = new(NUM_PORTS, LMAX);
    if (!packet.randomize()) begin
      $fatal(1, "packet randomization failed");
    end
    if (one_flow) begin
      packet.dest  = 1;
      packet.dests = 2;
      packet.cls   = 2;
    end
    if (single_cells && packet.len != 1) begin
      packet.len = 1;
      packet.fill();
    end

    // A multicast packet lists its outputs in the bitmap, and its own
    // destination field is noise
    if ($urandom_range(99, 0) < mcast_pct) begin
      packet.mcast = 1'b1;
      if ($urandom_range(7, 0) == 0) begin
        packet.dests = (1 << NUM_PORTS) - 1;
      end else begin
        packet.dests = 0;
        repeat ($urandom_range(
            fanout_max, 1
        ))
        packet.dests |= 1 << $urandom_range(NUM_PORTS - 1, 0);
      end
      if (one_flow) packet.dests = packet.dests | 2;
      packet.fanout = $countones(packet.dests);
      packet.dest   = $urandom_range(15, 0);
    end
    packet.id = generated;
    generated++;
    return packet;
  endfunction

  function automatic logic [HDR_W-1:0] expected_header(ibuf_packet packet, bit err);
    logic [HDR_W-1:0] hdr;
    hdr = '0;
    hdr[`LPPS_HDR_DEST] = packet.dest[PORT_W-1:0];
    hdr[`LPPS_HDR_SRC] = PORT_INDEX;
    hdr[`LPPS_HDR_CLASS] = packet.cls[CLASS_W-1:0];
    hdr[`LPPS_HDR_SEQ] = packet.seq[SEQ_W-1:0];
    hdr[`LPPS_HDR_FIRST] = (packet.sent == 0);
    hdr[`LPPS_HDR_LAST] = (packet.sent == packet.len - 1);
    hdr[`LPPS_HDR_LEN] = packet.len[`LPPS_LEN_W-1:0];
    hdr[`LPPS_HDR_BCNT] = packet.bcnt[`LPPS_BCNT_W-1:0];
    hdr[`LPPS_HDR_ERR] = err;
    return hdr;
  endfunction

  // Outputs seen in this cycle against the model of earlier cycles
  task automatic check_outputs();
    // Drain status, registered: queued cells of the plane, a copy being appended
    // to it and its cells from the read to the last beat, all of the cycle
    // before, and a copy appended in this cycle
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      bit busy;
      bit appending;
      appending = (append_packet != null) && (append_packet.plane == plane);
      busy = appending;
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        if (voq_count[plane*NUM_FLOWS+flow] != 0) begin
          busy = 1'b1;
        end
      end
      for (int n = 0; n < plane_expect[plane].size(); n++) begin
        if (plane_expect[plane][n].start - 1 <= cyc && cyc <= plane_expect[plane][n].start + BEATS - 1) begin
          busy = 1'b1;
        end
      end
      if (m_plane_busy[plane] !== (busy_before[plane] || appending)) begin
        fail($sformatf(
             "plane %0d busy %b, expected %b",
             plane,
             m_plane_busy[plane],
             busy_before[plane] || appending
             ));
      end
      if (busy) begin
        cov_busy_checks++;
      end
      busy_before[plane] = busy;
    end

    for (int voq = 0; voq < NUM_VOQS; voq++) begin
      if (m_voq_ready[voq] !== model_ready(voq)) begin
        fail($sformatf("VOQ %0d ready %b, expected %b", voq, m_voq_ready[voq], model_ready(voq)));
      end
      if (m_voq_cells[voq*CNT_W+:CNT_W] !== CNT_W'(voq_count[voq])) begin
        fail($sformatf(
             "VOQ %0d cells %0d, expected %0d", voq, m_voq_cells[voq*CNT_W+:CNT_W], voq_count[voq]
             ));
      end
    end

    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      bit active;
      int beat;
      active = (plane_expect[plane].size() != 0) && (plane_expect[plane][0].start <= cyc);
      if (active) begin
        beat = int'(cyc - plane_expect[plane][0].start);
        if (m_plane_valid[plane] !== 1'b1 || m_plane_sop[plane] !== (beat == 0)) begin
          fail($sformatf(
               "plane %0d beat %0d: valid %b sop %b",
               plane,
               beat,
               m_plane_valid[plane],
               m_plane_sop[plane]
               ));
        end
        if (m_plane_data[plane*BEAT_W+:BEAT_W] !== plane_expect[plane][0].data[beat*BEAT_W+:BEAT_W]) begin
          fail($sformatf(
               "plane %0d beat %0d data %h, expected %h",
               plane,
               beat,
               m_plane_data[plane*BEAT_W+:BEAT_W],
               plane_expect[plane][0].data[beat*BEAT_W+:BEAT_W]
               ));
        end
        if (beat == 0 && m_plane_hdr[plane*HDR_W+:HDR_W] !== plane_expect[plane][0].hdr) begin
          fail($sformatf(
               "plane %0d header %h, expected %h",
               plane,
               m_plane_hdr[plane*HDR_W+:HDR_W],
               plane_expect[plane][0].hdr
               ));
        end
        if (beat == `LPPS_BEATS_PER_CELL - 1) begin
          void'(plane_expect[plane].pop_front());
        end
      end else if (m_plane_valid[plane] !== 1'b0) begin
        fail($sformatf("plane %0d valid with no cell expected", plane));
      end
    end

    // A buffer cell is freed with the leave of its last reader
    if (leave_expect.size() != 0 && leave_expect[0].cycle == cyc) begin
      if (m_leave_valid !== 1'b1 || m_leave_dest !== PORT_W'(leave_expect[0].dest) ||
          m_leave_class !== CLASS_W'(leave_expect[0].cls) ||
          m_free_valid !== leave_expect[0].free) begin
        fail($sformatf(
             "leave %b %0d/%0d free %b, expected %0d/%0d free %b",
             m_leave_valid,
             m_leave_dest,
             m_leave_class,
             m_free_valid,
             leave_expect[0].dest,
             leave_expect[0].cls,
             leave_expect[0].free
             ));
      end
      if (!leave_expect[0].free) begin
        cov_split_free++;
      end
      void'(leave_expect.pop_front());
    end else if (m_leave_valid !== 1'b0 || m_free_valid !== 1'b0) begin
      fail("leave or free strobe with no cell sent");
    end

    // Memory error reports: the strobes, and one log entry per cycle with an
    // uncorrectable error first and a side table before the cell store
    if (m_ecc_log_valid !== (|{m_ecc_corr, m_ecc_uncorr})) begin
      fail($sformatf(
           "log valid %b with corrected %b uncorrectable %b",
           m_ecc_log_valid,
           m_ecc_corr,
           m_ecc_uncorr
           ));
    end else if (m_ecc_log_valid) begin
      int kind;
      kind = m_ecc_uncorr[1] ? `LPPS_ERR_TABLE_UNCORR : m_ecc_uncorr[0] ? `LPPS_ERR_CELL_UNCORR :
          m_ecc_corr[1] ? `LPPS_ERR_TABLE_CORR : `LPPS_ERR_CELL_CORR;
      if (int'(m_ecc_log_kind) != kind) begin
        fail($sformatf("log kind %0d, expected %0d", m_ecc_log_kind, kind));
      end
    end
    if (m_ecc_corr[1]) begin
      cov_table_corr++;
    end
    if (m_ecc_uncorr[1]) begin
      fail("uncorrectable side-table error reported");
    end
    while (report_expect.size() != 0 && report_expect[0].cycle < cyc) begin
      void'(report_expect.pop_front());
    end
    begin
      bit cell_corr;
      bit cell_uncorr;
      cell_corr   = 1'b0;
      cell_uncorr = 1'b0;
      foreach (report_expect[n]) begin
        if (report_expect[n].cycle == cyc) begin
          if (report_expect[n].kind == `LPPS_ERR_CELL_CORR) cell_corr = 1'b1;
          if (report_expect[n].kind == `LPPS_ERR_CELL_UNCORR) cell_uncorr = 1'b1;
          if (m_ecc_log_valid && int'(m_ecc_log_kind) == report_expect[n].kind) begin
            if (int'(m_ecc_log_addr) != report_expect[n].addr ||
                int'(m_ecc_log_syndrome) != report_expect[n].syndrome ||
                int'(m_ecc_log_table) != report_expect[n].table_code) begin
              fail($sformatf(
                   "log kind %0d address %0h syndrome %0h table %0d, expected %0h %0h %0d",
                   m_ecc_log_kind,
                   m_ecc_log_addr,
                   m_ecc_log_syndrome,
                   m_ecc_log_table,
                   report_expect[n].addr,
                   report_expect[n].syndrome,
                   report_expect[n].table_code
                   ));
            end else if (report_expect[n].kind <= `LPPS_ERR_CELL_UNCORR) begin
              cov_cell_reports++;
            end else begin
              cov_table_reports++;
            end
          end
        end
      end
      if (m_ecc_corr[0] !== cell_corr || m_ecc_uncorr[0] !== cell_uncorr) begin
        fail($sformatf(
             "cell store reports %b/%b, expected %b/%b",
             m_ecc_corr[0],
             m_ecc_uncorr[0],
             cell_corr,
             cell_uncorr
             ));
      end
      cov_cell_corr += m_ecc_corr[0];
      cov_cell_uncorr += m_ecc_uncorr[0];
    end

    if (m_disp_valid === 1'b1 && offer_q.size() == 0) begin
      fail("dispatch offer with no stored packet");
    end
  endtask

  // Heads at the two edges of the credit window. Sequence numbers are compared
  // unwrapped here, which holds because these scenarios stay below 4096 copies.
  task automatic check_credit_window();
    int flow;
    flow = flow_index(1, 2);

    // Held head on plane 0
    if (hold_head && holding && voq_q[held_voq].size() != 0 &&
        granted[flow] > voq_q[held_voq][0].seq) begin
      if (m_voq_ready[held_voq] !== 1'b1) begin
        fail($sformatf(
             "held head seq %0d not ready after %0d grants", voq_q[held_voq][0].seq, granted[flow]
             ));
      end
      cov_held_ready++;
      if (granted[flow] - voq_q[held_voq][0].seq == `LPPS_SEQ_HALF) begin
        cov_held_half++;
        if (cov_held_half == 16) begin
          holding = 1'b0;
        end
      end
    end

    // Ungranted copies on every plane
    if (block_grants) begin
      int queued;
      queued = 0;
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        int voq;
        voq = voq_index(plane, 1, 2);
        queued += voq_q[voq].size();
        if (m_voq_ready[voq] === 1'b1 && voq_q[voq].size() != 0 &&
            voq_q[voq][0].seq >= granted[flow]) begin
          fail($sformatf(
               "VOQ %0d head seq %0d ready after %0d grants", voq, voq_q[voq][0].seq, granted[flow]
               ));
        end
      end
      if (grants_blocked && queued > cov_ungranted_max) begin
        cov_ungranted_max = queued;
      end
      if (queued == `LPPS_SEQ_HALF) begin
        grants_blocked = 1'b0;
      end
    end
  endtask

  // Events of this cycle, applied to the model
  task automatic apply_events();
    // Ingress
    if (s_cell_valid && s_cell_ready) begin
      cur_cell++;
      if (cur_cell == cur_packet.len) begin
        offer_q.push_back(cur_packet);
        cur_packet = null;
      end
    end else if (s_cell_valid) begin
      cov_backpressure++;
    end

    // Dispatch handshake, one per copy and lowest destination first, answered
    // two cycles later by the stand-in dispatcher
    if (m_disp_valid && m_disp_ready) begin
      ibuf_packet stored;
      ibuf_packet packet;
      int flow;
      int remaining;
      int copy_dest;
      stored = offer_q[0];
      remaining = stored.dests & ~offer_sent;
      copy_dest = 0;
      while (!remaining[copy_dest]) copy_dest++;
      packet = stored.copy_to(copy_dest);
      if ((remaining & ~(1 << copy_dest)) == 0) begin
        void'(offer_q.pop_front());
        offer_sent = 0;
      end else begin
        offer_sent |= 1 << copy_dest;
      end
      if (m_disp_dest !== PORT_W'(packet.dest) || m_disp_class !== CLASS_W'(packet.cls) ||
          m_disp_len !== `LPPS_LEN_W'(packet.len) || m_disp_mcast !== packet.mcast ||
          (packet.mcast && m_disp_dests !== NUM_PORTS'(remaining))) begin
        fail($sformatf(
             "offer %0d/%0d len %0d mcast %b dests %b, expected packet %0d %0d/%0d len %0d mcast %b dests %b",
             m_disp_dest,
             m_disp_class,
             m_disp_len,
             m_disp_mcast,
             m_disp_dests,
             packet.id,
             packet.dest,
             packet.cls,
             packet.len,
             packet.mcast,
             NUM_PORTS'(remaining)
             ));
      end
      if (packet.mcast) begin
        cov_mcast_copies++;
      end
      flow = flow_index(packet.dest, packet.cls);
      packet.tag = int'(m_disp_tag);
      packet.seq = next_seq[flow];
      if (next_seq[flow] == '1) begin
        cov_seq_wrap++;
      end
      next_seq[flow]++;
      if (slot_rule) begin
        // The plane whose decision is presented in the cycle of the append
        packet.plane = int'((cyc + 2 - reset_release) % NUM_PLANES);
      end else if (hold_head) begin
        packet.plane = (packet.seq == 0) ? 0 : 1 + packet.seq % (NUM_PLANES - 1);
      end else begin
        packet.plane = next_plane[flow];
        next_plane[flow] = (next_plane[flow] + 1) % NUM_PLANES;
      end
      disp_new = packet;
    end

    // The buffer appends a copy to its lists in the cycle after its dispatch result
    if (append_packet != null) begin
      ibuf_packet packet;
      int voq;
      int waiting;
      packet = append_packet;
      voq = voq_index(packet.plane, packet.dest, packet.cls);

      // With nothing else to request, a copy is requested in the cycle after its append
      waiting = 0;
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        waiting += req_q[flow].size();
      end
      packet.request_due = -1;
      if (waiting == 0 && outstanding[flow_index(packet.dest, packet.cls)] < REQ_DEPTH) begin
        packet.request_due = cyc + 1;
        cov_unloaded++;
      end
      req_q[flow_index(packet.dest, packet.cls)].push_back(packet);
      voq_q[voq].push_back(packet);
      voq_count[voq] += packet.len;
      packet.sent = 0;
      packet.bad  = 1'b0;
    end

    // Credit requests and grants
    if (m_req_valid) begin
      int flow;
      longint at;
      flow = flow_index(int'(m_req_dest), int'(m_req_class));
      if (req_q[flow].size() == 0) begin
        fail($sformatf("request for flow %0d with nothing dispatched", flow));
      end else begin
        ibuf_packet packet;
        packet = req_q[flow].pop_front();
        if (m_req_len !== `LPPS_LEN_W'(packet.len) || m_req_plane !== PLANE_W'(packet.plane)) begin
          fail($sformatf(
               "request flow %0d len %0d plane %0d, expected packet %0d len %0d plane %0d",
               flow,
               m_req_len,
               m_req_plane,
               packet.id,
               packet.len,
               packet.plane
               ));
        end
        if (packet.request_due >= 0 && packet.request_due != cyc) begin
          fail($sformatf(
               "unloaded packet %0d requested in cycle %0d, expected %0d",
               packet.id,
               cyc,
               packet.request_due
               ));
        end
      end
      outstanding[flow]++;
      if (outstanding[flow] == REQ_DEPTH) begin
        cov_req_limit++;
      end
      if (outstanding[flow] > REQ_DEPTH) begin
        fail($sformatf("flow %0d has %0d requests outstanding", flow, outstanding[flow]));
      end
      at = cyc + 1 + $urandom_range(grant_delay_max, grant_delay_min);
      if (grant_hold_period != 0 && ((cyc - reset_release) % grant_hold_period) < grant_hold_length) begin
        at += grant_hold_length;
      end
      if (at <= last_grant[flow]) begin
        at = last_grant[flow] + 1;
      end
      last_grant[flow] = at;
      grant_at[flow].push_back(at);
      if (s_grant[flow]) begin
        cov_req_grant++;
      end
    end
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (s_grant[flow]) begin
        frontier[flow]++;
        granted[flow]++;
        outstanding[flow]--;
      end
    end

    // Decisions presented in this cycle
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (s_sched_valid[plane]) begin
        int dest;
        int cls;
        int voq;
        ibuf_packet packet;
        expect_cell_t expected;
        logic [CODE_W-1:0] flip;
        dest = int'(s_sched_dest[plane*PORT_W+:PORT_W]);
        cls  = int'(s_sched_class[plane*CLASS_W+:CLASS_W]);
        voq  = voq_index(plane, dest, cls);
        if (voq_q[voq].size() == 0) begin
          fail($sformatf("decision for empty VOQ %0d", voq));
          continue;
        end
        packet = voq_q[voq][0];
        if (append_packet != null && voq_index(
                append_packet.plane, append_packet.dest, append_packet.cls
            ) == voq) begin
          cov_same_voq++;
          if (voq_q[voq].size() == 2 && packet.sent == packet.len - 1) begin
            cov_same_voq_last++;
          end
        end

        // Corrupt one or two bits of this read now and then
        flip = '0;
        if (ecc_period != 0 && $urandom_range(ecc_period - 1, 0) == 0) begin
          int first_bit;
          int second_bit;
          first_bit = $urandom_range(CODE_W - 1, 0);
          flip[first_bit] = 1'b1;
          if ($urandom_range(1, 0) == 1) begin
            do begin
              second_bit = $urandom_range(CODE_W - 1, 0);
            end while (second_bit == first_bit);
            flip[second_bit] = 1'b1;
            packet.bad = 1'b1;
            cov_doubles++;
          end else begin
            cov_singles++;
          end
          inject_request = 1'b1;
          inject_flip = flip;
        end

        expected.start = cyc + 2;
        expected.hdr   = expected_header(packet, packet.err || packet.bad);
        expected.data  = packet.cells[packet.sent];
        if ($countones(flip) == 2) begin
          expected.data = expected.data ^ flip[`LPPS_CELL_W-1:0];
        end
        if (flip != '0) begin
          report_expect.push_back(
              '{cyc + 3, ($countones(flip) == 2) ? `LPPS_ERR_CELL_UNCORR : `LPPS_ERR_CELL_CORR,
              read_cell_seen, cell_syndrome(flip), 0});
        end
        plane_expect[plane].push_back(expected);

        // The last of the copies to read a cell frees it
        packet.reads.count[packet.sent]++;
        leave_expect.push_back('{cyc + 2, dest, cls,
                               packet.reads.count[packet.sent] == packet.fanout});
        if (packet.mcast && last_read_packet == packet.reads && last_read_cell == packet.sent &&
            last_read_cycle == cyc - 1) begin
          cov_count_bypass++;
        end
        last_read_packet = packet.reads;
        last_read_cell   = packet.sent;
        last_read_cycle  = cyc;
        packet.sent++;
        voq_count[voq]--;
        if (packet.sent == packet.len) begin
          void'(voq_q[voq].pop_front());
          blackout[voq] = cyc + 1;
          live_copies--;
        end
        delivered_cells++;
        xp_credit[plane][dest]--;
        credit_back[plane][dest].push_back(cyc + BEATS + $urandom_range(
                                           credit_delay_max * BEATS / 4, 0));
      end
    end

    // Freed cells go back to the ingress admission count
    if (m_free_valid) begin
      free_cells++;
    end

    append_packet = s_disp_valid ? disp_result : null;
  endtask

  // Syndrome of a cell read with one or two code bits flipped: the Hamming
  // position of each flipped bit, and the word parity on top
  function automatic int code_position(int code_bit, int data_width, int check_width);
    int position;
    int data_bit;
    if (code_bit == data_width + check_width - 1) begin
      return 0;
    end
    if (code_bit >= data_width) begin
      return 1 << (code_bit - data_width);
    end
    data_bit = 0;
    for (position = 3;; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (data_bit == code_bit) begin
          return position;
        end
        data_bit++;
      end
    end
  endfunction

  function automatic int cell_syndrome(logic [CODE_W-1:0] flip);
    int syndrome;
    syndrome = 0;
    for (int code_bit = 0; code_bit < CODE_W; code_bit++) begin
      if (flip[code_bit]) begin
        syndrome ^= code_position(code_bit, `LPPS_CELL_W, `LPPS_CELL_ECC_W);
      end
    end
    return syndrome | (($countones(flip) % 2) << (`LPPS_CELL_ECC_W - 1));
  endfunction

  // Check bits of a side table, the smallest extended Hamming code for its width
  function automatic int table_check_width(int data_width);
    int hamming;
    hamming = 1;
    while ((1 << hamming) < data_width + hamming + 1) begin
      hamming++;
    end
    return hamming + 1;
  endfunction

  function automatic int table_syndrome(int data_bit, int data_width);
    int check_width;
    check_width = table_check_width(data_width);
    return code_position(data_bit, data_width, check_width) | (1 << (check_width - 1));
  endfunction

  // Inputs for the next cycle
  task automatic drive_inputs();
    int plane;
    logic [NUM_FLOWS-1:0] grants;

    // Ingress, admitting a packet only when its cells are free
    if (!(s_cell_valid && !s_cell_ready)) begin
      s_cell_valid <= 1'b0;
      if (cur_packet == null && m_buf_ready) begin
        if (next_packet == null && generated < total_packets) begin
          next_packet = new_packet();
        end
        if (next_packet != null && next_packet.len <= free_cells &&
            live_copies + next_packet.fanout <= IBUF_CELLS) begin
          cur_packet = next_packet;
          next_packet = null;
          cur_cell = 0;
          free_cells -= cur_packet.len;
          live_copies += cur_packet.fanout;
          if (cur_packet.mcast) begin
            cov_mcast_packets++;
          end
          if (cur_packet.fanout == NUM_PORTS) begin
            cov_full_fanout++;
          end
        end
      end
      if (cur_packet != null && $urandom_range(99, 0) >= cell_gap_pct) begin
        drive_cell();
      end
    end

    // Dispatcher stand-in
    m_disp_ready <= ($urandom_range(
        99, 0
    ) >= disp_stall_pct) && !(disp_hold_period != 0 &&
                              ((cyc + 1 - reset_release) % disp_hold_period) < disp_hold_length);
    disp_result = disp_old;
    s_disp_valid <= (disp_old != null);
    if (disp_old != null) begin
      s_disp_dest  <= PORT_W'(disp_old.dest);
      s_disp_class <= CLASS_W'(disp_old.cls);
      s_disp_plane <= PLANE_W'(disp_old.plane);
      s_disp_seq   <= SEQ_W'(disp_old.seq);
      s_disp_tag   <= IBUF_AW'(disp_old.tag);
    end
    disp_old = disp_new;
    disp_new = null;

    // Egress grants, in request order per flow. The vector is built here and
    // assigned once, because Verilator 5.052 keeps only the last of the bit
    // assignments that a loop it does not unroll makes to s_grant, which the
    // initial block also assigns.
    grants   = '0;
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (!grants_blocked && grant_at[flow].size() != 0 && grant_at[flow][0] <= cyc + 1) begin
        grants[flow] = 1'b1;
        void'(grant_at[flow].pop_front());
      end
    end
    s_grant <= grants;

    // Crosspoint credits come back
    for (int p = 0; p < NUM_PLANES; p++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        while (credit_back[p][dest].size() != 0 && credit_back[p][dest][0] <= cyc) begin
          void'(credit_back[p][dest].pop_front());
          xp_credit[p][dest]++;
        end
      end
    end

    // The scheduler of this cycle's phase decides among ready VOQs with a crosspoint credit
    plane = int'((cyc - reset_release) % NUM_PLANES);
    s_sched_valid <= '0;
    begin
      int choices[$];
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        int voq;
        voq = plane * NUM_FLOWS + flow;
        if (holding && voq == held_voq) begin
          continue;
        end
        if (m_voq_ready[voq] && xp_credit[plane][flow/NUM_CLASSES] > 0) begin
          choices.push_back(voq);
        end else if (m_voq_ready[voq]) begin
          cov_ready_wait++;
        end
      end
      if (choices.size() != 0 && $urandom_range(99, 0) >= sched_idle_pct) begin
        int voq;
        voq = choices[$urandom_range(choices.size()-1, 0)];
        s_sched_valid[plane] <= 1'b1;
        s_sched_dest[plane*PORT_W+:PORT_W] <= PORT_W'((voq % NUM_FLOWS) / NUM_CLASSES);
        s_sched_class[plane*CLASS_W+:CLASS_W] <= CLASS_W'(voq % NUM_CLASSES);
        s_sched_bank[plane] <= m_voq_bank[voq];
      end
    end
  endtask

  // Read addresses at the RAM ports, for the error reports
  always @(negedge clk) begin
    if (dut.u_cell_store.g_bank[0].u_ram.en && !dut.u_cell_store.g_bank[0].u_ram.we) begin
      read_cell_seen = int'(dut.u_cell_store.g_bank[0].u_ram.addr) * 2;
    end
    if (dut.u_cell_store.g_bank[1].u_ram.en && !dut.u_cell_store.g_bank[1].u_ram.we) begin
      read_cell_seen = int'(dut.u_cell_store.g_bank[1].u_ram.addr) * 2 + 1;
    end
    link_addr_seen[0] = int'(dut.u_cell_store.u_link_ram.rd_addr);
    link_addr_seen[1] = int'(dut.u_request.u_link_ram.rd_addr);
    link_addr_seen[2] = int'(dut.u_voq.u_link_ram.rd_addr);
  end

  // Free-and-reallocate coverage from the buffer's own strobes
  logic               free_seen;
  logic [IBUF_AW-1:0] free_seen_cell;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_seen <= 1'b0;
    end else begin
      free_seen <= m_free_valid;
      free_seen_cell <= dut.free_cell;
      if (free_seen && dut.store_accept && dut.store_cell == free_seen_cell) begin
        cov_realloc++;
      end
      if (dut.read_valid && dut.store_accept) begin
        cov_rw_cycles++;
      end
      if (dut.store_valid && !dut.store_accept) begin
        cov_bank_wait++;
      end
      if (dut.u_write.offer_count_reg > cov_offer_depth) begin
        cov_offer_depth = dut.u_write.offer_count_reg;
      end
    end
  end

  // Main loop
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
      idle_inputs();
      inject_request = 1'b0;
      reset_release  = cyc + 1;

      // Offer a cell from the first cycle after reset. It must wait for m_buf_ready.
      if (early_cells && generated < total_packets) begin
        cur_packet = new_packet();
        cur_cell   = 0;
        free_cells -= cur_packet.len;
        live_copies += cur_packet.fanout;
        drive_cell();
      end
    end else begin
      if (cyc == reset_release) begin
        if (m_plane_valid !== '0 || m_leave_valid !== 1'b0 || m_req_valid !== 1'b0 ||
            m_disp_valid !== 1'b0 || m_voq_ready !== '0 || m_voq_cells !== '0) begin
          fail("outputs not idle in the first cycle after reset");
        end
      end
      if (cyc == reset_release + 16 && m_buf_ready !== 1'b1) begin
        fail("m_buf_ready low 16 cycles after reset");
      end
      if (m_buf_ready !== 1'b1 && s_cell_ready !== 1'b0) begin
        fail("cell accepted before m_buf_ready");
      end
      if (m_buf_ready !== 1'b1 && s_cell_valid) begin
        cov_early_offer++;
      end
      check_outputs();
      check_credit_window();
      apply_events();
      drive_inputs();
    end
    cyc++;
  end

  // Forced bit flips last one cycle, from just after one edge to just after the next.
  // The cell force reads its own copy of the flip, because the main loop sets the
  // flip of the next read on the clock edge that samples this one.
  bit cell_forced = 1'b0;
  logic [CODE_W-1:0] cell_flip;
  int table_forced = -1;

  always @(posedge clk) begin
    #1;
    if (cell_forced) begin
      release dut.u_cell_store.g_bank[0].u_ram.rdata;
      release dut.u_cell_store.g_bank[1].u_ram.rdata;
      cell_forced = 1'b0;
    end
    if (inject_request) begin
      cell_flip = inject_flip;
      force dut.u_cell_store.g_bank[0].u_ram.rdata =
          dut.u_cell_store.g_bank[0].u_ram.g_macros.row_rdata[CODE_W-1:0] ^ cell_flip;
      force dut.u_cell_store.g_bank[1].u_ram.rdata =
          dut.u_cell_store.g_bank[1].u_ram.g_macros.row_rdata[CODE_W-1:0] ^ cell_flip;
      cell_forced = 1'b1;
      inject_request = 1'b0;
    end
`ifndef LPPS_LAYOUT
    case (table_forced)
      0: release dut.u_cell_store.u_link_ram.g_ecc.read_code;
      1: release dut.u_request.u_link_ram.g_ecc.read_code;
      2: release dut.u_voq.u_link_ram.g_ecc.read_code;
      default: ;
    endcase
    table_forced = -1;
    if (rst_n && table_ecc_period != 0 && $urandom_range(table_ecc_period - 1, 0) == 0) begin
      int flip_bit;
      int width;
      bit reading;
      flip_bit = $urandom_range(9, 0);
      table_flip = 64'd1 << flip_bit;
      table_forced = $urandom_range(2, 0);
      case (table_forced)
        0: begin
          force dut.u_cell_store.u_link_ram.g_ecc.read_code =
              dut.u_cell_store.u_link_ram.g_ecc.u_ram.g_macros.row_rdata ^ table_flip;
          reading = dut.u_cell_store.u_link_ram.g_ecc.read_done_reg;
          width   = $bits(dut.u_cell_store.u_link_ram.wr_data);
        end
        1: begin
          force dut.u_request.u_link_ram.g_ecc.read_code =
              dut.u_request.u_link_ram.g_ecc.u_ram.g_macros.row_rdata ^ table_flip;
          reading = dut.u_request.u_link_ram.g_ecc.read_done_reg;
          width   = $bits(dut.u_request.u_link_ram.wr_data);
        end
        default: begin
          force dut.u_voq.u_link_ram.g_ecc.read_code =
              dut.u_voq.u_link_ram.g_ecc.u_ram.g_macros.row_rdata ^ table_flip;
          reading = dut.u_voq.u_link_ram.g_ecc.read_done_reg;
          width   = $bits(dut.u_voq.u_link_ram.wr_data);
        end
      endcase
      if (reading) begin
        cov_table_errors++;
        report_expect.push_back('{cyc + 2, `LPPS_ERR_TABLE_CORR, link_addr_seen[table_forced],
                                table_syndrome(flip_bit, width), LINK_TABLE_CODE[table_forced]});
      end
    end
`endif
  end

  // Reset in mid-traffic
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && reset_period != 0 && cyc > reset_release + 100 && generated < total_packets / 2 &&
          $urandom_range(
              reset_period - 1, 0
          ) == 0) begin
        cov_resets++;
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
  end

  function automatic bit all_done();
    if (generated < total_packets || cur_packet != null || next_packet != null || offer_q.size() != 0 ||
        disp_new != null || disp_old != null || s_disp_valid || append_packet != null ||
        leave_expect.size() != 0) begin
      return 1'b0;
    end
    for (int voq = 0; voq < NUM_VOQS; voq++) begin
      if (voq_q[voq].size() != 0) begin
        return 1'b0;
      end
    end
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (plane_expect[plane].size() != 0) begin
        return 1'b0;
      end
    end
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (req_q[flow].size() != 0 || grant_at[flow].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic require(string name, int seen, int needed);
    $display("coverage %s: %0d", name, seen);
    if (seen < needed) begin
      fail($sformatf("%s seen %0d times, needed %0d", name, seen, needed));
    end
  endtask

  task automatic final_checks();
    if (m_voq_cells !== '0 || m_voq_ready !== '0) begin
      fail("VOQs not empty at the end");
    end
    if (free_cells != IBUF_CELLS) begin
      fail($sformatf("%0d cells not returned", IBUF_CELLS - free_cells));
    end
    if (dut.u_cell_store.g_bank[0].u_pool.free_count !== IBUF_CELLS / 2 ||
        dut.u_cell_store.g_bank[1].u_pool.free_count !== IBUF_CELLS / 2) begin
      fail("bank free counts not back to full");
    end
    if (dut.u_write.u_desc_pool.free_count !== IBUF_CELLS) begin
      fail("descriptor pool not back to full");
    end
    if (cov_cell_corr != cov_singles || cov_cell_uncorr != cov_doubles) begin
      fail($sformatf(
           "cell store reports %0d/%0d, injected %0d/%0d",
           cov_cell_corr,
           cov_cell_uncorr,
           cov_singles,
           cov_doubles
           ));
    end
    if (cov_table_corr != cov_table_errors) begin
      fail($sformatf(
           "side-table corrections %0d, injected into reads %0d", cov_table_corr, cov_table_errors
           ));
    end
    if (live_copies != 0 || offer_q.size() != 0) begin
      fail($sformatf("%0d copies and %0d packets still in the model", live_copies, offer_q.size()));
    end
  endtask

  // Scenario setup and end of test
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    total_packets = (IBUF_CELLS > 256) ? 3000 : 1500;
    max_cycles = 200000;
    cell_gap_pct = 10;
    disp_stall_pct = 5;
    disp_hold_period = 0;
    disp_hold_length = 0;
    grant_delay_min = 0;
    grant_delay_max = 8;
    grant_hold_period = 0;
    grant_hold_length = 0;
    sched_idle_pct = 5;
    credit_delay_max = 4;
    one_flow = 1'b0;
    single_cells = 1'b0;
    slot_rule = 1'b0;
    early_cells = 1'b0;
    ecc_period = 0;
    table_ecc_period = 0;
    reset_period = 0;
    mcast_pct = 0;
    fanout_max = 4;
    hold_head = 1'b0;
    block_grants = 1'b0;

    case (test_name)
      "random": ;
      "mcast": begin
        mcast_pct  = 40;
        fanout_max = NUM_PORTS;
      end
      "mcast_same": begin
        // Copies of one cell on consecutive planes read it in consecutive cycles
        mcast_pct = 100;
        fanout_max = 3;
        single_cells = 1'b1;
        slot_rule = 1'b1;
        cell_gap_pct = 30;
        disp_stall_pct = 0;
        grant_delay_max = 1;
        sched_idle_pct = 0;
        credit_delay_max = 0;
      end
      "bank": begin
        single_cells = 1'b1;
        cell_gap_pct = 0;
        sched_idle_pct = 0;
        disp_stall_pct = 0;
        grant_delay_max = 4;
        // Hold grants long enough to fill the buffer, then run near full
        grant_hold_length = IBUF_CELLS + 150;
        grant_hold_period = grant_hold_length + 800;
        total_packets = (IBUF_CELLS > 256) ? 4 * IBUF_CELLS : 6000;
      end
      "busy": begin
        cell_gap_pct = 0;
        sched_idle_pct = 0;
        disp_stall_pct = 2;
        grant_delay_max = 30;
        grant_hold_length = IBUF_CELLS + 200;
        grant_hold_period = 2 * grant_hold_length;
      end
      "voq_same": begin
        one_flow = 1'b1;
        single_cells = 1'b1;
        slot_rule = 1'b1;
        cell_gap_pct = 30;
        disp_stall_pct = 0;
        grant_delay_max = 1;
        sched_idle_pct = 0;
        credit_delay_max = 0;
        total_packets = 3000;
      end
      "grant_same": begin
        one_flow = 1'b1;
        single_cells = 1'b1;
        cell_gap_pct = 0;
        disp_stall_pct = 0;
        grant_delay_max = 2;
        grant_hold_period = 500;
        grant_hold_length = 40;
        sched_idle_pct = 0;
        credit_delay_max = 0;
        total_packets = 4500;
      end
      "seq_half": begin
        // One flow, its first copy held on plane 0 until 2048 grants have passed it
        one_flow = 1'b1;
        single_cells = 1'b1;
        hold_head = 1'b1;
        total_packets = `LPPS_SEQ_HALF;
      end
      "seq_ungranted": begin
        // Fill the buffer with one flow before its first grant, then drain it with more behind
        one_flow = 1'b1;
        single_cells = 1'b1;
        block_grants = 1'b1;
        total_packets = 3000;
      end
      "disp_hold": begin
        cell_gap_pct = 0;
        disp_hold_period = 1500;
        disp_hold_length = 400;
      end
      "ecc": begin
        total_packets = (IBUF_CELLS > 256) ? 2000 : 1500;
        ecc_period = 20;
        table_ecc_period = (IBUF_CELLS > 256) ? 8 : 0;
        mcast_pct = 20;
      end
      "reset": begin
        reset_period = 3000;
        early_cells = 1'b1;
        mcast_pct = 20;
      end
      default:  $fatal(1, "unknown test %s", test_name);
    endcase
    void'($value$plusargs("PACKETS=%d", total_packets));
    held_voq = voq_index(0, 1, 2);
    holding = hold_head;
    grants_blocked = block_grants;
    if (block_grants && IBUF_CELLS < `LPPS_SEQ_HALF) begin
      $fatal(1, "test %s needs a buffer of %0d cells", test_name, `LPPS_SEQ_HALF);
    end
`ifdef LPPS_NO_MCAST
    mcast_pct = 0;
`endif

    cyc = 0;
    errors = 0;
    generated = 0;
    delivered_cells = 0;
    next_packet = null;
    reset_release = 0;
    idle_inputs();
    reset_model();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (!all_done()) begin
      @(posedge clk);
      if (cyc > max_cycles) begin
        $display("TEST FAILED: watchdog at cycle %0d, %0d of %0d packets generated", cyc,
                 generated, total_packets);
        $fatal(1, "watchdog");
      end
    end
    repeat (8) @(posedge clk);
    final_checks();

    $display("test %s: %0d packets, %0d cells sent, %0d cycles", test_name, total_packets,
             delivered_cells, cyc);
    require("read and write in one cycle", cov_rw_cycles, 100);
    require("plane busy", cov_busy_checks, 100);
    if (mcast_pct != 0) begin
      require("multicast packets", cov_mcast_packets, 100);
      require("multicast copies", cov_mcast_copies, 200);
      require("cells kept for later copies", cov_split_free, 100);
    end
    case (test_name)
      "random": require("unloaded requests", cov_unloaded, 20);
      "mcast": require("copies to every output", cov_full_fanout, 5);
      "mcast_same": require("one cell read in consecutive cycles", cov_count_bypass, 20);
      "bank": begin
        require("writes waiting for a bank", cov_bank_wait, 100);
        require("cells held back", cov_backpressure, 1);
        require("free then reallocate", cov_realloc, 50);
      end
      "busy": begin
        require("writes waiting for a bank", cov_bank_wait, 1);
        require("ready VOQs without a crosspoint credit", cov_ready_wait, 100);
      end
      "voq_same": begin
        require("unloaded requests", cov_unloaded, 20);
        require("enqueue and dequeue one VOQ", cov_same_voq, 100);
        require("same with last cell", cov_same_voq_last, 20);
      end
      "grant_same": begin
        require("request and grant one flow", cov_req_grant, 100);
        require("requests at the limit", cov_req_limit, 10);
        require("sequence wrap", cov_seq_wrap, 1);
      end
      "seq_half": begin
        require("held head ready after its grant", cov_held_ready, 1000);
        require("held head at 2048 grants", cov_held_half, 16);
      end
      "seq_ungranted": require("ungranted copies queued", cov_ungranted_max, `LPPS_SEQ_HALF);
      "disp_hold": require("packets waiting in the offer memory", cov_offer_depth, 20);
      "ecc": begin
        require("single-bit errors", cov_singles, 10);
        require("double-bit errors", cov_doubles, 10);
        require("cell errors logged", cov_cell_reports, 10);
        if (IBUF_CELLS > 256) begin
          require("side-table errors on reads", cov_table_errors, 10);
          require("side-table errors logged", cov_table_reports, 5);
        end
      end
      "reset": begin
        require("resets", cov_resets, 1);
        require("cells offered before m_buf_ready", cov_early_offer, 2);
      end
      default: ;
    endcase

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
