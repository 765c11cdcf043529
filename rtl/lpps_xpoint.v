// Two-cell crosspoint buffer
`include "lpps_defs.vh"

module lpps_xpoint (
    input wire clk,
    input wire rst_n,

    input wire                     s_valid,
    input wire                     s_sop,
    input wire [`LPPS_PHASE_W-1:0] s_beat,
    input wire [ `LPPS_BEAT_W-1:0] s_data,
    input wire [  `LPPS_HDR_W-1:0] s_hdr,

    input  wire                     read_take,
    input  wire                     read_done,
    input  wire [`LPPS_PHASE_W-1:0] read_beat,
    output wire [ `LPPS_BEAT_W-1:0] m_data,
    output wire [  `LPPS_HDR_W-1:0] m_hdr,
    output wire [              1:0] m_cells
);

  localparam WORDS = 2 * `LPPS_BEATS_PER_CELL;
  localparam integer LAST_BEAT_INT = `LPPS_BEATS_PER_CELL - 1;
  localparam [`LPPS_PHASE_W-1:0] LAST_BEAT = LAST_BEAT_INT[`LPPS_PHASE_W-1:0];

  reg  [`LPPS_BEAT_W-1:0] word_reg       [0:WORDS-1];
  reg  [ `LPPS_HDR_W-1:0] hdr_reg        [      0:1];
  reg  [             1:0] cells_reg;
  reg                     write_half_reg;
  reg                     read_half_reg;

  wire                    arrive;

  assign arrive = s_valid && s_sop;

  // Cells written and not yet taken
  always @(posedge clk) begin
    if (!rst_n) begin
      cells_reg <= 2'd0;
    end else if (arrive && !read_take) begin
      cells_reg <= cells_reg + 2'd1;
    end else if (read_take && !arrive) begin
      cells_reg <= cells_reg - 2'd1;
    end
  end

  // Half pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      write_half_reg <= 1'b0;
      read_half_reg  <= 1'b0;
    end else begin
      if (s_valid && (s_beat == LAST_BEAT)) begin
        write_half_reg <= !write_half_reg;
      end
      if (read_done) begin
        read_half_reg <= !read_half_reg;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (s_valid) begin
      word_reg[{write_half_reg, s_beat}] <= s_data;
    end
    if (arrive) begin
      hdr_reg[write_half_reg] <= s_hdr;
    end
  end

  assign m_data  = word_reg[{read_half_reg, read_beat}];
  assign m_hdr   = hdr_reg[read_half_reg];
  assign m_cells = cells_reg;

endmodule
