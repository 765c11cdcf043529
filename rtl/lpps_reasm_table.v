// Egress side table, one read and one write port
`include "lpps_defs.vh"

// A 1R1W RAM whose words carry SECDED check bits when the table is large
// enough to map to a register file macro, and none when it stays in flops.
// Read data is corrected and comes with the decoder flags and syndrome in the
// cycle after the read, and is held until the next read.
module lpps_reasm_table #(
    parameter DEPTH = 2048,
    parameter WIDTH = 11,
    parameter AW    = $clog2(DEPTH)
) (
    input wire clk,

    input  wire                       rd_en,
    input  wire [             AW-1:0] rd_addr,
    output wire [          WIDTH-1:0] rd_data,
    output wire                       rd_err_single,
    output wire                       rd_err_double,
    output wire [`LPPS_ERR_SYN_W-1:0] rd_syndrome,

    input wire             wr_en,
    input wire [   AW-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data
);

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

  localparam MAX_FLOP_BITS = 4096;
  localparam USE_ECC = (DEPTH * WIDTH > MAX_FLOP_BITS);
  localparam ECC_W = secded_width(WIDTH);

  generate
    if (USE_ECC) begin : g_ecc
      localparam CODE_W = WIDTH + ECC_W;

      wire [CODE_W-1:0] write_code;
      wire [CODE_W-1:0] read_code;
      wire [ ECC_W-1:0] syndrome;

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
          .err_single(rd_err_single),
          .err_double(rd_err_double)
      );

      assign rd_syndrome = {{(`LPPS_ERR_SYN_W - ECC_W) {1'b0}}, syndrome};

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

      assign rd_err_single = 1'b0;
      assign rd_err_double = 1'b0;
      assign rd_syndrome   = {`LPPS_ERR_SYN_W{1'b0}};
    end
  endgenerate

endmodule
