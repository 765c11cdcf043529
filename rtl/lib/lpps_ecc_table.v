// SECDED protected side table, one read and one write port
`include "lpps_defs.vh"

// A 1R1W RAM whose words carry SECDED check bits when the table is large
// enough to map to a register file macro, and none when it stays in flops.
// Read data is corrected in the cycle after the read and held until the next
// read. With READ_FLAGS set, the flags are raised only in the cycle after a
// read, so a held word is reported once, together with the address it came from.
module lpps_ecc_table #(
    parameter DEPTH      = 2048,
    parameter WIDTH      = 16,
    parameter READ_FLAGS = 0,
    parameter AW         = $clog2(DEPTH)
) (
    input wire clk,
    input wire rst_n,

    input  wire                       rd_en,
    input  wire [             AW-1:0] rd_addr,
    output wire [          WIDTH-1:0] rd_data,
    output wire                       rd_err_single,
    output wire                       rd_err_double,
    output wire [             AW-1:0] rd_err_addr,
    output wire [`LPPS_ERR_SYN_W-1:0] rd_err_syndrome,

    input wire             wr_en,
    input wire [   AW-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data
);

  localparam MAX_FLOP_BITS = 4096;

  // Check bits of an extended Hamming code over a word
  function integer secded_width;
    input integer data_width;
    integer checks;
    begin
      checks = 1;
      while ((1 << checks) < data_width + checks + 1) begin
        checks = checks + 1;
      end
      secded_width = checks + 1;
    end
  endfunction

  generate
    if (DEPTH * WIDTH > MAX_FLOP_BITS) begin : g_ecc
      localparam ECC_W = secded_width(WIDTH);
      localparam CODE_W = WIDTH + ECC_W;

      wire [CODE_W-1:0] write_code;
      wire [CODE_W-1:0] read_code;
      wire [ ECC_W-1:0] syndrome;
      wire              err_single;
      wire              err_double;
      reg               read_done_reg;
      reg  [    AW-1:0] read_addr_reg;

      lpps_secded_enc #(
          .DATA_W(WIDTH),
          .ECC_W (ECC_W)
      ) u_enc (
          .data(wr_data),
          .code(write_code)
      );

      lpps_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(CODE_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(read_code),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(write_code)
      );

      lpps_secded_dec #(
          .DATA_W(WIDTH),
          .ECC_W (ECC_W)
      ) u_dec (
          .code      (read_code),
          .data      (rd_data),
          .syndrome  (syndrome),
          .err_single(err_single),
          .err_double(err_double)
      );

      // Read tracking
      always @(posedge clk) begin
        if (!rst_n) begin
          read_done_reg <= 1'b0;
        end else begin
          read_done_reg <= rd_en;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          read_addr_reg <= rd_addr;
        end
      end

      if (READ_FLAGS != 0) begin : g_read_flags
        assign rd_err_single = read_done_reg && err_single;
        assign rd_err_double = read_done_reg && err_double;
      end else begin : g_held_flags
        wire unused_read_done;

        assign unused_read_done = read_done_reg;
        assign rd_err_single = err_single;
        assign rd_err_double = err_double;
      end

      assign rd_err_addr     = read_addr_reg;
      assign rd_err_syndrome = {{(`LPPS_ERR_SYN_W - ECC_W) {1'b0}}, syndrome};

    end else begin : g_plain
      lpps_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );

      wire unused_reset;

      assign unused_reset    = rst_n;
      assign rd_err_single   = 1'b0;
      assign rd_err_double   = 1'b0;
      assign rd_err_addr     = {AW{1'b0}};
      assign rd_err_syndrome = {`LPPS_ERR_SYN_W{1'b0}};
    end
  endgenerate

endmodule
