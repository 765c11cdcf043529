// Testbench of the egress pair, fed from four plane streams
`include "lpps_defs.vh"

// One packet copy as the planes carry it to this output
class egress_packet;
  int unsigned         id;
  int                  src;
  int                  cls;
  int                  seq;
  int                  plane;
  int                  len;
  bit          [  5:0] bcnt;
  bit                  hdr_err         [];
  bit          [511:0] data            [];
  bit                  ecc_double;
  int                  last_beat_cycle;
  longint              first_out_cycle;
  bit                  delivered;
  int                  cut_beats;

  function new(int unsigned id, int src, int cls, int len, int bcnt, int err_rate);
    this.id    = id;
    this.src   = src;
    this.cls   = cls;
    this.len   = len;
    this.bcnt  = bcnt[5:0];
    ecc_double = 1'b0;
    delivered  = 1'b0;
    cut_beats  = 0;
    hdr_err    = new[len];
    data       = new[len];
    foreach (data[c]) begin
      for (int word = 0; word < 16; word++) data[c][word*32+:32] = $urandom;
      hdr_err[c] = ($urandom_range(999) < err_rate);
    end
  endfunction

  function bit errored();
    errored = ecc_double;
    foreach (hdr_err[c]) errored |= hdr_err[c];
  endfunction
endclass

// A memory error the output buffer must report when it reads the word back
class ecc_report;
  int kind;
  int address;
  int syndrome;
  int table_code;
  bit optional;
  string memory;

  function new(int kind, int address, int syndrome, int table_code, bit optional, string memory);
    this.kind       = kind;
    this.address    = address;
    this.syndrome   = syndrome;
    this.table_code = table_code;
    this.optional   = optional;
    this.memory     = memory;
  endfunction
endclass

module tb_lpps_egress;

  localparam int NP = `LPPS_NUM_PORTS;
  localparam int NK = `LPPS_NUM_PLANES;
  localparam int BEATS = `LPPS_BEATS_PER_CELL;
  localparam int NC = `LPPS_NUM_CLASSES;
  localparam int NF = NP * NC;
  localparam int EBUF = `LPPS_EBUF_CELLS;
  localparam int LMAX = `LPPS_LMAX;
  localparam int AW = $clog2(EBUF);
  localparam int BEAT_W = `LPPS_BEAT_W;
  localparam int HDR_W = `LPPS_HDR_W;
  localparam int CELL_W = `LPPS_CELL_W;
  localparam int CODE_W = `LPPS_CELL_CODE_W;
  localparam int WEIGHT_W = `LPPS_WEIGHT_W;
  localparam int PORT_INDEX = 3;
`ifdef LPPS_NO_FLOWSTATS
  localparam bit HAS_FLOWSTATS = 0;
`else
  localparam bit HAS_FLOWSTATS = 1;
`endif
  localparam longint PKTS_MAX = 64'hFFFF_FFFF;
  localparam longint BYTES_MAX = 64'hFFFF_FFFF_FFFF;

  // Packets picked before XOFF that may still start: two queued for readout
  // and five single cells in the output FIFO or on their way to it.
  localparam int XOFF_SLACK = 7;

  // Unloaded cycles from the last beat of a single-cell packet to its first beat out
  localparam int LATENCY_LIMIT = 9;

  // Settings
  string                      test_name;
  int                         planes_used;
  int                         packets_per_class;
  int                         len_max;
  int                         ready_pct;
  int                         err_rate;
  int                         ecc_rate;
  int                         idle_pct;
  int                         srcs_used;
  int                         classes_used;
  int                         plane_policy_rr;
  int                         pool_cells;
  int                         max_cycles;
  int                         weight            [NC];
  int                         weight_unit;
  int                         window;
  int                         stall_cycles;
  int                         table_ecc_rate;
  int                         stat_preload;

  // Clock, reset and cycle count
  logic                       clk;
  logic                       rst_n;
  longint                     cycle;
  logic   [`LPPS_PHASE_W-1:0] slot_phase;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  lpps_slot_phase u_slot_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_phase(slot_phase)
  );

  // Plane ports
  logic                 plane_valid[NK];
  logic                 plane_sop  [NK];
  logic [   BEAT_W-1:0] plane_data [NK];
  logic [    HDR_W-1:0] plane_hdr  [NK];
  logic [       NK-1:0] s_valid;
  logic [       NK-1:0] s_sop;
  logic [NK*BEAT_W-1:0] s_data;
  logic [ NK*HDR_W-1:0] s_hdr;

  for (genvar p = 0; p < NK; p++) begin : g_plane_bus
    assign s_valid[p]               = plane_valid[p];
    assign s_sop[p]                 = plane_sop[p];
    assign s_data[p*BEAT_W+:BEAT_W] = plane_data[p];
    assign s_hdr[p*HDR_W+:HDR_W]    = plane_hdr[p];
  end

  // Between the two units
  logic                          done_valid;
  logic [     `LPPS_PLANE_W-1:0] done_plane;
  logic [      `LPPS_PORT_W-1:0] done_src;
  logic [     `LPPS_CLASS_W-1:0] done_class;
  logic [       `LPPS_SEQ_W-1:0] done_seq;
  logic [                AW-1:0] done_head;
  logic [       `LPPS_LEN_W-1:0] done_len;
  logic [      `LPPS_BCNT_W-1:0] done_bcnt;
  logic                          done_err;
  logic                          rd_valid;
  logic [                   1:0] rd_ready;
  logic                          rd_first;
  logic [                AW-1:0] rd_addr;
  logic                          rd_next_bank;
  logic                          rd_data_valid;
  logic [            CELL_W-1:0] rd_data;
  logic                          rd_data_err;
  logic                          rd_link_err;
  logic                          ebuf_stop;

  // Egress port
  logic                          m_axis_tvalid;
  logic                          m_axis_tready;
  logic [            CELL_W-1:0] m_axis_tdata;
  logic [      `LPPS_KEEP_W-1:0] m_axis_tkeep;
  logic                          m_axis_tlast;
  logic [ `LPPS_TUSER_OUT_W-1:0] m_axis_tuser;
  logic [                NC-1:0] xoff;
  logic [       NC*WEIGHT_W-1:0] cfg_weight;
  logic                          ret_valid;
  logic [     `LPPS_CLASS_W-1:0] ret_class;
  logic [     `LPPS_PLANE_W-1:0] ret_plane;

  // Reports of the output buffer
  logic [                NK-1:0] plane_busy;
  logic [                   1:0] ecc_corr;
  logic [                   1:0] ecc_uncorr;
  logic                          ecc_log_valid;
  logic [  `LPPS_ERR_KIND_W-1:0] ecc_log_kind;
  logic [  `LPPS_ERR_ADDR_W-1:0] ecc_log_addr;
  logic [   `LPPS_ERR_SYN_W-1:0] ecc_log_syndrome;
  logic [ `LPPS_ERR_TABLE_W-1:0] ecc_log_table;

  // Reports of the resequencer's packet links
  logic                          link_corr;
  logic                          link_uncorr;
  logic                          link_log_valid;
  logic [  `LPPS_ERR_ADDR_W-1:0] link_log_addr;
  logic [   `LPPS_ERR_SYN_W-1:0] link_log_syndrome;

  // Flow statistics
  logic [      `LPPS_PORT_W-1:0] stat_input;
  logic [     `LPPS_CLASS_W-1:0] stat_class;
  logic [ `LPPS_STAT_PKTS_W-1:0] stat_pkts;
  logic [`LPPS_STAT_BYTES_W-1:0] stat_bytes;

  lpps_reasm #(
      .NUM_PORTS  (NP),
      .NUM_PLANES (NK),
      .NUM_CLASSES(NC),
      .EBUF_CELLS (EBUF),
      .PORT_INDEX (PORT_INDEX)
  ) u_reasm (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_phase        (slot_phase),
      .s_valid           (s_valid),
      .s_sop             (s_sop),
      .s_data            (s_data),
      .s_hdr             (s_hdr),
      .m_done_valid      (done_valid),
      .m_done_plane      (done_plane),
      .m_done_src        (done_src),
      .m_done_class      (done_class),
      .m_done_seq        (done_seq),
      .m_done_head       (done_head),
      .m_done_len        (done_len),
      .m_done_bcnt       (done_bcnt),
      .m_done_err        (done_err),
      .s_rd_valid        (rd_valid),
      .s_rd_ready        (rd_ready),
      .s_rd_first        (rd_first),
      .s_rd_addr         (rd_addr),
      .m_rd_next_bank    (rd_next_bank),
      .m_rd_data_valid   (rd_data_valid),
      .m_rd_data         (rd_data),
      .m_rd_data_err     (rd_data_err),
      .m_rd_link_err     (rd_link_err),
      .m_stop            (ebuf_stop),
      .m_plane_busy      (plane_busy),
      .m_ecc_corr        (ecc_corr),
      .m_ecc_uncorr      (ecc_uncorr),
      .m_ecc_log_valid   (ecc_log_valid),
      .m_ecc_log_kind    (ecc_log_kind),
      .m_ecc_log_addr    (ecc_log_addr),
      .m_ecc_log_syndrome(ecc_log_syndrome),
      .m_ecc_log_table   (ecc_log_table)
  );

  lpps_reseq #(
      .NUM_PORTS  (NP),
      .NUM_PLANES (NK),
      .NUM_CLASSES(NC),
      .EBUF_CELLS (EBUF),
      .PORT_INDEX (PORT_INDEX)
  ) u_reseq (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_weight        (cfg_weight),
      .s_done_valid      (done_valid),
      .s_done_plane      (done_plane),
      .s_done_src        (done_src),
      .s_done_class      (done_class),
      .s_done_seq        (done_seq),
      .s_done_head       (done_head),
      .s_done_len        (done_len),
      .s_done_bcnt       (done_bcnt),
      .s_done_err        (done_err),
      .m_rd_valid        (rd_valid),
      .m_rd_ready        (rd_ready),
      .m_rd_first        (rd_first),
      .m_rd_addr         (rd_addr),
      .s_rd_next_bank    (rd_next_bank),
      .s_rd_data_valid   (rd_data_valid),
      .s_rd_data         (rd_data),
      .s_rd_data_err     (rd_data_err),
      .s_rd_link_err     (rd_link_err),
      .s_stop            (ebuf_stop),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tkeep      (m_axis_tkeep),
      .m_axis_tlast      (m_axis_tlast),
      .m_axis_tuser      (m_axis_tuser),
      .s_xoff            (xoff),
      .m_ret_valid       (ret_valid),
      .m_ret_class       (ret_class),
      .m_ret_plane       (ret_plane),
      .s_stat_input      (stat_input),
      .s_stat_class      (stat_class),
      .m_stat_pkts       (stat_pkts),
      .m_stat_bytes      (stat_bytes),
      .m_ecc_corr        (link_corr),
      .m_ecc_uncorr      (link_uncorr),
      .m_ecc_log_valid   (link_log_valid),
      .m_ecc_log_addr    (link_log_addr),
      .m_ecc_log_syndrome(link_log_syndrome)
  );

  // Model state
  egress_packet plane_queue        [NK] [NF] [$];
  int           plane_cell         [NK] [NF];
  egress_packet expected           [NF] [ $];
  int           next_seq           [NF];
  int           next_plane         [NF];
  int           pool_used          [NC];
  int           generated          [NC];
  int           generated_cells    [NC] [NK];
  int           returned_cells     [NC] [NK];
  int unsigned  next_id;
  int           packets_sent;
  bit           generating;
  int           errors;

  // Delivery state
  egress_packet current;
  egress_packet stat_pending;
  int           current_beat;
  int           delivered;
  int           window_cells       [NC];
  bit           measuring;
  bit           bcnt_seen          [64];
  int           errored_seen;
  int           ecc_double_done;

  // XOFF bookkeeping
  bit           xoff_held          [NC];
  int           starts_in_xoff     [NC];
  int           xoff_episodes;
  int           max_starts_in_xoff;
  egress_packet caught_packet;

  // Cycle in which the beat now on the port was first offered
  longint       offer_cycle;
  bit           offer_waiting;

  int           read_yields;

  // Back-to-back run
  int           run_length;
  int           best_run;
  longint       last_beat_cycle;

  function automatic int flow_of(int src, int cls);
    return cls * NP + src;
  endfunction

  function automatic logic [HDR_W-1:0] cell_header(egress_packet pkt, int index);
    logic [HDR_W-1:0] hdr;
    hdr                  = '0;
    hdr[`LPPS_HDR_DEST]  = PORT_INDEX;
    hdr[`LPPS_HDR_SRC]   = pkt.src;
    hdr[`LPPS_HDR_CLASS] = pkt.cls;
    hdr[`LPPS_HDR_SEQ]   = pkt.seq;
    hdr[`LPPS_HDR_FIRST] = (index == 0);
    hdr[`LPPS_HDR_LAST]  = (index == pkt.len - 1);
    hdr[`LPPS_HDR_LEN]   = pkt.len;
    hdr[`LPPS_HDR_BCNT]  = pkt.bcnt;
    hdr[`LPPS_HDR_ERR]   = pkt.hdr_err[index];
    return hdr;
  endfunction

  function automatic logic [63:0] keep_of(int bcnt);
    logic [63:0] keep;
    for (int b = 0; b < 64; b++) keep[b] = (b <= bcnt);
    return keep;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endtask

  // Generation: one process per class, reserving pool space in sequence order
  task automatic queue_packet(int src, int cls, int len, int plane);
    egress_packet pkt;
    int flow;
    pkt = new(next_id, src, cls, len, $urandom_range(63), err_rate);
    next_id++;
    while (pool_used[cls] + len > pool_cells) @(negedge clk);
    pool_used[cls] += len;
    flow = flow_of(src, cls);
    pkt.plane = plane;
    pkt.seq = next_seq[flow];
    next_seq[flow] = (next_seq[flow] + 1) % 4096;
    expected[flow].push_back(pkt);
    plane_queue[plane][flow].push_back(pkt);
    generated[cls]++;
    generated_cells[cls][plane] += len;
  endtask

  task automatic generate_class(int cls);
    int src;
    int flow;
    int plane;
    while (generating && (generated[cls] < packets_per_class)) begin
      src  = $urandom_range(srcs_used - 1);
      flow = flow_of(src, cls);
      if (plane_policy_rr != 0) begin
        plane            = next_plane[flow];
        next_plane[flow] = (next_plane[flow] + 1) % planes_used;
      end else begin
        plane = $urandom_range(planes_used - 1);
      end
      queue_packet(src, cls, $urandom_range(len_max, 1), plane);
      @(negedge clk);
    end
  endtask

  // Rounds of three packets of flow (0, cls) on an idle flow: E on plane
  // late_plane, then E + 1 of one cell and E + 2 on plane early_plane. E + 1
  // waits in its list for E, and E + 2 completes on the same plane at some
  // distance, so over the rounds its append meets the pop of E + 1, the last
  // entry of that list, in one cycle.
  int wb1_hits;

  task automatic generate_wb1(int cls);
    int late_plane;
    int early_plane;
    int flow;
    flow = flow_of(0, cls);
    while (generated[cls] < packets_per_class) begin
      while (expected[flow].size() != 0) @(negedge clk);
      late_plane  = $urandom_range(planes_used - 1);
      early_plane = (late_plane + $urandom_range(planes_used - 1, 1)) % planes_used;
      queue_packet(0, cls, $urandom_range(len_max, 2), late_plane);
      queue_packet(0, cls, 1, early_plane);
      queue_packet(0, cls, $urandom_range(len_max, 1), early_plane);
      @(negedge clk);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && u_reseq.u_lists.s_done_valid &&
        u_reseq.u_lists.pop_hot[u_reseq.u_lists.done_context] &&
        !u_reseq.u_lists.ctx_more[u_reseq.u_lists.done_context]) begin
      wb1_hits++;
    end
  end

  // Memory errors are put into the code word of a cell in its write cycle,
  // the cycle after its last beat. The write cycles of the planes never overlap,
  // so one request at a time is pending.
  int                        inject_kind;
  longint                    inject_cycle;
  egress_packet              inject_pkt;
  int                        inject_index;
  logic         [CODE_W-1:0] inject_code;
  int                        forced_kind;
  int                        forced_syndrome;
  bit                        forced_pending;

  // Reports still expected, and cycles where several reports met in one log
  ecc_report                 expected_reports [$];
  int                        merged_reports;
  int                        reports_seen     [4];
  int                        table_injections;

  // Syndrome of flipped code bits in the extended Hamming code of the RTL's
  // encoder: data bits fill the positions that are not powers of two, check
  // bit k is at position 2^k and the parity bit at position 0. The top
  // syndrome bit is the parity error.
  function automatic int code_position(int code_bit, int data_w, int ecc_w);
    int data_bit;
    if (code_bit == data_w + ecc_w - 1) return 0;
    if (code_bit >= data_w) return 1 << (code_bit - data_w);
    data_bit = 0;
    for (int position = 3;; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (data_bit == code_bit) return position;
        data_bit++;
      end
    end
  endfunction

  function automatic int flip_syndrome(int first_bit, int second_bit, int data_w, int ecc_w);
    if (second_bit < 0) return (1 << (ecc_w - 1)) | code_position(first_bit, data_w, ecc_w);
    return code_position(first_bit, data_w, ecc_w) ^ code_position(second_bit, data_w, ecc_w);
  endfunction

  initial begin
    int first_bit;
    int second_bit;
    bit forced;
    inject_kind    = 0;
    forced         = 1'b0;
    forced_pending = 1'b0;
    forever begin
      @(negedge clk);
      if (forced) begin
        release u_reasm.write_code;
        forced = 1'b0;
      end
      if ((inject_kind != 0) && (inject_cycle == cycle)) begin
        first_bit   = $urandom_range(CODE_W - 1);
        second_bit  = (first_bit + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
        inject_code = u_reasm.write_code;
        inject_code[first_bit] ^= 1'b1;
        if (inject_kind == 2) begin
          // An uncorrectable cell leaves the egress as it was stored
          inject_code[second_bit] ^= 1'b1;
          if (first_bit < CELL_W) inject_pkt.data[inject_index][first_bit] ^= 1'b1;
          if (second_bit < CELL_W) inject_pkt.data[inject_index][second_bit] ^= 1'b1;
          inject_pkt.ecc_double = 1'b1;
          forced_kind = `LPPS_ERR_CELL_UNCORR;
          forced_syndrome = flip_syndrome(first_bit, second_bit, CELL_W, CODE_W - CELL_W);
        end else begin
          forced_kind = `LPPS_ERR_CELL_CORR;
          forced_syndrome = flip_syndrome(first_bit, -1, CELL_W, CODE_W - CELL_W);
        end
        force u_reasm.write_code = inject_code;
        forced         = 1'b1;
        forced_pending = 1'b1;
        inject_kind    = 0;
      end
    end
  end

  // The cell's address is known at the write
  always @(posedge clk) begin
    ecc_report report;
    if (forced_pending) begin
      if (!u_reasm.write_valid) fail("memory error put into a cycle with no cell write");
      report = new(
          forced_kind,
          int'(u_reasm.write_addr),
          forced_syndrome,
          `LPPS_TABLE_NONE,
          1'b0,
          "cell store"
      );
      expected_reports.push_back(report);
      forced_pending = 1'b0;
    end
  end

  // The table_double run puts one double error into the data bits of one
  // output buffer table (table_double=context, link or ring) once
  // table_after packets have left. The output must report it, stop, and let
  // through only whole packets, or one packet cut at a failed cell link.
  string  table_double;
  int     table_after;
  bit     table_double_armed;
  longint table_double_cycle;
  int     table_double_addr;
  longint table_read_cycle;
  bit     table_stopped;
  longint table_stop_cycle;
  int     starts_after_read;
  int     starts_after_table_stop;
  int     cut_packets;

  // Packets chosen before the failing word is read that may still start:
  // four cells in the output FIFO or on their way, two packets queued for
  // readout and three picks made before the stop reaches the scheduler
  localparam int TABLE_STOP_SLACK = 9;

`ifndef LPPS_LAYOUT
  // Side tables carry SECDED in the full build only. Random errors are
  // single flips, which are corrected, and the table_double run adds its one
  // double error in two data bits. Words of the free rings are only read once
  // the bank has handed out every cell that was never used, so the reports of
  // their single flips may not come.
  task automatic table_flip(input int code_w, input int data_w, input bit double,
                            output int first_bit, output int second_bit, output int kind);
    if (double) begin
      kind       = `LPPS_ERR_TABLE_UNCORR;
      first_bit  = $urandom_range(data_w - 1);
      second_bit = (first_bit + 1 + $urandom_range(data_w - 2)) % data_w;
    end else begin
      kind       = `LPPS_ERR_TABLE_CORR;
      first_bit  = $urandom_range(code_w - 1);
      second_bit = -1;
    end
  endtask

  `define TB_TABLE_INJECT(NAME, TABLE, WRITE, ADDRESS, CODE, OPTIONAL)                        \
  initial begin : g_inject_``NAME                                                            \
    int first_bit;                                                                           \
    int second_bit;                                                                          \
    int kind;                                                                                \
    int code_w;                                                                              \
    int data_w;                                                                              \
    bit forced;                                                                              \
    bit double;                                                                              \
    ecc_report report;                                                                       \
    logic [63:0] code;                                                                       \
    code_w = $bits(TABLE.g_ecc.write_code);                                                  \
    data_w = $bits(TABLE.wr_data);                                                           \
    code = '0;                                                                               \
    forced = 1'b0;                                                                           \
    forever begin                                                                            \
      @(negedge clk);                                                                        \
      if (forced) begin                                                                      \
        release TABLE.g_ecc.write_code;                                                      \
        forced = 1'b0;                                                                       \
      end                                                                                    \
      double = table_double_armed && (table_double == `"NAME`");                             \
      if (rst_n && generating && WRITE && (double || ($urandom_range(999) < table_ecc_rate)))  \
      begin                                                                                  \
        table_flip(code_w, data_w, double, first_bit, second_bit, kind);                     \
        if (double) begin                                                                    \
          table_double_armed = 1'b0;                                                         \
          table_double_cycle = cycle;                                                        \
          table_double_addr  = int'(ADDRESS);                                                \
        end                                                                                  \
        code = TABLE.g_ecc.write_code;                                                       \
        code[first_bit] ^= 1'b1;                                                             \
        if (second_bit >= 0) code[second_bit] ^= 1'b1;                                       \
        force TABLE.g_ecc.write_code = code;                                                 \
        forced = 1'b1;                                                                       \
        table_injections++;                                                                  \
        report = new(kind, int'(ADDRESS), flip_syndrome(first_bit, second_bit, data_w,       \
                                                        code_w - data_w), CODE,               \
                     OPTIONAL && !double,                                                    \
                     `"NAME`");                                                              \
        expected_reports.push_back(report);                                                  \
      end                                                                                    \
    end                                                                                      \
  end

  `TB_TABLE_INJECT(context, u_reasm.u_context, u_reasm.context_wr_valid_reg,
                   u_reasm.context_wr_addr_reg, `LPPS_TABLE_CONTEXT, 1'b0)
  `TB_TABLE_INJECT(link, u_reasm.u_link, u_reasm.link_wr_valid_reg, u_reasm.link_wr_addr_reg,
                   `LPPS_TABLE_EGRESS_LINK, 1'b0)
  `TB_TABLE_INJECT(ring0, u_reasm.g_bank[0].u_free.u_ring, u_reasm.g_bank[0].u_free.push_valid_reg,
                   u_reasm.g_bank[0].u_free.ring_write_reg, `LPPS_TABLE_EGRESS_FREE, 1'b1)
  `TB_TABLE_INJECT(ring1, u_reasm.g_bank[1].u_free.u_ring, u_reasm.g_bank[1].u_free.push_valid_reg,
                   u_reasm.g_bank[1].u_free.ring_write_reg, `LPPS_TABLE_EGRESS_FREE, 1'b1)
  `undef TB_TABLE_INJECT

  // First read of the corrupted word after the double error was put in
  always @(posedge clk) begin
    if ((table_double_cycle != 0) && (table_read_cycle == 0) && (cycle > table_double_cycle)) begin
      case (table_double)
        "context":
        if (u_reasm.u_context.rd_en && (int'(u_reasm.u_context.rd_addr) == table_double_addr))
          table_read_cycle = cycle;
        "link":
        if (u_reasm.u_link.rd_en && (int'(u_reasm.u_link.rd_addr) == table_double_addr))
          table_read_cycle = cycle;
        "ring0":
        if (u_reasm.g_bank[0].u_free.u_ring.rd_en &&
            (int'(u_reasm.g_bank[0].u_free.u_ring.rd_addr) == table_double_addr))
          table_read_cycle = cycle;
        "ring1":
        if (u_reasm.g_bank[1].u_free.u_ring.rd_en &&
            (int'(u_reasm.g_bank[1].u_free.u_ring.rd_addr) == table_double_addr))
          table_read_cycle = cycle;
        default: ;
      endcase
    end
  end
`endif

  // The resequencer's packet links carry SECDED in every build. A single
  // error anywhere in a word is corrected and traffic goes on. The
  // link_double run puts one double error into a word that will be read,
  // after which the output must report it and start no further packet.
  ecc_report link_reports      [$];
  int        link_injections;
  int        link_reports_seen [4];
  int        link_after;
  bit        link_double_armed;
  longint    link_double_cycle;
  bit        link_stopped;
  longint    link_stop_cycle;
  int        starts_after_stop;

  initial begin : g_inject_packet_link
    int first_bit;
    int second_bit;
    int kind;
    int code_w;
    int data_w;
    bit forced;
    ecc_report report;
    logic [63:0] code;
    code_w = $bits(u_reseq.u_lists.u_link.g_ecc.write_code);
    data_w = $bits(u_reseq.u_lists.u_link.wr_data);
    forced = 1'b0;
    forever begin
      @(negedge clk);
      if (forced) begin
        release u_reseq.u_lists.u_link.g_ecc.write_code;
        forced = 1'b0;
      end
      kind = -1;
      if (rst_n && generating && u_reseq.u_lists.u_link.wr_en) begin
        if (link_double_armed) begin
          kind              = `LPPS_ERR_TABLE_UNCORR;
          first_bit         = $urandom_range(code_w - 1);
          second_bit        = (first_bit + 1 + $urandom_range(code_w - 2)) % code_w;
          link_double_armed = 1'b0;
          link_double_cycle = cycle;
        end else if ((test_name != "link_double") && ($urandom_range(999) < table_ecc_rate)) begin
          kind       = `LPPS_ERR_TABLE_CORR;
          first_bit  = $urandom_range(code_w - 1);
          second_bit = -1;
        end
      end
      if (kind >= 0) begin
        code = u_reseq.u_lists.u_link.g_ecc.write_code;
        code[first_bit] ^= 1'b1;
        if (second_bit >= 0) code[second_bit] ^= 1'b1;
        force u_reseq.u_lists.u_link.g_ecc.write_code = code;
        forced = 1'b1;
        link_injections++;
        report = new(
            kind,
            int'(u_reseq.u_lists.u_link.wr_addr),
            flip_syndrome(
                first_bit, second_bit, data_w, code_w - data_w
            ),
            `LPPS_TABLE_PACKET_LINK,
            1'b0,
            "packet link"
        );
        link_reports.push_back(report);
      end
    end
  end

  always @(posedge clk) begin
    int kind;
    int found;
    if (rst_n) begin
      if ((link_log_valid !== (link_corr || link_uncorr)) || (link_corr && link_uncorr)) begin
        fail($sformatf(
             "packet link log valid %b with strobes %b %b", link_log_valid, link_uncorr, link_corr
             ));
      end
      if (link_log_valid === 1'b1) begin
        kind = link_uncorr ? `LPPS_ERR_TABLE_UNCORR : `LPPS_ERR_TABLE_CORR;
        link_reports_seen[kind]++;
        if (link_uncorr && !link_stopped) begin
          link_stopped    = 1'b1;
          link_stop_cycle = cycle;
        end
        found = -1;
        foreach (link_reports[index]) begin
          if ((found < 0) && (link_reports[index].kind == kind) &&
              (link_reports[index].address == int'(link_log_addr)) &&
              (link_reports[index].syndrome == int'(link_log_syndrome))) begin
            found = index;
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "packet link report of kind %0d at %0d with syndrome %h matches no injected error",
               kind,
               link_log_addr,
               link_log_syndrome
               ));
        end else begin
          link_reports.delete(found);
        end
      end
    end
  end

  // Reports against the expected list: the strobes agree with the log, and
  // the log names a word that was corrupted. One table strobe covers every
  // table, so the errors met in one log are counted at the ranking inputs.
  int errlog_events;

  always @(posedge clk) begin
    int expected_kind;
    int strobes;
    int found;
    if (rst_n) begin
      strobes = int'(ecc_corr[0]) + int'(ecc_corr[1]) + int'(ecc_uncorr[0]) + int'(ecc_uncorr[1]);
      if (ecc_log_valid !== (strobes != 0)) begin
        fail($sformatf("log valid %b with strobes %b %b", ecc_log_valid, ecc_uncorr, ecc_corr));
      end
      if (ecc_log_valid === 1'b1) begin
        expected_kind = ecc_uncorr[1] ? `LPPS_ERR_TABLE_UNCORR : ecc_uncorr[0] ?
            `LPPS_ERR_CELL_UNCORR : ecc_corr[1] ? `LPPS_ERR_TABLE_CORR : `LPPS_ERR_CELL_CORR;
        if (int'(ecc_log_kind) != expected_kind) begin
          fail($sformatf("log kind %0d with strobes %b %b", ecc_log_kind, ecc_uncorr, ecc_corr));
        end
        reports_seen[ecc_log_kind]++;
        if (ecc_uncorr[1] && !table_stopped) begin
          table_stopped    = 1'b1;
          table_stop_cycle = cycle;
        end
        merged_reports += errlog_events - 1;
        found = -1;
        foreach (expected_reports[index]) begin
          if ((found < 0) && (expected_reports[index].kind == int'(ecc_log_kind)) &&
              (expected_reports[index].address == int'(ecc_log_addr)) &&
              (expected_reports[index].syndrome == int'(ecc_log_syndrome)) &&
              (expected_reports[index].table_code == int'(ecc_log_table))) begin
            found = index;
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "report of kind %0d in table %0d at %0d with syndrome %h matches no injected error",
               ecc_log_kind,
               ecc_log_table,
               ecc_log_addr,
               ecc_log_syndrome
               ));
        end else begin
          expected_reports.delete(found);
        end
      end
    end
    errlog_events = $countones(
        {
          u_reasm.u_errlog.table_single | u_reasm.u_errlog.table_double,
          u_reasm.u_errlog.s_cell_corr || u_reasm.u_errlog.s_cell_uncorr
        }
    );
  end

  // One plane port: beat 0 of a cell in phase p + 5, the others behind it
  task automatic drive_plane(int p);
    egress_packet pkt;
    int           beat;
    int           index;
    int           flow;
    int           candidates[$];
    beat = 0;
    forever begin
      @(negedge clk);
      plane_valid[p] = 1'b0;
      plane_sop[p]   = 1'b0;
      plane_data[p]  = 'x;
      plane_hdr[p]   = 'x;
      if (beat != 0) begin
        plane_valid[p] = 1'b1;
        plane_data[p]  = pkt.data[index][beat*BEAT_W+:BEAT_W];
        if (beat == BEATS - 1) begin
          if (index == pkt.len - 1) begin
            pkt.last_beat_cycle = int'(cycle);
            packets_sent++;
          end
          if ($urandom_range(999) < ecc_rate) begin
            inject_kind  = $urandom_range(2, 1);
            inject_cycle = cycle + 1;
            inject_pkt   = pkt;
            inject_index = index;
          end
        end
        beat = (beat + 1) % BEATS;
      end else if (rst_n && (slot_phase == `LPPS_PHASE_W'((p + 5) % BEATS)) && ($urandom_range(
              99
          ) >= idle_pct)) begin
        candidates.delete();
        for (int f = 0; f < NF; f++) begin
          if (plane_queue[p][f].size() != 0) candidates.push_back(f);
        end
        if (candidates.size() != 0) begin
          flow           = candidates[$urandom_range(candidates.size()-1)];
          pkt            = plane_queue[p][flow][0];
          index          = plane_cell[p][flow];
          plane_valid[p] = 1'b1;
          plane_sop[p]   = 1'b1;
          plane_data[p]  = pkt.data[index][0+:BEAT_W];
          plane_hdr[p]   = cell_header(pkt, index);
          beat           = 1;
          if (index == pkt.len - 1) begin
            void'(plane_queue[p][flow].pop_front());
            plane_cell[p][flow] = 0;
          end else begin
            plane_cell[p][flow] = index + 1;
          end
        end
      end
    end
  endtask

  // Egress port checks
  task automatic check_beat();
    int                src;
    int                cls;
    int                flow;
    bit                last;
    bit                cut;
    logic [      63:0] keep;
    logic [CELL_W-1:0] mask;
    src = int'(m_axis_tuser[`LPPS_TUO_SRC]);
    cls = int'(m_axis_tuser[`LPPS_TUO_CLASS]);
    if (current == null) begin
      flow = flow_of(src, cls);
      if ((src >= NP) || (expected[flow].size() == 0)) begin
        fail($sformatf("packet from src %0d class %0d that was not expected", src, cls));
        return;
      end
      current                 = expected[flow].pop_front();
      current_beat            = 0;
      current.first_out_cycle = offer_cycle;
      if (link_stopped) starts_after_stop++;
      if ((table_read_cycle != 0) && (cycle > table_read_cycle)) starts_after_read++;
      if (table_stopped) starts_after_table_stop++;
      if (xoff_held[cls]) begin
        starts_in_xoff[cls]++;
        if (starts_in_xoff[cls] > max_starts_in_xoff) max_starts_in_xoff = starts_in_xoff[cls];
        if (starts_in_xoff[cls] > XOFF_SLACK) begin
          fail($sformatf(
               "class %0d packet %0d started %0d packets into XOFF",
               cls,
               current.id,
               starts_in_xoff[cls]
               ));
        end
      end
      if ((last_beat_cycle == cycle - 1) && (current.len == 1)) begin
        run_length++;
      end else begin
        run_length = 1;
      end
      if (run_length > best_run) best_run = run_length;
    end
    if ((src != current.src) || (cls != current.cls)) begin
      fail($sformatf(
           "beat %0d of packet %0d: TUSER src %0d class %0d, expected %0d %0d",
           current_beat,
           current.id,
           src,
           cls,
           current.src,
           current.cls
           ));
    end
    last = (current_beat == current.len - 1);
    keep = last ? keep_of(current.bcnt) : '1;

    // One packet may end early at a cell whose link failed, flagged errored
    cut = (m_axis_tlast === 1'b1) && !last && (test_name == "table_double") &&
        (table_double == "link") && (table_read_cycle != 0) && (cut_packets == 0);
    if ((m_axis_tlast !== last) && !cut) begin
      fail($sformatf("packet %0d beat %0d: TLAST %b", current.id, current_beat, m_axis_tlast));
    end
    if (m_axis_tkeep !== keep) begin
      fail(
          $sformatf(
          "packet %0d beat %0d: TKEEP %h, expected %h", current.id, current_beat, m_axis_tkeep, keep
          ));
    end
    for (int b = 0; b < 64; b++) mask[b*8+:8] = {8{keep[b]}};
    if (((m_axis_tdata ^ current.data[current_beat]) & mask) != '0) begin
      fail($sformatf(
           "packet %0d (src %0d class %0d seq %0d) beat %0d: data mismatch",
           current.id,
           current.src,
           current.cls,
           current.seq,
           current_beat
           ));
    end
    if (m_axis_tuser[`LPPS_TUO_ERR] !== (cut || (last && current.errored()))) begin
      fail($sformatf(
           "packet %0d beat %0d: error flag %b, expected %b",
           current.id,
           current_beat,
           m_axis_tuser[`LPPS_TUO_ERR],
           cut || (last && current.errored())
           ));
    end
    if ((`LPPS_TUO_ERR < `LPPS_TUSER_OUT_W - 1) && (m_axis_tuser[`LPPS_TUSER_OUT_W-1] !== 1'b0)) begin
      fail($sformatf("packet %0d: reserved TUSER bit set", current.id));
    end
    if (measuring) window_cells[cls]++;
    last_beat_cycle = cycle;
    current_beat++;
    if (cut) begin
      $display("packet %0d of %0d cells cut after %0d beats in cycle %0d", current.id, current.len,
               current_beat, cycle);
      cut_packets++;
      current.cut_beats = current_beat;
      stat_pending = current;
      current = null;
    end else if (last) begin
      bcnt_seen[current.bcnt] = 1'b1;
      if (current.errored()) errored_seen++;
      if (current.ecc_double) ecc_double_done++;
      stat_pending = current;
      delivered++;
      current.delivered = 1'b1;
      current = null;
    end
  endtask

  // Flow statistics: every counter of the output in the model, and the
  // select moved at random. A packet counts from the second cycle after its
  // TLAST beat, and the unit shows the counters of one cycle's select in the
  // next cycle.
  longint                          stat_pkts_model     [NF];
  longint                          stat_bytes_model    [NF];
  logic   [ `LPPS_STAT_PKTS_W-1:0] stat_pkts_expected;
  logic   [`LPPS_STAT_BYTES_W-1:0] stat_bytes_expected;
  int                              stat_checks;
  bit                              stat_sweep;

  task automatic check_stats();
    int source;
    int flow;
    if ((stat_pkts !== stat_pkts_expected) || (stat_bytes !== stat_bytes_expected)) begin
      fail($sformatf(
           "flow counters %0d packets %0d bytes, expected %0d and %0d",
           stat_pkts,
           stat_bytes,
           stat_pkts_expected,
           stat_bytes_expected
           ));
    end
    stat_checks++;
    source = int'(stat_input);
    flow   = flow_of(source % NP, int'(stat_class));
    if (HAS_FLOWSTATS && (source < NP)) begin
      stat_pkts_expected  = stat_pkts_model[flow][`LPPS_STAT_PKTS_W-1:0];
      stat_bytes_expected = stat_bytes_model[flow][`LPPS_STAT_BYTES_W-1:0];
    end else begin
      stat_pkts_expected  = '0;
      stat_bytes_expected = '0;
    end
  endtask

  function automatic void count_packet(egress_packet pkt);
    int flow = flow_of(pkt.src, pkt.cls);
    stat_pkts_model[flow] = (stat_pkts_model[flow] < PKTS_MAX) ? stat_pkts_model[flow] + 1 :
        PKTS_MAX;
    if (pkt.cut_beats != 0) stat_bytes_model[flow] += longint'(64 * pkt.cut_beats);
    else stat_bytes_model[flow] += longint'(64 * (pkt.len - 1) + int'(pkt.bcnt) + 1);
    if (stat_bytes_model[flow] > BYTES_MAX) stat_bytes_model[flow] = BYTES_MAX;
  endfunction

  initial begin
    stat_input = '0;
    stat_class = '0;
    forever begin
      @(negedge clk);
      if (!stat_sweep) begin
        stat_input = ($urandom_range(3) == 0) ? `LPPS_PORT_W'($urandom()) :
            `LPPS_PORT_W'($urandom_range(NP - 1));
        stat_class = `LPPS_CLASS_W'($urandom());
      end
    end
  end

  // Gearbox busy flags: high while a plane holds beats of an unfinished
  // cell, and in the cycle after the last beat, when the cell is written
  int gear_beats  [NK];
  bit gear_written[NK];

  always @(posedge clk) begin
    bit expected;
    if (!rst_n) begin
      foreach (gear_beats[p]) begin
        gear_beats[p]   = 0;
        gear_written[p] = 1'b0;
      end
    end else begin
      for (int p = 0; p < NK; p++) begin
        expected = (gear_beats[p] != 0) || gear_written[p];
        if (plane_busy[p] !== expected) begin
          fail($sformatf(
               "plane %0d busy %b after %0d beats, expected %b",
               p,
               plane_busy[p],
               gear_beats[p],
               expected
               ));
        end
        gear_written[p] = 1'b0;
        if (s_valid[p]) begin
          gear_beats[p] = s_sop[p] ? 1 : gear_beats[p] + 1;
          if (gear_beats[p] == 4) begin
            gear_beats[p]   = 0;
            gear_written[p] = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      check_stats();
      if (stat_pending != null) count_packet(stat_pending);
      stat_pending = null;
      if (m_axis_tvalid && !offer_waiting) offer_cycle = cycle;
      offer_waiting = m_axis_tvalid && !m_axis_tready;
      if (m_axis_tvalid && m_axis_tready) check_beat();
      if (rd_valid && !u_reasm.read_take) read_yields++;
      if (ret_valid) begin
        returned_cells[ret_class][ret_plane]++;
        pool_used[ret_class]--;
        if (pool_used[ret_class] < 0)
          fail($sformatf("class %0d returned more than it used", ret_class));
      end
    end
  end

  // Sink readiness, with long stalls that let the egress buffer fill up
  initial begin
    int stalled;
    m_axis_tready = 1'b0;
    stalled       = 0;
    forever begin
      @(negedge clk);
      if ((stall_cycles != 0) && (stalled == 0) && ($urandom_range(4 * stall_cycles) == 0)) begin
        stalled = stall_cycles;
      end
      if (stalled != 0) stalled--;
      m_axis_tready = (stalled == 0) && ($urandom_range(99) < ready_pct);
    end
  end

  // XOFF episodes, each raised while a packet of the class is on the port
  task automatic run_xoff();
    int cls;
    int hold;
    forever begin
      repeat ($urandom_range(600, 200)) @(negedge clk);
      if (!generating) return;
      cls = $urandom_range(classes_used - 1);
      while ((current == null) || (current.cls != cls) || (current_beat == 0)) begin
        @(negedge clk);
        if (!generating) return;
      end
      caught_packet       = current;
      xoff[cls]           = 1'b1;
      xoff_held[cls]      = 1'b1;
      starts_in_xoff[cls] = 0;
      hold                = $urandom_range(900, 400);
      repeat (hold) @(negedge clk);
      if (current == caught_packet) begin
        fail($sformatf("packet %0d in progress at XOFF did not finish", caught_packet.id));
      end
      xoff[cls]      = 1'b0;
      xoff_held[cls] = 1'b0;
      xoff_episodes++;
    end
  endtask

  // Unloaded latency of one single-cell packet
  task automatic measure_latency();
    egress_packet pkt;
    int flow;
    pkt = new(next_id, 0, 0, 1, 0, 0);
    next_id++;
    flow = flow_of(0, 0);
    pkt.plane = 0;
    pkt.seq = next_seq[flow];
    next_seq[flow]++;
    pool_used[0]++;
    generated_cells[0][0]++;
    expected[flow].push_back(pkt);
    plane_queue[0][flow].push_back(pkt);
    while (!pkt.delivered) @(negedge clk);
    $display("unloaded latency: last beat in cycle %0d, first beat out in cycle %0d",
             pkt.last_beat_cycle, pkt.first_out_cycle);
    if (pkt.first_out_cycle - pkt.last_beat_cycle > LATENCY_LIMIT) begin
      fail($sformatf(
           "unloaded latency %0d cycles, limit %0d",
           pkt.first_out_cycle - pkt.last_beat_cycle,
           LATENCY_LIMIT
           ));
    end
  endtask

  // Back-to-back: build a backlog with TREADY low, then release it
  task automatic run_back_to_back();
    int backlog;
    backlog   = packets_per_class;
    ready_pct = 0;
    while (packets_sent < backlog) @(negedge clk);
    repeat (20) @(negedge clk);
    ready_pct = 100;
    while (delivered < backlog) @(negedge clk);
    $display("back-to-back: %0d single-cell packets in consecutive cycles", best_run);
    if (best_run < backlog) begin
      fail($sformatf("longest back-to-back run %0d packets, expected %0d", best_run, backlog));
    end
  endtask

  // DWRR: shares while every class is backlogged behind a slow sink
  task automatic run_dwrr();
    int  total;
    int  weight_sum;
    real share;
    real target;
    repeat (3000) @(negedge clk);
    measuring = 1'b1;
    repeat (window) @(negedge clk);
    measuring = 1'b0;
    generating = 1'b0;
    ready_pct = 100;
    total = 0;
    weight_sum = 0;
    for (int c = 0; c < NC; c++) begin
      total += window_cells[c];
      weight_sum += weight[c];
    end
    for (int c = 0; c < NC; c++) begin
      share  = real'(window_cells[c]) / real'(total);
      target = real'(weight[c]) / real'(weight_sum);
      $display("class %0d: weight %0d, %0d cells, share %.4f, target %.4f", c, weight[c],
               window_cells[c], share, target);
      if ((share < target * 0.95) || (share > target * 1.05)) begin
        fail($sformatf("class %0d share %.4f outside 5%% of %.4f", c, share, target));
      end
    end
  endtask

  // Uncorrectable packet link: one double error once link_after packets have
  // left, then the report and a port that stays quiet with packets still
  // waiting. Packets chosen before the stop may still start.
  task automatic run_link_double();
    int     quiet;
    int     pending;
    longint limit;
    while (delivered < link_after) @(negedge clk);
    link_double_armed = 1'b1;
    while (link_double_armed) @(negedge clk);
    limit = cycle + 20000;
    while (!link_stopped && (cycle < limit)) @(negedge clk);
    if (!link_stopped) begin
      fail($sformatf(
           "double error put into the packet link at cycle %0d was not reported", link_double_cycle
           ));
      return;
    end
    quiet = 0;
    limit = cycle + 20000;
    while ((quiet < 2000) && (cycle < limit)) begin
      @(negedge clk);
      quiet = m_axis_tvalid ? 0 : quiet + 1;
    end
    pending = 0;
    for (int f = 0; f < NF; f++) pending += expected[f].size();
    $display(
        "link double error put in at cycle %0d, reported at %0d, %0d packets started after, %0d left waiting",
        link_double_cycle, link_stop_cycle, starts_after_stop, pending);
    if (quiet < 2000) fail("output still sending 20000 cycles after the uncorrectable link");
    if (pending == 0) fail("every packet left, so the stop was not exercised");
    if (starts_after_stop > XOFF_SLACK + 1) begin
      fail($sformatf(
           "%0d packets started after the uncorrectable link, at most %0d chosen before",
           starts_after_stop,
           XOFF_SLACK + 1
           ));
    end
    if ((link_reports_seen[`LPPS_ERR_TABLE_UNCORR] != 1) ||
        (link_reports_seen[`LPPS_ERR_TABLE_CORR] != 0)) begin
      fail($sformatf(
           "%0d uncorrectable and %0d corrected packet link reports, expected 1 and 0",
           link_reports_seen[`LPPS_ERR_TABLE_UNCORR],
           link_reports_seen[`LPPS_ERR_TABLE_CORR]
           ));
    end
  endtask

  // Uncorrectable output buffer table: one double error in data bits once
  // table_after packets have left, then one report and a port that stays
  // quiet with packets still waiting
  task automatic run_table_double();
    int     quiet;
    int     pending;
    longint limit;
    while (delivered < table_after) @(negedge clk);
    table_double_armed = 1'b1;
    limit = cycle + 100000;
    while (table_double_armed && (cycle < limit)) @(negedge clk);
    if (table_double_armed) begin
      fail($sformatf("no write of the %s table to put the double error into", table_double));
      return;
    end
    limit = cycle + 300000;
    while (!table_stopped && (cycle < limit)) @(negedge clk);
    if (!table_stopped) begin
      fail($sformatf(
           "double error put into the %s table at cycle %0d was not reported",
           table_double,
           table_double_cycle
           ));
      return;
    end
    quiet = 0;
    limit = cycle + 20000;
    while ((quiet < 2000) && (cycle < limit)) begin
      @(negedge clk);
      quiet = m_axis_tvalid ? 0 : quiet + 1;
    end
    pending = 0;
    for (int f = 0; f < NF; f++) pending += expected[f].size();
    $display(
        "%s double error put in at cycle %0d, read at %0d, reported at %0d, %0d packets started after the read, %0d after the report, %0d cut, %0d left waiting",
        table_double, table_double_cycle, table_read_cycle, table_stop_cycle, starts_after_read,
        starts_after_table_stop, cut_packets, pending);
    if (table_read_cycle == 0) fail("the corrupted word was never seen read");
    if (quiet < 2000) fail("output still sending 20000 cycles after the uncorrectable table error");
    if (pending == 0) fail("every packet left, so the stop was not exercised");
    if (starts_after_read > TABLE_STOP_SLACK) begin
      fail($sformatf(
           "%0d packets started after the failing word was read, at most %0d",
           starts_after_read,
           TABLE_STOP_SLACK
           ));
    end
    if ((table_double != "link") && (cut_packets != 0)) fail("packet cut without a failed link");
    if ((reports_seen[`LPPS_ERR_TABLE_UNCORR] != 1) ||
        (reports_seen[`LPPS_ERR_TABLE_CORR] != 0)) begin
      fail($sformatf(
           "%0d uncorrectable and %0d corrected table reports, expected 1 and 0",
           reports_seen[`LPPS_ERR_TABLE_UNCORR],
           reports_seen[`LPPS_ERR_TABLE_CORR]
           ));
    end
  endtask

  // Counters close to saturation, on flow (input c, class c) of every class.
  // The bound checker counts from reset, so its check is left to this bench.
  task automatic preload_stats();
`ifndef LPPS_NO_FLOWSTATS
    $assertoff(0, u_reseq.u_reseq_chk.a_flow_stats);
    u_reseq.g_stat[0].pkts_reg = 32'hFFFF_FFFE;
    u_reseq.g_stat[0].bytes_reg = 48'hFFFF_FFFF_FFFF;
    u_reseq.g_stat[NP+1].pkts_reg = 32'hFFFF_FFFD;
    u_reseq.g_stat[NP+1].bytes_reg = 48'hFFFF_FFFF_EC78;
    u_reseq.g_stat[2*NP+2].pkts_reg = 32'hFFFF_FFFC;
    u_reseq.g_stat[2*NP+2].bytes_reg = 48'hFFFF_FFFF_0000;
    u_reseq.g_stat[3*NP+3].pkts_reg = 32'hFFFF_FFFB;
    u_reseq.g_stat[3*NP+3].bytes_reg = 48'hFFFF_FFF0_0000;
    stat_pkts_model[0] = 64'hFFFF_FFFE;
    stat_bytes_model[0] = 64'hFFFF_FFFF_FFFF;
    stat_pkts_model[NP+1] = 64'hFFFF_FFFD;
    stat_bytes_model[NP+1] = 64'hFFFF_FFFF_EC78;
    stat_pkts_model[2*NP+2] = 64'hFFFF_FFFC;
    stat_bytes_model[2*NP+2] = 64'hFFFF_FFFF_0000;
    stat_pkts_model[3*NP+3] = 64'hFFFF_FFFB;
    stat_bytes_model[3*NP+3] = 64'hFFFF_FFF0_0000;
`endif
  endtask

  // Settings
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("planes=%d", planes_used)) planes_used = NK;
    if (!$value$plusargs("packets=%d", packets_per_class)) packets_per_class = 500;
    if (!$value$plusargs("len_max=%d", len_max)) len_max = LMAX;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("err_rate=%d", err_rate)) err_rate = 0;
    if (!$value$plusargs("ecc_rate=%d", ecc_rate)) ecc_rate = 0;
    if (!$value$plusargs("idle_pct=%d", idle_pct)) idle_pct = 10;
    if (!$value$plusargs("srcs=%d", srcs_used)) srcs_used = NP;
    if (!$value$plusargs("classes=%d", classes_used)) classes_used = NC;
    if (!$value$plusargs("plane_rr=%d", plane_policy_rr)) plane_policy_rr = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("weight_unit=%d", weight_unit)) weight_unit = 8;
    if (!$value$plusargs("window=%d", window)) window = 20000;
    if (!$value$plusargs("stall=%d", stall_cycles)) stall_cycles = 0;
    if (!$value$plusargs("table_ecc_rate=%d", table_ecc_rate)) table_ecc_rate = 0;
    if (!$value$plusargs("stat_preload=%d", stat_preload)) stat_preload = 0;
    if (!$value$plusargs("link_after=%d", link_after)) link_after = 100;
    if (!$value$plusargs("table_double=%s", table_double)) table_double = "";
    if (!$value$plusargs("table_after=%d", table_after)) table_after = 100;
    pool_cells = EBUF / classes_used;
    for (int c = 0; c < NC; c++) begin
      if (test_name == "dwrr") weight[c] = weight_unit * (c + 1);
      else weight[c] = LMAX;
      cfg_weight[c*WEIGHT_W+:WEIGHT_W] = weight[c];
    end
  end

  // Watchdog
  initial begin
    #1;
    while (cycle < max_cycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles, %0d packets delivered", cycle, delivered);
    $fatal(1, "watchdog");
  end

  // Main sequence
  initial begin
    int total;
    int pending;
    cycle      = 0;
    rst_n      = 1'b0;
    xoff       = '0;
    errors     = 0;
    generating = 1'b1;
    for (int p = 0; p < NK; p++) begin
      plane_valid[p] = 1'b0;
      plane_sop[p]   = 1'b0;
    end
    stat_sweep = 1'b0;
    stat_pkts_expected = '0;
    stat_bytes_expected = '0;
    foreach (stat_pkts_model[f]) begin
      stat_pkts_model[f]  = 0;
      stat_bytes_model[f] = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    if (stat_preload != 0) preload_stats();
    $display("%s: %0d ports, %0d cells, LMAX %0d, %0d planes, %0d classes, %0d packets each",
             test_name, NP, EBUF, LMAX, planes_used, classes_used, packets_per_class);

    for (int p = 0; p < NK; p++) begin
      automatic int plane = p;
      fork
        drive_plane(plane);
      join_none
    end

    if (test_name != "b2b") measure_latency();

    for (int c = 0; c < classes_used; c++) begin
      automatic int cls = c;
      fork
        if (test_name == "wb1") generate_wb1(cls);
        else generate_class(cls);
      join_none
    end
    if (test_name == "xoff") begin
      fork
        run_xoff();
      join_none
    end

    if (test_name == "b2b") run_back_to_back();
    if (test_name == "dwrr") run_dwrr();
    if (test_name == "link_double") run_link_double();
    if (test_name == "table_double") run_table_double();

    // Drain, unless the output has stopped
    while (!link_stopped && !table_stopped) begin
      @(negedge clk);
      total = 0;
      for (int c = 0; c < NC; c++) total += generated[c];
      pending = 0;
      for (int f = 0; f < NF; f++) pending += expected[f].size();
      if (current != null) pending++;
      if (!(generating && (total < classes_used * packets_per_class)) && (pending == 0)) break;
    end
    if (link_stopped && (test_name != "link_double")) begin
      fail($sformatf(
           "output stopped by an uncorrectable packet link reported in cycle %0d", link_stop_cycle
           ));
    end
    if (table_stopped && (test_name != "table_double")) begin
      fail($sformatf(
           "output stopped by an uncorrectable table error reported in cycle %0d", table_stop_cycle
           ));
    end
    generating = 1'b0;
    xoff = '0;
    for (int c = 0; c < NC; c++) xoff_held[c] = 1'b0;
    repeat (50) @(negedge clk);

    // Every flow counter once more
    stat_sweep = 1'b1;
    for (int source = 0; source < 16; source++) begin
      for (int c = 0; c < NC; c++) begin
        stat_input = `LPPS_PORT_W'(source);
        stat_class = `LPPS_CLASS_W'(c);
        @(negedge clk);
      end
    end
    @(negedge clk);

    // Final checks
    foreach (expected_reports[index]) begin
      if (!expected_reports[index].optional) begin
        if (merged_reports > 0) begin
          merged_reports--;
        end else begin
          fail($sformatf(
               "no report of the %s error at %0d (kind %0d)",
               expected_reports[index].memory,
               expected_reports[index].address,
               expected_reports[index].kind
               ));
        end
      end
    end
    if ((ecc_rate != 0) && (reports_seen[`LPPS_ERR_CELL_CORR] == 0 ||
                            reports_seen[`LPPS_ERR_CELL_UNCORR] == 0)) begin
      fail("cell store errors were put in but not both kinds were reported");
    end
    if ((table_ecc_rate != 0) && (table_injections != 0) &&
        (reports_seen[`LPPS_ERR_TABLE_CORR] == 0)) begin
      fail("side table errors were put in but none was reported");
    end
    foreach (link_reports[index]) begin
      fail($sformatf(
           "no report of the packet link error at %0d (kind %0d)",
           link_reports[index].address,
           link_reports[index].kind
           ));
    end
    if ((table_ecc_rate != 0) && (link_reports_seen[`LPPS_ERR_TABLE_CORR] == 0)) begin
      fail("no corrected packet link error was reported");
    end
    if (!link_stopped && !table_stopped) check_drained();
    $display("%0d packets delivered, %0d errored, %0d with a double-bit error", delivered,
             errored_seen, ecc_double_done);
    $display(
        "memory error reports: %0d cell corrected, %0d cell uncorrectable, %0d table corrected, %0d table uncorrectable, %0d table errors put in",
        reports_seen[`LPPS_ERR_CELL_CORR], reports_seen[`LPPS_ERR_CELL_UNCORR],
        reports_seen[`LPPS_ERR_TABLE_CORR], reports_seen[`LPPS_ERR_TABLE_UNCORR], table_injections);
    $display("packet link reports: %0d corrected, %0d uncorrectable, %0d errors put in",
             link_reports_seen[`LPPS_ERR_TABLE_CORR], link_reports_seen[`LPPS_ERR_TABLE_UNCORR],
             link_injections);
    $display("%0d flow counter checks", stat_checks);
    $display("%0d XOFF episodes, at most %0d packets started in one, %0d reads refused",
             xoff_episodes, max_starts_in_xoff, read_yields);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // End state of a run that drained every packet
  task automatic check_drained();
    for (int c = 0; c < NC; c++) begin
      if (pool_used[c] != 0)
        fail($sformatf("class %0d: %0d pool cells never returned", c, pool_used[c]));
      for (int p = 0; p < NK; p++) begin
        if (returned_cells[c][p] != generated_cells[c][p]) begin
          fail($sformatf(
               "class %0d plane %0d: %0d cells returned, %0d sent",
               c,
               p,
               returned_cells[c][p],
               generated_cells[c][p]
               ));
        end
      end
    end
    if (u_reasm.g_bank[0].u_free.count + u_reasm.g_bank[1].u_free.count != EBUF) begin
      fail("egress buffer not empty at the end");
    end
    if (m_axis_tvalid) fail("beat left over at the end");
    if ((test_name == "random") && (len_max == LMAX)) begin
      foreach (bcnt_seen[b])
      if (!bcnt_seen[b]) fail($sformatf("byte count %0d never delivered", b + 1));
    end
    if ((err_rate != 0) && (errored_seen == 0)) fail("no errored packet was delivered");
    if ((ecc_rate != 0) && (ecc_double_done == 0)) fail("no double-bit error was delivered");
    if ((test_name == "xoff") && (xoff_episodes == 0)) fail("no XOFF episode ran");
    if (test_name == "wb1") begin
      $display("%0d appends met the pop of their list's last entry", wb1_hits);
      if (wb1_hits == 0) fail("no append met the pop of its list's last entry");
    end
    if ((stall_cycles != 0) && (read_yields == 0)) fail("no read ever yielded to a write");
  endtask

endmodule
