// Egress reassembly buffer for one output
`include "lpps_defs.vh"

// Cells come from the plane gearboxes, at most one per cycle, and are
// written to one of two single-port banks. The write never waits: it goes to
// the bank that is not being read when that bank has a free cell, and
// otherwise the read yields for a cycle. A context per (plane, source, class)
// holds the first and last cell of the packet being rebuilt, and the cells of
// a packet are chained through a link table. The resequencer gives the head
// of a packet and then asks for one cell per read, and we follow the links.
// The bank of the next cell, which the resequencer needs for its ready, comes
// from two flop arrays that hold the bank one and two cells ahead of every
// cell, so it leaves from a register rather than from the link table.
module lpps_reasm #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter EBUF_CELLS  = `LPPS_EBUF_CELLS,
    parameter PORT_INDEX  = 0,
    parameter EBUF_AW     = $clog2(EBUF_CELLS)
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [`LPPS_PHASE_W-1:0] slot_phase,

    input wire [             NUM_PLANES-1:0] s_valid,
    input wire [             NUM_PLANES-1:0] s_sop,
    input wire [NUM_PLANES*`LPPS_BEAT_W-1:0] s_data,
    input wire [ NUM_PLANES*`LPPS_HDR_W-1:0] s_hdr,

    output wire                     m_done_valid,
    output wire [`LPPS_PLANE_W-1:0] m_done_plane,
    output wire [ `LPPS_PORT_W-1:0] m_done_src,
    output wire [`LPPS_CLASS_W-1:0] m_done_class,
    output wire [  `LPPS_SEQ_W-1:0] m_done_seq,
    output wire [      EBUF_AW-1:0] m_done_head,
    output wire [  `LPPS_LEN_W-1:0] m_done_len,
    output wire [ `LPPS_BCNT_W-1:0] m_done_bcnt,
    output wire                     m_done_err,

    input  wire                    s_rd_valid,
    output wire [             1:0] s_rd_ready,
    input  wire                    s_rd_first,
    input  wire [     EBUF_AW-1:0] s_rd_addr,
    output wire                    m_rd_next_bank,
    output wire                    m_rd_data_valid,
    output wire [`LPPS_CELL_W-1:0] m_rd_data,
    output wire                    m_rd_data_err,
    output wire                    m_rd_link_err,
    output wire                    m_stop,

    output wire [       NUM_PLANES-1:0] m_plane_busy,
    output wire [                  1:0] m_ecc_corr,
    output wire [                  1:0] m_ecc_uncorr,
    output wire                         m_ecc_log_valid,
    output wire [ `LPPS_ERR_KIND_W-1:0] m_ecc_log_kind,
    output wire [ `LPPS_ERR_ADDR_W-1:0] m_ecc_log_addr,
    output wire [  `LPPS_ERR_SYN_W-1:0] m_ecc_log_syndrome,
    output wire [`LPPS_ERR_TABLE_W-1:0] m_ecc_log_table
);

  localparam CELL_W = `LPPS_CELL_W;
  localparam HDR_W = `LPPS_HDR_W;
  localparam ECC_W = `LPPS_CELL_ECC_W;
  localparam CODE_W = `LPPS_CELL_CODE_W;
  localparam PLANE_W = `LPPS_PLANE_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam SRC_W = $clog2(NUM_PORTS);
  localparam BANK_CELLS = EBUF_CELLS / 2;
  localparam BANK_AW = EBUF_AW - 1;
  localparam CONTEXTS = NUM_PLANES * NUM_PORTS * NUM_CLASSES;
  localparam CONTEXT_AW = PLANE_W + SRC_W + CLASS_W;
  localparam CONTEXT_W = 2 * EBUF_AW + 1;
  localparam SYN_W = `LPPS_ERR_SYN_W;

  genvar b;

  // Set by an uncorrectable control word, cleared only by reset
  reg                   stopped_reg;
  wire                  stop_now;

  // Gearboxes and write stage
  wire                  tail_valid;
  wire [CONTEXT_AW-1:0] context_rd_addr;
  wire [   PLANE_W-1:0] write_plane;
  wire                  write_valid;
  wire [    CELL_W-1:0] write_cell;
  wire [     HDR_W-1:0] write_hdr;
  wire [CONTEXT_AW-1:0] write_context;
  wire                  write_first;
  wire                  write_last;
  wire                  write_err;
  wire [    CODE_W-1:0] write_code;

  lpps_reasm_gearbox #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES),
      .CONTEXT_AW(CONTEXT_AW)
  ) u_gearbox (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_phase     (slot_phase),
      .s_stop         (stopped_reg || stop_now),
      .s_valid        (s_valid),
      .s_sop          (s_sop),
      .s_data         (s_data),
      .s_hdr          (s_hdr),
      .m_tail_valid   (tail_valid),
      .m_tail_context (context_rd_addr),
      .m_write_valid  (write_valid),
      .m_write_plane  (write_plane),
      .m_write_cell   (write_cell),
      .m_write_hdr    (write_hdr),
      .m_write_context(write_context),
      .m_busy         (m_plane_busy)
  );

  assign write_first = write_hdr[`LPPS_HDR_FIRST];
  assign write_last  = write_hdr[`LPPS_HDR_LAST];
  assign write_err   = write_hdr[`LPPS_HDR_ERR];

  lpps_secded_enc #(
      .DATA_W(CELL_W),
      .ECC_W (ECC_W)
  ) u_cell_enc (
      .data(write_cell),
      .code(write_code)
  );

  // Bank choice
  wire                 next_bank;
  wire [  EBUF_AW-1:0] read_addr;
  wire [  EBUF_AW-1:0] link_next;
  wire                 read_bank;
  wire [  BANK_AW-1:0] read_index;
  wire                 read_take;
  wire [          1:0] free_valid;
  wire [2*BANK_AW-1:0] free_addr;
  wire [2*EBUF_AW-1:0] free_count;
  wire [          1:0] ring_single;
  wire [          1:0] ring_double;
  wire [2*BANK_AW-1:0] ring_addr;
  wire [  2*SYN_W-1:0] ring_syndrome;
  wire                 other_free;
  wire                 spare_bank;
  wire                 write_bank;
  wire [  BANK_AW-1:0] write_index;
  wire [  EBUF_AW-1:0] write_addr;

  // A read takes the packet head or the link of the cell read before it.
  // The bank of a link comes from the bank arrays, which hold the same bit
  // as the link table, so the read and write choices wait for no macro.
  assign read_bank  = s_rd_first ? s_rd_addr[EBUF_AW-1] : next_bank;
  assign read_index = s_rd_first ? s_rd_addr[BANK_AW-1:0] : link_next[BANK_AW-1:0];
  assign read_addr  = {read_bank, read_index};
  assign other_free = free_valid[!read_bank];

  // The bank bit of the link table is only compared by the bound checker
  wire unused_link_bank;
  assign unused_link_bank = link_next[EBUF_AW-1];

  // With no read we fill the emptier bank, which keeps reads and writes on
  // different banks more often. The count compare is registered to keep it
  // off the free list update. A choice one cycle old is only a preference,
  // and a bank without a free cell is never chosen.
  reg emptier_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      emptier_bank_reg <= 1'b0;
    end else begin
      emptier_bank_reg <= free_count[EBUF_AW+:EBUF_AW] > free_count[0+:EBUF_AW];
    end
  end

  assign spare_bank    = (free_valid == 2'b11) ? emptier_bank_reg : free_valid[1];
  assign write_bank    = s_rd_valid ? (other_free ? !read_bank : read_bank) : spare_bank;
  assign write_index   = free_addr[write_bank*BANK_AW+:BANK_AW];
  assign write_addr    = {write_bank, write_index};

  // Readiness is given per bank, from registers, so that it does not wait
  // for the read address. A read of a bank yields to a write that cannot go
  // to the other bank.
  assign s_rd_ready[0] = !(write_valid && !free_valid[1]);
  assign s_rd_ready[1] = !(write_valid && !free_valid[0]);
  assign read_take     = s_rd_valid && s_rd_ready[read_bank];

  // Cell store banks and their free lists
  wire [2*CODE_W-1:0] bank_rdata;

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire bank_write;
      wire bank_read;

      assign bank_write = write_valid && (write_bank == b);
      assign bank_read  = read_take && (read_bank == b);

      lpps_ram_sp #(
          .DEPTH(BANK_CELLS),
          .WIDTH(CODE_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_write ? write_index : read_index),
          .wdata(write_code),
          .rdata(bank_rdata[b*CODE_W+:CODE_W])
      );

      lpps_reasm_free #(
          .CELLS(BANK_CELLS)
      ) u_free (
          .clk           (clk),
          .rst_n         (rst_n),
          .m_valid       (free_valid[b]),
          .m_ready       (bank_write),
          .m_addr        (free_addr[b*BANK_AW+:BANK_AW]),
          .s_valid       (bank_read),
          .s_addr        (read_index),
          .count         (free_count[b*EBUF_AW+:EBUF_AW]),
          .m_err_single  (ring_single[b]),
          .m_err_double  (ring_double[b]),
          .m_err_addr    (ring_addr[b*BANK_AW+:BANK_AW]),
          .m_err_syndrome(ring_syndrome[b*SYN_W+:SYN_W])
      );
    end
  endgenerate

  // Contexts and cell links. Both are written back one cycle after the cell
  // write, because the write address depends on the bank that the read of
  // the same cycle uses. The context is read again three cycles later at the
  // earliest, and a link only once its packet is done. The cell before the
  // last, which takes the bank two cells ahead, is kept per context in flops
  // beside the table, so the table and its check bits keep their width.
  wire [ CONTEXT_W-1:0] context_rd_data;
  wire [   EBUF_AW-1:0] context_first;
  wire [   EBUF_AW-1:0] context_last;
  wire [   EBUF_AW-1:0] context_before;
  wire [   EBUF_AW-1:0] packet_before;
  wire                  context_err;
  wire [   EBUF_AW-1:0] packet_head;
  wire                  packet_err;
  wire                  context_single;
  wire                  context_double;
  wire [     SYN_W-1:0] context_syndrome;
  wire                  link_single;
  wire                  link_double;
  wire [     SYN_W-1:0] link_syndrome;
  reg                   context_wr_valid_reg;
  reg  [CONTEXT_AW-1:0] context_wr_addr_reg;
  reg  [ CONTEXT_W-1:0] context_wr_data_reg;
  reg                   link_wr_valid_reg;
  reg  [   EBUF_AW-1:0] link_wr_addr_reg;
  reg  [   EBUF_AW-1:0] link_wr_data_reg;
  reg  [   EBUF_AW-1:0] before_wr_data_reg;
  reg  [   EBUF_AW-1:0] before_wr_addr_reg;
  wire                  link_write;

  assign {context_err, context_last, context_first} = context_rd_data;

  // The first cell stands in as the cell before the last until the third
  // cell comes, so the early writes of the bank two ahead stay in the packet
  assign packet_head = write_first ? write_addr : context_first;
  assign packet_before = write_first ? write_addr : context_last;
  assign packet_err = write_err || (!write_first && context_err);

  always @(posedge clk) begin
    if (!rst_n) begin
      context_wr_valid_reg <= 1'b0;
      link_wr_valid_reg    <= 1'b0;
    end else begin
      context_wr_valid_reg <= write_valid && !write_last;
      link_wr_valid_reg    <= write_valid && !write_first;
    end
  end

  assign link_write = link_wr_valid_reg && !stopped_reg;

  always @(posedge clk) begin
    if (write_valid) begin
      context_wr_addr_reg <= write_context;
      context_wr_data_reg <= {packet_err, write_addr, packet_head};
      before_wr_data_reg  <= packet_before;
      link_wr_addr_reg    <= context_last;
      link_wr_data_reg    <= write_addr;
      before_wr_addr_reg  <= context_before;
    end
  end

  lpps_ecc_table #(
      .DEPTH(CONTEXTS),
      .WIDTH(CONTEXT_W)
  ) u_context (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_en          (tail_valid),
      .rd_addr        (context_rd_addr),
      .rd_data        (context_rd_data),
      .rd_err_single  (context_single),
      .rd_err_double  (context_double),
      .rd_err_addr    (),
      .rd_err_syndrome(context_syndrome),
      .wr_en          (context_wr_valid_reg),
      .wr_addr        (context_wr_addr_reg),
      .wr_data        (context_wr_data_reg)
  );

  lpps_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH(EBUF_AW)
  ) u_before (
      .clk    (clk),
      .rd_en  (tail_valid),
      .rd_addr(context_rd_addr),
      .rd_data(context_before),
      .wr_en  (context_wr_valid_reg),
      .wr_addr(context_wr_addr_reg),
      .wr_data(before_wr_data_reg)
  );

  lpps_ecc_table #(
      .DEPTH(EBUF_CELLS),
      .WIDTH(EBUF_AW)
  ) u_link (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_en          (read_take),
      .rd_addr        (read_addr),
      .rd_data        (link_next),
      .rd_err_single  (link_single),
      .rd_err_double  (link_double),
      .rd_err_addr    (),
      .rd_err_syndrome(link_syndrome),
      .wr_en          (link_write),
      .wr_addr        (link_wr_addr_reg),
      .wr_data        (link_wr_data_reg)
  );

  // Done strobe
  reg                    done_valid_reg;
  reg [     PLANE_W-1:0] done_plane_reg;
  reg [`LPPS_PORT_W-1:0] done_src_reg;
  reg [     CLASS_W-1:0] done_class_reg;
  reg [ `LPPS_SEQ_W-1:0] done_seq_reg;
  reg [     EBUF_AW-1:0] done_head_reg;
  reg [ `LPPS_LEN_W-1:0] done_len_reg;
  reg [`LPPS_BCNT_W-1:0] done_bcnt_reg;
  reg                    done_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= write_valid && write_last;
    end
  end

  always @(posedge clk) begin
    if (write_valid && write_last) begin
      done_plane_reg <= write_plane;
      done_src_reg   <= write_hdr[`LPPS_HDR_SRC];
      done_class_reg <= write_hdr[`LPPS_HDR_CLASS];
      done_seq_reg   <= write_hdr[`LPPS_HDR_SEQ];
      done_head_reg  <= packet_head;
      done_len_reg   <= write_hdr[`LPPS_HDR_LEN];
      done_bcnt_reg  <= write_hdr[`LPPS_HDR_BCNT];
      done_err_reg   <= packet_err;
    end
  end

  // Destination, checked by the bound checker
  wire [`LPPS_PORT_W-1:0] unused_dest;

  assign unused_dest = write_hdr[`LPPS_HDR_DEST];

  assign m_done_valid = done_valid_reg && !stopped_reg;
  assign m_done_plane = done_plane_reg;
  assign m_done_src = done_src_reg;
  assign m_done_class = done_class_reg;
  assign m_done_seq = done_seq_reg;
  assign m_done_head = done_head_reg;
  assign m_done_len = done_len_reg;
  assign m_done_bcnt = done_bcnt_reg;
  assign m_done_err = done_err_reg;

  assign m_rd_next_bank = next_bank;

  // Read data. We register the code word as it comes out of the bank and
  // correct it in the next cycle, because the macro access and the decoder
  // do not fit in one cycle together. The corrected cell is registered again
  // before it leaves, three cycles after the read.
  reg                read_done_reg;
  reg                rd_data_valid_reg;
  reg  [EBUF_AW-1:0] read_addr_reg;
  reg  [EBUF_AW-1:0] cell_addr_reg;
  reg  [ CODE_W-1:0] read_code_reg;
  wire [ CODE_W-1:0] read_code;
  wire [ CELL_W-1:0] cell_data;
  wire               cell_single;
  wire               cell_double;
  wire [  ECC_W-1:0] cell_syndrome;
  reg                cell_valid_reg;
  reg  [ CELL_W-1:0] cell_data_reg;
  reg                cell_err_reg;

  assign read_code = bank_rdata[read_addr_reg[EBUF_AW-1]*CODE_W+:CODE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_done_reg     <= 1'b0;
      rd_data_valid_reg <= 1'b0;
    end else begin
      read_done_reg     <= read_take;
      rd_data_valid_reg <= read_done_reg;
    end
  end

  always @(posedge clk) begin
    if (read_take) begin
      read_addr_reg <= read_addr;
    end
    if (read_done_reg) begin
      read_code_reg <= read_code;
      cell_addr_reg <= read_addr_reg;
    end
  end

  lpps_secded_dec #(
      .DATA_W(CELL_W),
      .ECC_W (ECC_W)
  ) u_cell_dec (
      .code      (read_code_reg),
      .data      (cell_data),
      .syndrome  (cell_syndrome),
      .err_single(cell_single),
      .err_double(cell_double)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_valid_reg <= 1'b0;
    end else begin
      cell_valid_reg <= rd_data_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (rd_data_valid_reg) begin
      cell_data_reg <= cell_data;
      cell_err_reg  <= cell_double;
    end
  end

  assign m_rd_data_valid = cell_valid_reg;
  assign m_rd_data       = cell_data_reg;
  assign m_rd_data_err   = cell_err_reg;

  // Banks of the cells one and two links ahead. A first read looks up the
  // head in the first array, and a read that follows a link looks up the
  // cell read before it in the second, so both are addressed from a port
  // or a register. A packet's last cells leave words that no read uses.
  wire ahead_one_bank;
  wire ahead_two_bank;
  reg  ahead_first_reg;

  lpps_ram_1r1w #(
      .DEPTH(EBUF_CELLS),
      .WIDTH(1)
  ) u_ahead_one (
      .clk    (clk),
      .rd_en  (read_take && s_rd_first),
      .rd_addr(s_rd_addr),
      .rd_data(ahead_one_bank),
      .wr_en  (link_write),
      .wr_addr(link_wr_addr_reg),
      .wr_data(link_wr_data_reg[EBUF_AW-1])
  );

  lpps_ram_1r1w #(
      .DEPTH(EBUF_CELLS),
      .WIDTH(1)
  ) u_ahead_two (
      .clk    (clk),
      .rd_en  (read_take && !s_rd_first),
      .rd_addr(read_addr_reg),
      .rd_data(ahead_two_bank),
      .wr_en  (link_write),
      .wr_addr(before_wr_addr_reg),
      .wr_data(link_wr_data_reg[EBUF_AW-1])
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_first_reg <= 1'b1;
    end else if (read_take) begin
      ahead_first_reg <= s_rd_first;
    end
  end

  assign next_bank = ahead_first_reg ? ahead_one_bank : ahead_two_bank;

  // The link of the last cell of a packet is never written, so its word can
  // be anything from an earlier packet or from power-up. We keep a last-cell
  // flag per cell and drop the link flags of those reads. Both ports of the
  // flag array are registered to keep the write address and the read address
  // off its 2048-way decode and mux. A cell is read at least two cycles after
  // its write, so the late write is always in place.
  wire               read_last;
  reg                last_wr_valid_reg;
  reg  [EBUF_AW-1:0] last_wr_addr_reg;
  reg                last_wr_data_reg;
  reg                link_single_reg;
  reg                link_double_reg;
  reg  [  SYN_W-1:0] link_syndrome_reg;
  reg  [EBUF_AW-1:0] link_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_wr_valid_reg <= 1'b0;
    end else begin
      last_wr_valid_reg <= write_valid;
    end
  end

  always @(posedge clk) begin
    if (write_valid) begin
      last_wr_addr_reg <= write_addr;
      last_wr_data_reg <= write_last;
    end
  end

  lpps_ram_1r1w #(
      .DEPTH(EBUF_CELLS),
      .WIDTH(1)
  ) u_last (
      .clk    (clk),
      .rd_en  (read_done_reg),
      .rd_addr(read_addr_reg),
      .rd_data(read_last),
      .wr_en  (last_wr_valid_reg),
      .wr_addr(last_wr_addr_reg),
      .wr_data(last_wr_data_reg)
  );

  always @(posedge clk) begin
    if (read_done_reg) begin
      link_single_reg   <= link_single;
      link_double_reg   <= link_double;
      link_syndrome_reg <= link_syndrome;
      link_addr_reg     <= read_addr_reg;
    end
  end

  // The resequencer ends the packet at a cell whose link failed. The flag
  // leaves a cycle ahead of the cell, so that the resequencer can register it
  // before it holds back the next read.
  assign m_rd_link_err = rd_data_valid_reg && link_double_reg;

  // Memory error reports. Context flags come in the write cycle of the cell
  // whose tail read the context, and only count when that cell is not the
  // first of its packet, because the first cell ignores the context.
  wire context_used;
  wire link_used;
  wire read_reported;
  reg  link_cut_reg;

  assign context_used  = write_valid && !write_first;
  assign link_used     = rd_data_valid_reg && !read_last;
  assign read_reported = rd_data_valid_reg && !link_cut_reg;

  // The read issued behind a failed link can hit any cell, free or never
  // written, and its data is dropped, so we keep its flags out of the report
  always @(posedge clk) begin
    if (!rst_n) begin
      link_cut_reg <= 1'b0;
    end else if (link_used && link_double_reg) begin
      link_cut_reg <= 1'b1;
    end
  end

  lpps_reasm_errlog #(
      .EBUF_AW   (EBUF_AW),
      .CONTEXT_AW(CONTEXT_AW)
  ) u_errlog (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_context_single  (context_used && context_single),
      .s_context_double  (context_used && context_double),
      .s_context_syndrome(context_syndrome),
      .s_context_addr    (write_context),
      .s_link_single     (read_reported && !read_last && link_single_reg),
      .s_link_double     (read_reported && !read_last && link_double_reg),
      .s_link_syndrome   (link_syndrome_reg),
      .s_link_addr       (link_addr_reg),
      .s_ring_single     (ring_single),
      .s_ring_double     (ring_double),
      .s_ring_syndrome   (ring_syndrome),
      .s_ring_addr       (ring_addr),
      .s_cell_corr       (read_reported && cell_single),
      .s_cell_uncorr     (read_reported && cell_double),
      .s_cell_syndrome   (cell_syndrome),
      .s_cell_addr       (cell_addr_reg),
      .m_ecc_corr        (m_ecc_corr),
      .m_ecc_uncorr      (m_ecc_uncorr),
      .m_ecc_log_valid   (m_ecc_log_valid),
      .m_ecc_log_kind    (m_ecc_log_kind),
      .m_ecc_log_addr    (m_ecc_log_addr),
      .m_ecc_log_syndrome(m_ecc_log_syndrome),
      .m_ecc_log_table   (m_ecc_log_table)
  );

  // An uncorrectable context, link or ring word may point at a cell of any
  // packet in the store. From the next cycle on we store no further cell and
  // drop the link write and done strobe of the cell just written, so every
  // packet already done keeps its cells and links, and the resequencer starts
  // no further packet. A failed link also ends its own packet there.
  assign stop_now = (context_used && context_double) || (|ring_double) ||
      (link_used && link_double_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      stopped_reg <= 1'b0;
    end else begin
      stopped_reg <= stopped_reg || stop_now;
    end
  end

  assign m_stop = stopped_reg;

endmodule
