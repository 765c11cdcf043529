// Input buffer cell store
//
// Cells live in two single-port banks with their own free pools, and a cell
// index carries its bank in bit 0. The read is fixed by the slot schedule and
// always gets its bank, so the write goes to the other bank and waits a cycle
// when that bank has no free cell. With no read we write the bank with more
// free cells. The cell-link table chains the cells of a packet, and in
// multicast builds a read count per cell decides when a shared cell is free.
`include "lpps_defs.vh"

module lpps_ibuf_cell_store #(
    parameter IBUF_CELLS = `LPPS_IBUF_CELLS,
    parameter IBUF_AW    = $clog2(IBUF_CELLS),
    parameter BANK_CW    = $clog2(IBUF_CELLS / 2 + 1)
) (
    input wire clk,
    input wire rst_n,

    input  wire                         s_write_valid,
    output wire                         s_write_accept,
    input  wire [`LPPS_CELL_CODE_W-1:0] s_write_code,
    input  wire                         s_write_link,
    input  wire [          IBUF_AW-1:0] s_write_link_from,
    output wire [          IBUF_AW-1:0] m_write_cell,

    input  wire                       s_read_valid,
    input  wire                       s_read_bank,
    input  wire [        IBUF_AW-1:0] s_read_cell,
    input  wire                       s_read_link,
    input  wire [   `LPPS_PORT_W-1:0] s_read_fanout,
    output wire [   `LPPS_CELL_W-1:0] m_read_data,
    output wire                       m_read_free,
    output wire                       m_read_err_single,
    output wire                       m_read_err_double,
    output wire [        IBUF_AW-1:0] m_read_err_cell,
    output wire [`LPPS_ERR_SYN_W-1:0] m_read_err_syndrome,
    output wire [        IBUF_AW-1:0] m_read_next,

    input wire               s_free_valid,
    input wire [IBUF_AW-1:0] s_free_cell,

    output wire                         pool_ready,
    output wire                         table_err_single,
    output wire                         table_err_double,
    output wire [          IBUF_AW-1:0] table_err_addr,
    output wire [  `LPPS_ERR_SYN_W-1:0] table_err_syndrome,
    output wire [`LPPS_ERR_TABLE_W-1:0] table_err_table
);

  localparam NUM_BANKS = 2;
  localparam BANK_CELLS = IBUF_CELLS / NUM_BANKS;
  localparam ROW_W = IBUF_AW - 1;
  localparam CODE_W = `LPPS_CELL_CODE_W;
  localparam DATA_W = `LPPS_CELL_W;
  localparam ECC_W = `LPPS_CELL_ECC_W;
  localparam SYN_W = `LPPS_ERR_SYN_W;

  wire [2*BANK_CW-1:0] bank_free_count;
  wire                 read_bank;
  wire [    ROW_W-1:0] read_row;
  wire                 prefer_bank;
  wire                 write_bank;
  wire [          1:0] bank_avail;
  wire                 write_ok;
  wire [    ROW_W-1:0] write_row;
  reg                  read_bank_reg;
  reg                  read_done_reg;
  reg  [  IBUF_AW-1:0] read_cell_reg;
  wire [   CODE_W-1:0] read_code;
  wire [    ECC_W-1:0] read_syndrome;
  wire                 dec_err_single;
  wire                 dec_err_double;
  wire [          1:0] pool_head_valid;
  wire [          1:0] pool_head_fresh;
  wire [    ROW_W-1:0] pool_head_row     [0:1];
  wire [   CODE_W-1:0] bank_rdata        [0:1];
  wire [          1:0] pool_err_single;
  wire [          1:0] pool_err_double;
  wire [    ROW_W-1:0] pool_err_row      [0:1];
  wire [    SYN_W-1:0] pool_err_syndrome [0:1];
  wire                 link_err_single;
  wire                 link_err_double;
  wire [  IBUF_AW-1:0] link_err_addr;
  wire [    SYN_W-1:0] link_err_syndrome;
  wire [          1:0] count_err_single;
  wire [          1:0] count_err_double;
  wire [    ROW_W-1:0] count_err_row     [0:1];
  wire [    SYN_W-1:0] count_err_syndrome[0:1];

  // The read bank comes with the decision and equals bit 0 of the cell, which
  // arrives later through the VOQ select
  assign read_bank = s_read_bank;
  assign read_row = s_read_cell[IBUF_AW-1:1];

  // Bank steering
  assign bank_avail = pool_head_valid;
  assign prefer_bank = (bank_free_count[BANK_CW+:BANK_CW] > bank_free_count[0+:BANK_CW]);
  assign write_bank  = s_read_valid ? !read_bank : (bank_avail[prefer_bank] ? prefer_bank : !prefer_bank);
  assign write_ok = bank_avail[write_bank];

  assign s_write_accept = s_write_valid && write_ok;
  assign write_row = pool_head_row[write_bank];
  assign m_write_cell = {write_row, write_bank};

  // Banks and their free pools
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      wire               reading;
      wire               writing;
      wire               freeing;
      wire [BANK_CW-1:0] free_count;

      assign reading = s_read_valid && (read_bank == bank);
      assign writing = s_write_accept && (write_bank == bank);
      assign freeing = s_free_valid && (s_free_cell[0] == bank);

      lpps_ram_sp #(
          .DEPTH(BANK_CELLS),
          .WIDTH(CODE_W)
      ) u_ram (
          .clk  (clk),
          .en   (reading || writing),
          .we   (writing),
          .addr (writing ? pool_head_row[bank] : read_row),
          .wdata(s_write_code),
          .rdata(bank_rdata[bank])
      );

      lpps_ibuf_free_pool #(
          .COUNT(BANK_CELLS)
      ) u_pool (
          .clk         (clk),
          .rst_n       (rst_n),
          .head_valid  (pool_head_valid[bank]),
          .head_index  (pool_head_row[bank]),
          .head_fresh  (pool_head_fresh[bank]),
          .alloc       (writing),
          .free_valid  (freeing),
          .free_index  (s_free_cell[IBUF_AW-1:1]),
          .free_count  (free_count),
          .err_single  (pool_err_single[bank]),
          .err_double  (pool_err_double[bank]),
          .err_addr    (pool_err_row[bank]),
          .err_syndrome(pool_err_syndrome[bank])
      );

      assign bank_free_count[bank*BANK_CW+:BANK_CW] = free_count;
    end
  endgenerate

  assign pool_ready = &pool_head_valid;

  // Read data, corrected in the cycle after the read
  always @(posedge clk) begin
    if (!rst_n) begin
      read_done_reg <= 1'b0;
    end else begin
      read_done_reg <= s_read_valid;
    end
  end

  always @(posedge clk) begin
    if (s_read_valid) begin
      read_bank_reg <= read_bank;
      read_cell_reg <= s_read_cell;
    end
  end

  assign read_code = read_bank_reg ? bank_rdata[1] : bank_rdata[0];

  lpps_secded_dec #(
      .DATA_W(DATA_W),
      .ECC_W (ECC_W)
  ) u_dec (
      .code      (read_code),
      .data      (m_read_data),
      .syndrome  (read_syndrome),
      .err_single(dec_err_single),
      .err_double(dec_err_double)
  );

  assign m_read_err_single   = read_done_reg && dec_err_single;
  assign m_read_err_double   = read_done_reg && dec_err_double;
  assign m_read_err_cell     = read_cell_reg;
  assign m_read_err_syndrome = read_syndrome;

  // Cell links
  lpps_ecc_table #(
      .DEPTH     (IBUF_CELLS),
      .WIDTH     (IBUF_AW),
      .READ_FLAGS(1)
  ) u_link_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_en          (s_read_valid && s_read_link),
      .rd_addr        (s_read_cell),
      .rd_data        (m_read_next),
      .rd_err_single  (link_err_single),
      .rd_err_double  (link_err_double),
      .rd_err_addr    (link_err_addr),
      .rd_err_syndrome(link_err_syndrome),
      .wr_en          (s_write_accept && s_write_link),
      .wr_addr        (s_write_link_from),
      .wr_data        (m_write_cell)
  );

  // Read counts
`ifdef LPPS_NO_MCAST
  // Every read frees its cell, in the beat-0 cycle
  reg free_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= 1'b0;
    end else begin
      free_reg <= read_done_reg;
    end
  end

  assign m_read_free = free_reg;
  assign count_err_single = 2'b00;
  assign count_err_double = 2'b00;
  assign count_err_row[0] = {ROW_W{1'b0}};
  assign count_err_row[1] = {ROW_W{1'b0}};
  assign count_err_syndrome[0] = {SYN_W{1'b0}};
  assign count_err_syndrome[1] = {SYN_W{1'b0}};

  wire unused_count_inputs;
  assign unused_count_inputs = |{1'b0, s_read_fanout, pool_head_fresh};
`else
  // A multicast copy reads the count of its cell in the cycle after the cell
  // read, from the registered address, and the count stage after it writes
  // back count + 1, or 0 after the last copy. The copy that finds the count
  // equal to its fan-out less one frees the cell, in its beat-0 cycle.
  localparam FANOUT_W = `LPPS_PORT_W;
  localparam [FANOUT_W-1:0] UNICAST = {FANOUT_W{1'b0}};
  localparam [FANOUT_W-1:0] ONE_COPY = 1;

  reg  [FANOUT_W-1:0] read_fanout_reg;
  reg                 count_valid_reg;
  reg                 count_shared_reg;
  reg  [ IBUF_AW-1:0] count_cell_reg;
  reg  [FANOUT_W-1:0] count_fanout_reg;
  reg  [         1:0] fresh_valid_reg;
  reg  [         1:0] fresh_bank_reg;
  reg  [   ROW_W-1:0] fresh_row_reg    [0:1];
  reg  [FANOUT_W-1:0] update_count_reg;
  wire [FANOUT_W-1:0] bank_count       [0:1];
  reg                 forward_reg;
  reg                 free_reg;
  wire                counting;
  wire                counted;
  wire                forward;
  wire                forward_last;
  wire [FANOUT_W-1:0] count_seen;
  wire                last_copy;
  wire [FANOUT_W-1:0] count_next;
  wire [         1:0] bank_last;
  wire                read_last;

  always @(posedge clk) begin
    if (s_read_valid) begin
      read_fanout_reg <= s_read_fanout;
    end
  end

  assign counting = read_done_reg && (read_fanout_reg != UNICAST);

  // The first use of a cell after reset clears its count, two cycles after
  // the allocation. That write always lands in the bank that the count update
  // of the same cycle does not touch, because the update belongs to the read
  // of the allocation cycle, which held the other bank.
  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_valid_reg <= 2'b00;
      count_valid_reg <= 1'b0;
    end else begin
      fresh_valid_reg <= {fresh_valid_reg[0], s_write_accept && pool_head_fresh[write_bank]};
      count_valid_reg <= read_done_reg;
    end
  end

  always @(posedge clk) begin
    if (s_write_accept) begin
      fresh_bank_reg[0] <= write_bank;
      fresh_row_reg[0]  <= write_row;
    end
    fresh_bank_reg[1] <= fresh_bank_reg[0];
    fresh_row_reg[1]  <= fresh_row_reg[0];
    if (read_done_reg) begin
      count_shared_reg <= (read_fanout_reg != UNICAST);
      count_cell_reg   <= read_cell_reg;
      count_fanout_reg <= read_fanout_reg;
    end
    if (counted) begin
      update_count_reg <= count_next;
    end
  end

  // A count written last cycle is not yet in the RAM word read for this cycle,
  // so it is forwarded. Whether to forward, and whether the forwarded count
  // frees the cell, are decided a cycle ahead from the count stage.
  assign counted = count_valid_reg && count_shared_reg;
  assign forward = counted && (count_cell_reg == read_cell_reg);
  assign forward_last = (count_next == read_fanout_reg);

  always @(posedge clk) begin
    if (read_done_reg) begin
      forward_reg <= forward;
    end
  end

  // The free strobe goes to the ingress in the beat-0 cycle straight from a
  // register, so the count of the read bank is compared here, as it is read
  assign read_last = read_cell_reg[0] ? bank_last[1] : bank_last[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= 1'b0;
    end else begin
      free_reg <= read_done_reg &&
          ((read_fanout_reg == UNICAST) || (forward ? forward_last : read_last));
    end
  end

  assign count_seen  = forward_reg ? update_count_reg : bank_count[count_cell_reg[0]];
  assign last_copy   = (count_seen == count_fanout_reg);
  assign count_next  = last_copy ? {FANOUT_W{1'b0}} : count_seen + ONE_COPY;

  assign m_read_free = free_reg;

  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_count
      wire updating;
      wire clearing;

      assign updating = counted && (count_cell_reg[0] == bank);
      assign clearing = fresh_valid_reg[1] && (fresh_bank_reg[1] == bank);

      // The counts are held in flops here rather than in a table, so that the
      // compare with the fan-out is registered with the read. At full size a
      // bank is 4,096 bits, which a table would keep in flops without check
      // bits as well.
      reg [FANOUT_W-1:0] count_mem      [0:BANK_CELLS-1];
      reg [FANOUT_W-1:0] read_count_reg;

      always @(posedge clk) begin
        if (updating || clearing) begin
          count_mem[updating ? count_cell_reg[IBUF_AW-1:1] : fresh_row_reg[1]] <=
              updating ? count_next : {FANOUT_W{1'b0}};
        end
        if (counting && (read_bank_reg == bank)) begin
          read_count_reg <= count_mem[read_cell_reg[IBUF_AW-1:1]];
        end
      end

      assign bank_count[bank] = read_count_reg;
      assign bank_last[bank] = (count_mem[read_cell_reg[IBUF_AW-1:1]] == read_fanout_reg);
      assign count_err_single[bank] = 1'b0;
      assign count_err_double[bank] = 1'b0;
      assign count_err_row[bank] = {ROW_W{1'b0}};
      assign count_err_syndrome[bank] = {SYN_W{1'b0}};
    end
  endgenerate
`endif

  // Side-table errors, reported one at a time: uncorrectable first, then the
  // link table, the free lists and the read counts in that order
  localparam NUM_TABLES = 5;
  localparam TABLE_W = `LPPS_ERR_TABLE_W;

  wire    [NUM_TABLES-1:0] source_single;
  wire    [NUM_TABLES-1:0] source_double;
  wire    [   IBUF_AW-1:0] source_addr     [0:NUM_TABLES-1];
  wire    [     SYN_W-1:0] source_syndrome [0:NUM_TABLES-1];
  wire    [   TABLE_W-1:0] source_table    [0:NUM_TABLES-1];
  reg     [   IBUF_AW-1:0] report_addr;
  reg     [     SYN_W-1:0] report_syndrome;
  reg     [   TABLE_W-1:0] report_table;
  integer                  table_index;

  assign source_single = {count_err_single, pool_err_single, link_err_single};
  assign source_double = {count_err_double, pool_err_double, link_err_double};
  assign source_addr[0] = link_err_addr;
  assign source_addr[1] = {1'b0, pool_err_row[0]};
  assign source_addr[2] = {1'b0, pool_err_row[1]};
  assign source_addr[3] = {1'b0, count_err_row[0]};
  assign source_addr[4] = {1'b0, count_err_row[1]};
  assign source_syndrome[0] = link_err_syndrome;
  assign source_syndrome[1] = pool_err_syndrome[0];
  assign source_syndrome[2] = pool_err_syndrome[1];
  assign source_syndrome[3] = count_err_syndrome[0];
  assign source_syndrome[4] = count_err_syndrome[1];
  assign source_table[0] = `LPPS_TABLE_CELL_LINK;
  assign source_table[1] = `LPPS_TABLE_FREE_RING;
  assign source_table[2] = `LPPS_TABLE_FREE_RING;
  assign source_table[3] = `LPPS_TABLE_READ_COUNT;
  assign source_table[4] = `LPPS_TABLE_READ_COUNT;

  always @(*) begin
    report_addr     = {IBUF_AW{1'b0}};
    report_syndrome = {SYN_W{1'b0}};
    report_table    = `LPPS_TABLE_NONE;
    for (table_index = NUM_TABLES - 1; table_index >= 0; table_index = table_index - 1) begin
      if (source_single[table_index] && (source_double == {NUM_TABLES{1'b0}})) begin
        report_addr     = source_addr[table_index];
        report_syndrome = source_syndrome[table_index];
        report_table    = source_table[table_index];
      end
    end
    for (table_index = NUM_TABLES - 1; table_index >= 0; table_index = table_index - 1) begin
      if (source_double[table_index]) begin
        report_addr     = source_addr[table_index];
        report_syndrome = source_syndrome[table_index];
        report_table    = source_table[table_index];
      end
    end
  end

  assign table_err_single   = |source_single;
  assign table_err_double   = |source_double;
  assign table_err_addr     = report_addr;
  assign table_err_syndrome = report_syndrome;
  assign table_err_table    = report_table;

endmodule
