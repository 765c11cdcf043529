// Single-port RAM wrapper
//
// Arrays of up to 4,096 bits are flops. Larger arrays are tiled from the ASAP7
// single-port SRAM macros: we pick the macro that gives the smallest total
// area, halo included, pad the word to a whole number of macro columns and
// decode the upper address bits into one row of macros. The macros only
// promise read data in the cycle after a read, so a hold register keeps
// rdata stable until the next read.
module lpps_ram_sp #(
    parameter DEPTH = 1024,
    parameter WIDTH = 523,
    parameter AW    = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  localparam MAX_FLOP_BITS = 4096;

  `include "lpps_macro_select.vh"

  generate
    if (DEPTH * WIDTH <= MAX_FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros
      localparam MACRO = best_macro(RAM_32X46, RAM_2048X39);
      localparam TILE_DEPTH = macro_depth(MACRO);
      localparam TILE_WIDTH = macro_width(MACRO);
      localparam TILE_AW = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam PAD_W = COLS * TILE_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam EXT_AW = TILE_AW + ROW_W;

      wire [    EXT_AW-1:0] addr_ext;
      wire [   TILE_AW-1:0] tile_addr;
      wire [     ROW_W-1:0] addr_row;
      wire [     PAD_W-1:0] wdata_pad;
      wire [ROWS*PAD_W-1:0] tile_rdata;
      wire [      ROWS-1:0] row_hit;
      wire                  read;
      reg                   read_done_reg;
      reg  [      ROWS-1:0] read_row_reg;
      reg  [     WIDTH-1:0] hold_reg;
      reg  [     PAD_W-1:0] row_rdata;

      // Address split
      assign addr_ext[AW-1:0] = addr;
      if (EXT_AW > AW) begin : g_addr_pad
        assign addr_ext[EXT_AW-1:AW] = {(EXT_AW - AW) {1'b0}};
      end
      assign tile_addr = addr_ext[TILE_AW-1:0];
      assign addr_row = addr_ext[EXT_AW-1:TILE_AW];

      assign wdata_pad[WIDTH-1:0] = wdata;
      if (PAD_W > WIDTH) begin : g_data_pad
        assign wdata_pad[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      // Macro array
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ADDR = row;
        wire row_enable;

        assign row_hit[row] = (addr_row == ROW_ADDR);
        assign row_enable   = en && row_hit[row];

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO == RAM_32X46) begin : g_ram
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row*PAD_W+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (MACRO == RAM_128X64) begin : g_ram
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row*PAD_W+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (MACRO == RAM_256X64) begin : g_ram
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row*PAD_W+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (MACRO == RAM_256X128) begin : g_ram
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row*PAD_W+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (MACRO == RAM_256X256) begin : g_ram
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row*PAD_W+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (MACRO == RAM_512X8) begin : g_ram
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row*PAD_W+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (MACRO == RAM_2048X39) begin : g_ram
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row*PAD_W+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end

      // Read row select and hold
      assign read = en && !we;

      always @(posedge clk) begin
        read_done_reg <= read;
        if (read) begin
          read_row_reg <= row_hit;
        end
        if (read_done_reg) begin
          hold_reg <= row_rdata[WIDTH-1:0];
        end
      end

      integer row_index;
      always @(*) begin
        row_rdata = {PAD_W{1'b0}};
        for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
          row_rdata = row_rdata | (tile_rdata[row_index*PAD_W+:PAD_W] & {PAD_W{read_row_reg[row_index]}});
        end
      end

      assign rdata = read_done_reg ? row_rdata[WIDTH-1:0] : hold_reg;

      if (PAD_W > WIDTH) begin : g_unused
        wire [PAD_W-WIDTH-1:0] unused_pad;
        assign unused_pad = row_rdata[PAD_W-1:WIDTH];
      end
    end
  endgenerate

endmodule
