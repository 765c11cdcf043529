// One-read one-write RAM wrapper
//
// Arrays of up to 4,096 bits are flops. Larger arrays are tiled from the ASAP7
// register file macros with the write mask tied high: we pick the macro that
// gives the smallest total area, halo included, and decode the upper address
// bits of each port into one row of macros. A read and a write of the same
// word in one cycle return the old word. A hold register keeps rd_data stable
// until the next read because the macros only drive it for one cycle.
module lpps_ram_1r1w #(
    parameter DEPTH = 2048,
    parameter WIDTH = 32,
    parameter AW    = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rd_en,
    input  wire [   AW-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data,
    input  wire             wr_en,
    input  wire [   AW-1:0] wr_addr,
    input  wire [WIDTH-1:0] wr_data
);

  localparam MAX_FLOP_BITS = 4096;

  `include "lpps_macro_select.vh"

  generate
    if (DEPTH * WIDTH <= MAX_FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem_reg     [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macros
      // The 128x64 register file routes clean only with the keep-out over its
      // pin edge that the layout flow adds (flow/regfile_pins.tcl).
      localparam MACRO = best_macro(REGFILE_32X46, REGFILE_128X64);
      localparam TILE_DEPTH = macro_depth(MACRO);
      localparam TILE_WIDTH = macro_width(MACRO);
      localparam TILE_AW = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam PAD_W = COLS * TILE_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam EXT_AW = TILE_AW + ROW_W;

      wire [    EXT_AW-1:0] rd_addr_ext;
      wire [    EXT_AW-1:0] wr_addr_ext;
      wire [   TILE_AW-1:0] rd_tile_addr;
      wire [   TILE_AW-1:0] wr_tile_addr;
      wire [     ROW_W-1:0] rd_row;
      wire [     ROW_W-1:0] wr_row;
      wire [     PAD_W-1:0] wr_data_pad;
      wire [     PAD_W-1:0] write_mask;
      wire [ROWS*PAD_W-1:0] tile_rdata;
      wire [      ROWS-1:0] rd_row_hit;
      reg                   read_done_reg;
      reg  [      ROWS-1:0] read_row_reg;
      reg  [     WIDTH-1:0] hold_reg;
      reg  [     PAD_W-1:0] row_rdata;

      // Address split
      assign rd_addr_ext[AW-1:0] = rd_addr;
      assign wr_addr_ext[AW-1:0] = wr_addr;
      if (EXT_AW > AW) begin : g_addr_pad
        assign rd_addr_ext[EXT_AW-1:AW] = {(EXT_AW - AW) {1'b0}};
        assign wr_addr_ext[EXT_AW-1:AW] = {(EXT_AW - AW) {1'b0}};
      end
      assign rd_tile_addr           = rd_addr_ext[TILE_AW-1:0];
      assign wr_tile_addr           = wr_addr_ext[TILE_AW-1:0];
      assign rd_row                 = rd_addr_ext[EXT_AW-1:TILE_AW];
      assign wr_row                 = wr_addr_ext[EXT_AW-1:TILE_AW];

      assign wr_data_pad[WIDTH-1:0] = wr_data;
      if (PAD_W > WIDTH) begin : g_data_pad
        assign wr_data_pad[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end
      assign write_mask = {PAD_W{1'b1}};

      // Macro array
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ADDR = row;
        wire read_enable;
        wire write_enable;

        assign rd_row_hit[row] = (rd_row == ROW_ADDR);
        assign read_enable     = rd_en && rd_row_hit[row];
        assign write_enable    = wr_en && (wr_row == ROW_ADDR);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO == REGFILE_32X46) begin : g_regfile
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (rd_tile_addr),
                .rdata_out(tile_rdata[row*PAD_W+col*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (wr_tile_addr),
                .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (write_mask[col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (MACRO == REGFILE_64X64) begin : g_regfile
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (rd_tile_addr),
                .rdata_out(tile_rdata[row*PAD_W+col*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (wr_tile_addr),
                .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (write_mask[col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (MACRO == REGFILE_128X64) begin : g_regfile
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (rd_tile_addr),
                .rdata_out(tile_rdata[row*PAD_W+col*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (wr_tile_addr),
                .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (write_mask[col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end

      // Read row select and hold
      always @(posedge clk) begin
        read_done_reg <= rd_en;
        if (rd_en) begin
          read_row_reg <= rd_row_hit;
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

      assign rd_data = read_done_reg ? row_rdata[WIDTH-1:0] : hold_reg;

      if (PAD_W > WIDTH) begin : g_unused
        wire [PAD_W-WIDTH-1:0] unused_pad;
        assign unused_pad = row_rdata[PAD_W-1:WIDTH];
      end
    end
  endgenerate

endmodule
