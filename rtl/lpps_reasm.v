// Egress reassembly buffer for one output
`include "lpps_defs.vh"

// Each plane port feeds a gearbox that collects the four beats of a cell.
// Plane p finishes a cell in the cycle with slot_phase == p and writes it in
// the next, so the cell store takes at most one write per cycle and the
// context of (plane, source, class) is only touched in its plane's phases.
// The write never waits: it goes to the bank that is not being read when that
// bank has a free cell, and otherwise the read yields for a cycle.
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
    output wire                    s_rd_ready,
    input  wire [     EBUF_AW-1:0] s_rd_addr,
    output wire [     EBUF_AW-1:0] m_rd_next,
    output wire                    m_rd_data_valid,
    output wire [`LPPS_CELL_W-1:0] m_rd_data,
    output wire                    m_rd_data_err,

    output wire [       NUM_PLANES-1:0] m_plane_busy,
    output wire [                  1:0] m_ecc_corr,
    output wire [                  1:0] m_ecc_uncorr,
    output wire                         m_ecc_log_valid,
    output wire [ `LPPS_ERR_KIND_W-1:0] m_ecc_log_kind,
    output wire [ `LPPS_ERR_ADDR_W-1:0] m_ecc_log_addr,
    output wire [  `LPPS_ERR_SYN_W-1:0] m_ecc_log_syndrome,
    output wire [`LPPS_ERR_TABLE_W-1:0] m_ecc_log_table
);

  localparam BEAT_W = `LPPS_BEAT_W;
  localparam CELL_W = `LPPS_CELL_W;
  localparam HEAD_BEATS_W = CELL_W - BEAT_W;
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
  localparam KIND_W = `LPPS_ERR_KIND_W;
  localparam ERR_ADDR_W = `LPPS_ERR_ADDR_W;
  localparam SYN_W = `LPPS_ERR_SYN_W;

  genvar p;
  genvar b;

  // Gearboxes, flattened by plane
  wire [NUM_PLANES*HEAD_BEATS_W-1:0] gear_cell;
  wire [       NUM_PLANES*HDR_W-1:0] gear_hdr;
  wire [             NUM_PLANES-1:0] gear_tail;
  wire [  NUM_PLANES*CONTEXT_AW-1:0] gear_context;
  wire [             NUM_PLANES-1:0] gear_complete;
  wire [             NUM_PLANES-1:0] gear_busy;

  generate
    for (p = 0; p < NUM_PLANES; p = p + 1) begin : g_gearbox
      reg  [             1:0] beat_reg;
      reg  [HEAD_BEATS_W-1:0] cell_reg;
      reg  [       HDR_W-1:0] hdr_reg;
      reg                     complete_reg;
      wire [             1:0] slot;
      wire [      BEAT_W-1:0] beat;
      wire [`LPPS_PORT_W-1:0] src;
      localparam [PLANE_W-1:0] PLANE = p;

      assign slot         = s_sop[p] ? 2'd0 : beat_reg;
      assign beat         = s_data[p*BEAT_W+:BEAT_W];
      assign gear_tail[p] = s_valid[p] && (slot == 2'd3);

      always @(posedge clk) begin
        if (!rst_n) begin
          beat_reg     <= 2'd0;
          complete_reg <= 1'b0;
        end else begin
          complete_reg <= gear_tail[p];
          if (s_valid[p]) begin
            beat_reg <= slot + 2'd1;
          end
        end
      end

      always @(posedge clk) begin
        if (s_valid[p]) begin
          case (slot)
            2'd0: cell_reg[0*BEAT_W+:BEAT_W] <= beat;
            2'd1: cell_reg[1*BEAT_W+:BEAT_W] <= beat;
            2'd2: cell_reg[2*BEAT_W+:BEAT_W] <= beat;
            default: ;
          endcase
        end
        if (s_valid[p] && s_sop[p]) begin
          hdr_reg <= s_hdr[p*HDR_W+:HDR_W];
        end
      end

      assign gear_cell[p*HEAD_BEATS_W+:HEAD_BEATS_W] = cell_reg;
      assign gear_hdr[p*HDR_W+:HDR_W] = hdr_reg;
      assign gear_complete[p] = complete_reg;
      assign gear_busy[p] = (beat_reg != 2'd0) || complete_reg;

      assign src = hdr_reg[`LPPS_HDR_SRC];
      assign gear_context[p*CONTEXT_AW+:CONTEXT_AW] = {
        PLANE, src[SRC_W-1:0], hdr_reg[`LPPS_HDR_CLASS]
      };

      if (SRC_W < `LPPS_PORT_W) begin : g_narrow
        wire [`LPPS_PORT_W-SRC_W-1:0] unused_src;
        assign unused_src = src[`LPPS_PORT_W-1:SRC_W];
      end
    end
  endgenerate

  // Plane on beat 3 now, and the plane whose cell is written now
  wire [PLANE_W-1:0] tail_plane;
  wire [PLANE_W-1:0] write_plane;

  assign tail_plane  = slot_phase;
  assign write_plane = slot_phase - 1'b1;

  // Write stage. The cell is picked from its gearbox as beat 3 arrives and
  // registered, so the phase select and the plane mux stay out of the path
  // through the SECDED encoder into the macro write data.
  wire                  tail_valid;
  wire                  write_valid;
  wire [    CELL_W-1:0] write_cell;
  wire [     HDR_W-1:0] write_hdr;
  wire                  write_first;
  wire                  write_last;
  wire                  write_err;
  wire [    CODE_W-1:0] write_code;
  reg  [    CELL_W-1:0] write_cell_reg;
  reg  [     HDR_W-1:0] write_hdr_reg;
  reg  [CONTEXT_AW-1:0] write_context_reg;

  assign tail_valid = gear_tail[tail_plane];

  always @(posedge clk) begin
    if (tail_valid) begin
      write_cell_reg <= {
        s_data[tail_plane*BEAT_W+:BEAT_W], gear_cell[tail_plane*HEAD_BEATS_W+:HEAD_BEATS_W]
      };
      write_hdr_reg <= gear_hdr[tail_plane*HDR_W+:HDR_W];
      write_context_reg <= gear_context[tail_plane*CONTEXT_AW+:CONTEXT_AW];
    end
  end

  assign write_valid = gear_complete[write_plane];
  assign write_cell  = write_cell_reg;
  assign write_hdr   = write_hdr_reg;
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

  assign read_bank  = s_rd_addr[EBUF_AW-1];
  assign read_index = s_rd_addr[BANK_AW-1:0];
  assign other_free = free_valid[!read_bank];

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

  assign spare_bank  = (free_valid == 2'b11) ? emptier_bank_reg : free_valid[1];
  assign write_bank  = s_rd_valid ? (other_free ? !read_bank : read_bank) : spare_bank;
  assign write_index = free_addr[write_bank*BANK_AW+:BANK_AW];
  assign write_addr  = {write_bank, write_index};

  assign s_rd_ready  = !(write_valid && s_rd_valid && !other_free);
  assign read_take   = s_rd_valid && s_rd_ready;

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
  // earliest, and a link only once its packet is done.
  wire [CONTEXT_AW-1:0] context_rd_addr;
  wire [ CONTEXT_W-1:0] context_rd_data;
  wire [   EBUF_AW-1:0] context_first;
  wire [   EBUF_AW-1:0] context_last;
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

  assign context_rd_addr = gear_context[tail_plane*CONTEXT_AW+:CONTEXT_AW];
  assign {context_err, context_last, context_first} = context_rd_data;

  assign packet_head = write_first ? write_addr : context_first;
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

  always @(posedge clk) begin
    if (write_valid) begin
      context_wr_addr_reg <= write_context_reg;
      context_wr_data_reg <= {packet_err, write_addr, packet_head};
      link_wr_addr_reg    <= context_last;
      link_wr_data_reg    <= write_addr;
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

  lpps_ecc_table #(
      .DEPTH(EBUF_CELLS),
      .WIDTH(EBUF_AW)
  ) u_link (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_en          (read_take),
      .rd_addr        (s_rd_addr),
      .rd_data        (m_rd_next),
      .rd_err_single  (link_single),
      .rd_err_double  (link_double),
      .rd_err_addr    (),
      .rd_err_syndrome(link_syndrome),
      .wr_en          (link_wr_valid_reg),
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

  assign unused_dest  = write_hdr[`LPPS_HDR_DEST];

  assign m_done_valid = done_valid_reg;
  assign m_done_plane = done_plane_reg;
  assign m_done_src   = done_src_reg;
  assign m_done_class = done_class_reg;
  assign m_done_seq   = done_seq_reg;
  assign m_done_head  = done_head_reg;
  assign m_done_len   = done_len_reg;
  assign m_done_bcnt  = done_bcnt_reg;
  assign m_done_err   = done_err_reg;

  // Read data. We register the code word as it comes out of the bank and
  // correct it in the next cycle, because the macro access and the decoder
  // do not fit in one cycle together.
  reg                read_done_reg;
  reg                rd_data_valid_reg;
  reg  [EBUF_AW-1:0] read_addr_reg;
  reg  [EBUF_AW-1:0] cell_addr_reg;
  reg  [ CODE_W-1:0] read_code_reg;
  wire [ CODE_W-1:0] read_code;
  wire               cell_single;
  wire [  ECC_W-1:0] cell_syndrome;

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
      read_addr_reg <= s_rd_addr;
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
      .data      (m_rd_data),
      .syndrome  (cell_syndrome),
      .err_single(cell_single),
      .err_double(m_rd_data_err)
  );

  assign m_rd_data_valid = rd_data_valid_reg;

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

  // Memory error reports. Context flags come in the write cycle of the cell
  // whose tail read the context, and only count when that cell is not the
  // first of its packet, because the first cell ignores the context. The
  // context and ring flags are registered before they are ranked, because
  // they come straight out of a decoder.
  localparam TABLES = 4;
  localparam TABLE_W = `LPPS_ERR_TABLE_W;

  wire    [       CONTEXT_AW-1:0] write_context;
  wire    [           TABLES-1:0] table_single;
  wire    [           TABLES-1:0] table_double;
  wire    [           TABLES-1:0] table_hit;
  wire    [TABLES*ERR_ADDR_W-1:0] table_addrs;
  wire    [     TABLES*SYN_W-1:0] table_syndromes;
  wire    [   TABLES*TABLE_W-1:0] table_codes;
  reg     [       ERR_ADDR_W-1:0] table_addr;
  reg     [            SYN_W-1:0] table_syndrome;
  reg     [          TABLE_W-1:0] table_code;
  wire                            context_used;
  wire                            link_used;
  wire                            cell_corr;
  wire                            cell_uncorr;
  wire                            table_corr;
  wire                            table_uncorr;
  reg                             context_single_reg;
  reg                             context_double_reg;
  reg     [            SYN_W-1:0] context_syndrome_reg;
  reg     [       CONTEXT_AW-1:0] context_addr_reg;
  reg     [                  1:0] ring_single_reg;
  reg     [                  1:0] ring_double_reg;
  reg     [          2*SYN_W-1:0] ring_syndrome_reg;
  reg     [        2*BANK_AW-1:0] ring_addr_reg;
  integer                         table_index;

  assign write_context = write_context_reg;
  assign context_used = write_valid && !write_first;
  assign link_used = rd_data_valid_reg && !read_last;
  assign cell_corr = rd_data_valid_reg && cell_single;
  assign cell_uncorr = rd_data_valid_reg && m_rd_data_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      context_single_reg <= 1'b0;
      context_double_reg <= 1'b0;
      ring_single_reg    <= 2'b00;
      ring_double_reg    <= 2'b00;
    end else begin
      context_single_reg <= context_used && context_single;
      context_double_reg <= context_used && context_double;
      ring_single_reg    <= ring_single;
      ring_double_reg    <= ring_double;
    end
  end

  always @(posedge clk) begin
    context_syndrome_reg <= context_syndrome;
    context_addr_reg     <= write_context;
    ring_syndrome_reg    <= ring_syndrome;
    ring_addr_reg        <= ring_addr;
  end

  // Tables by priority: contexts, cell links, then the free rings of both banks
  assign table_single = {ring_single_reg, link_used && link_single_reg, context_single_reg};
  assign table_double = {ring_double_reg, link_used && link_double_reg, context_double_reg};
  assign table_corr = |table_single;
  assign table_uncorr = |table_double;
  assign table_hit = table_uncorr ? table_double : table_single;

  assign table_addrs = {
    {(ERR_ADDR_W - BANK_AW) {1'b0}},
    ring_addr_reg[BANK_AW+:BANK_AW],
    {(ERR_ADDR_W - BANK_AW) {1'b0}},
    ring_addr_reg[0+:BANK_AW],
    {(ERR_ADDR_W - EBUF_AW) {1'b0}},
    link_addr_reg,
    {(ERR_ADDR_W - CONTEXT_AW) {1'b0}},
    context_addr_reg
  };
  assign table_syndromes = {ring_syndrome_reg, link_syndrome_reg, context_syndrome_reg};
  assign table_codes = {
    `LPPS_TABLE_EGRESS_FREE, `LPPS_TABLE_EGRESS_FREE, `LPPS_TABLE_EGRESS_LINK, `LPPS_TABLE_CONTEXT
  };

  always @(*) begin
    table_addr     = {ERR_ADDR_W{1'b0}};
    table_syndrome = {SYN_W{1'b0}};
    table_code     = `LPPS_TABLE_NONE;
    for (table_index = TABLES - 1; table_index >= 0; table_index = table_index - 1) begin
      if (table_hit[table_index]) begin
        table_addr     = table_addrs[table_index*ERR_ADDR_W+:ERR_ADDR_W];
        table_syndrome = table_syndromes[table_index*SYN_W+:SYN_W];
        table_code     = table_codes[table_index*TABLE_W+:TABLE_W];
      end
    end
  end

  // One event is logged per cycle: uncorrectable before corrected, and a
  // table before a cell of the same kind
  reg [    KIND_W-1:0] event_kind;
  reg [ERR_ADDR_W-1:0] event_addr;
  reg [     SYN_W-1:0] event_syndrome;
  reg [   TABLE_W-1:0] event_table;

  always @(*) begin
    if (table_uncorr) begin
      event_kind     = `LPPS_ERR_TABLE_UNCORR;
      event_addr     = table_addr;
      event_syndrome = table_syndrome;
      event_table    = table_code;
    end else if (cell_uncorr || !table_corr) begin
      event_kind     = cell_uncorr ? `LPPS_ERR_CELL_UNCORR : `LPPS_ERR_CELL_CORR;
      event_addr     = {{(ERR_ADDR_W - EBUF_AW) {1'b0}}, cell_addr_reg};
      event_syndrome = {{(SYN_W - ECC_W) {1'b0}}, cell_syndrome};
      event_table    = `LPPS_TABLE_NONE;
    end else begin
      event_kind     = `LPPS_ERR_TABLE_CORR;
      event_addr     = table_addr;
      event_syndrome = table_syndrome;
      event_table    = table_code;
    end
  end

  reg [           1:0] ecc_corr_reg;
  reg [           1:0] ecc_uncorr_reg;
  reg                  log_valid_reg;
  reg [    KIND_W-1:0] log_kind_reg;
  reg [ERR_ADDR_W-1:0] log_addr_reg;
  reg [     SYN_W-1:0] log_syndrome_reg;
  reg [   TABLE_W-1:0] log_table_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr_reg     <= 2'b00;
      ecc_uncorr_reg   <= 2'b00;
      log_valid_reg    <= 1'b0;
      log_kind_reg     <= {KIND_W{1'b0}};
      log_addr_reg     <= {ERR_ADDR_W{1'b0}};
      log_syndrome_reg <= {SYN_W{1'b0}};
      log_table_reg    <= `LPPS_TABLE_NONE;
    end else begin
      ecc_corr_reg   <= {table_corr, cell_corr};
      ecc_uncorr_reg <= {table_uncorr, cell_uncorr};
      log_valid_reg  <= cell_corr || cell_uncorr || table_corr || table_uncorr;
      if (cell_corr || cell_uncorr || table_corr || table_uncorr) begin
        log_kind_reg     <= event_kind;
        log_addr_reg     <= event_addr;
        log_syndrome_reg <= event_syndrome;
        log_table_reg    <= event_table;
      end
    end
  end

  assign m_plane_busy       = gear_busy;
  assign m_ecc_corr         = ecc_corr_reg;
  assign m_ecc_uncorr       = ecc_uncorr_reg;
  assign m_ecc_log_valid    = log_valid_reg;
  assign m_ecc_log_kind     = log_kind_reg;
  assign m_ecc_log_addr     = log_addr_reg;
  assign m_ecc_log_syndrome = log_syndrome_reg;
  assign m_ecc_log_table    = log_table_reg;

endmodule
