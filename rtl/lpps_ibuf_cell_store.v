// Input buffer cell store
//
// Cells live in two single-port banks with their own free pools, and a cell
// index carries its bank in bit 0. The read is fixed by the slot schedule and
// always gets its bank, so the write goes to the other bank and waits a cycle
// when that bank has no free cell. With no read we write the bank with more
// free cells. The cell-link table chains the cells of a packet.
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

    input  wire                    s_read_valid,
    input  wire [     IBUF_AW-1:0] s_read_cell,
    input  wire                    s_read_link,
    output wire [`LPPS_CELL_W-1:0] m_read_data,
    output wire                    m_read_err_single,
    output wire                    m_read_err_double,
    output wire [     IBUF_AW-1:0] m_read_next,

    input wire               s_free_valid,
    input wire [IBUF_AW-1:0] s_free_cell,

    output wire pool_ready,
    output wire table_err_single,
    output wire table_err_double
);

  localparam NUM_BANKS = 2;
  localparam BANK_CELLS = IBUF_CELLS / NUM_BANKS;
  localparam ROW_W = IBUF_AW - 1;
  localparam CODE_W = `LPPS_CELL_CODE_W;
  localparam DATA_W = `LPPS_CELL_W;
  localparam ECC_W = `LPPS_CELL_ECC_W;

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
  wire [   CODE_W-1:0] read_code;
  wire [    ECC_W-1:0] unused_syndrome;
  wire                 dec_err_single;
  wire                 dec_err_double;
  wire [          1:0] pool_head_valid;
  wire [    ROW_W-1:0] pool_head_row   [0:1];
  wire [   CODE_W-1:0] bank_rdata      [0:1];
  wire [          1:0] pool_err_single;
  wire [          1:0] pool_err_double;
  wire                 link_err_single;
  wire                 link_err_double;

  assign read_bank = s_read_cell[0];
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
          .clk       (clk),
          .rst_n     (rst_n),
          .head_valid(pool_head_valid[bank]),
          .head_index(pool_head_row[bank]),
          .alloc     (writing),
          .free_valid(freeing),
          .free_index(s_free_cell[IBUF_AW-1:1]),
          .free_count(free_count),
          .err_single(pool_err_single[bank]),
          .err_double(pool_err_double[bank])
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
    end
  end

  assign read_code = read_bank_reg ? bank_rdata[1] : bank_rdata[0];

  lpps_secded_dec #(
      .DATA_W(DATA_W),
      .ECC_W (ECC_W)
  ) u_dec (
      .code      (read_code),
      .data      (m_read_data),
      .syndrome  (unused_syndrome),
      .err_single(dec_err_single),
      .err_double(dec_err_double)
  );

  assign m_read_err_single = read_done_reg && dec_err_single;
  assign m_read_err_double = read_done_reg && dec_err_double;

  // Cell links
  lpps_ibuf_ecc_ram #(
      .DEPTH(IBUF_CELLS),
      .WIDTH(IBUF_AW)
  ) u_link_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_en        (s_read_valid && s_read_link),
      .rd_addr      (s_read_cell),
      .rd_data      (m_read_next),
      .rd_err_single(link_err_single),
      .rd_err_double(link_err_double),
      .wr_en        (s_write_accept && s_write_link),
      .wr_addr      (s_write_link_from),
      .wr_data      (m_write_cell)
  );

  assign table_err_single = link_err_single || (|pool_err_single);
  assign table_err_double = link_err_double || (|pool_err_double);

endmodule
