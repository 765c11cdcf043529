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
    output wire                    m_rd_data_err
);

  localparam BEAT_W = `LPPS_BEAT_W;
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

  genvar p;
  genvar b;

  // Gearboxes, flattened by plane
  wire [    NUM_PLANES*CELL_W-1:0] gear_cell;
  wire [     NUM_PLANES*HDR_W-1:0] gear_hdr;
  wire [           NUM_PLANES-1:0] gear_tail;
  wire [NUM_PLANES*CONTEXT_AW-1:0] gear_context;
  wire [           NUM_PLANES-1:0] gear_complete;

  generate
    for (p = 0; p < NUM_PLANES; p = p + 1) begin : g_gearbox
      reg  [             1:0] beat_reg;
      reg  [      CELL_W-1:0] cell_reg;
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
          cell_reg[slot*BEAT_W+:BEAT_W] <= beat;
        end
        if (s_valid[p] && s_sop[p]) begin
          hdr_reg <= s_hdr[p*HDR_W+:HDR_W];
        end
      end

      assign gear_cell[p*CELL_W+:CELL_W] = cell_reg;
      assign gear_hdr[p*HDR_W+:HDR_W] = hdr_reg;
      assign gear_complete[p] = complete_reg;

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

  // Write stage
  wire              write_valid;
  wire [CELL_W-1:0] write_cell;
  wire [ HDR_W-1:0] write_hdr;
  wire              write_first;
  wire              write_last;
  wire              write_err;
  wire [CODE_W-1:0] write_code;

  assign write_valid = gear_complete[write_plane];
  assign write_cell  = gear_cell[write_plane*CELL_W+:CELL_W];
  assign write_hdr   = gear_hdr[write_plane*HDR_W+:HDR_W];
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
  wire                 other_free;
  wire                 spare_bank;
  wire                 write_bank;
  wire [  BANK_AW-1:0] write_index;
  wire [  EBUF_AW-1:0] write_addr;

  assign read_bank = s_rd_addr[EBUF_AW-1];
  assign read_index = s_rd_addr[BANK_AW-1:0];
  assign other_free = free_valid[!read_bank];

  // With no read we fill the emptier bank, which keeps reads and writes on
  // different banks more often.
  assign spare_bank  = (free_valid == 2'b11) ?
      (free_count[EBUF_AW+:EBUF_AW] > free_count[0+:EBUF_AW]) : free_valid[1];
  assign write_bank = s_rd_valid ? (other_free ? !read_bank : read_bank) : spare_bank;
  assign write_index = free_addr[write_bank*BANK_AW+:BANK_AW];
  assign write_addr = {write_bank, write_index};

  assign s_rd_ready = !(write_valid && s_rd_valid && !other_free);
  assign read_take = s_rd_valid && s_rd_ready;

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
          .clk    (clk),
          .rst_n  (rst_n),
          .m_valid(free_valid[b]),
          .m_ready(bank_write),
          .m_addr (free_addr[b*BANK_AW+:BANK_AW]),
          .s_valid(bank_read),
          .s_addr (read_index),
          .count  (free_count[b*EBUF_AW+:EBUF_AW])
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
  wire                  unused_context_single;
  wire                  unused_context_double;
  wire                  unused_link_single;
  wire                  unused_link_double;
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
      context_wr_addr_reg <= gear_context[write_plane*CONTEXT_AW+:CONTEXT_AW];
      context_wr_data_reg <= {packet_err, write_addr, packet_head};
      link_wr_addr_reg    <= context_last;
      link_wr_data_reg    <= write_addr;
    end
  end

  lpps_reasm_table #(
      .DEPTH(CONTEXTS),
      .WIDTH(CONTEXT_W)
  ) u_context (
      .clk          (clk),
      .rd_en        (gear_tail[tail_plane]),
      .rd_addr      (context_rd_addr),
      .rd_data      (context_rd_data),
      .rd_err_single(unused_context_single),
      .rd_err_double(unused_context_double),
      .wr_en        (context_wr_valid_reg),
      .wr_addr      (context_wr_addr_reg),
      .wr_data      (context_wr_data_reg)
  );

  lpps_reasm_table #(
      .DEPTH(EBUF_CELLS),
      .WIDTH(EBUF_AW)
  ) u_link (
      .clk          (clk),
      .rd_en        (read_take),
      .rd_addr      (s_rd_addr),
      .rd_data      (m_rd_next),
      .rd_err_single(unused_link_single),
      .rd_err_double(unused_link_double),
      .wr_en        (link_wr_valid_reg),
      .wr_addr      (link_wr_addr_reg),
      .wr_data      (link_wr_data_reg)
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
  reg               read_done_reg;
  reg               read_bank_reg;
  reg               rd_data_valid_reg;
  reg  [CODE_W-1:0] read_code_reg;
  wire [CODE_W-1:0] read_code;
  wire              unused_cell_single;
  wire [ ECC_W-1:0] unused_cell_syndrome;

  assign read_code = bank_rdata[read_bank_reg*CODE_W+:CODE_W];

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
      read_bank_reg <= read_bank;
    end
    if (read_done_reg) begin
      read_code_reg <= read_code;
    end
  end

  lpps_secded_dec #(
      .DATA_W(CELL_W),
      .ECC_W (ECC_W)
  ) u_cell_dec (
      .code      (read_code_reg),
      .data      (m_rd_data),
      .syndrome  (unused_cell_syndrome),
      .err_single(unused_cell_single),
      .err_double(m_rd_data_err)
  );

  assign m_rd_data_valid = rd_data_valid_reg;

endmodule
