// Crosspoint buffer of XP_CELLS cells
//
// Two cells sit in flops and are read in the same cycle. A deeper crosspoint
// is a 1R1W RAM of SECDED words, read one cycle after its read beat, with its
// check bits made per row and checked per output by the plane. In both cases a
// cell can be read from the cycle after its beat 0 was written.
`include "lpps_defs.vh"

module lpps_xpoint #(
    parameter XP_CELLS = `LPPS_XP_CELLS_SINGLE,
    parameter DATA_W   = `LPPS_BEAT_W,
    parameter HDR_W    = `LPPS_HDR_W,
    parameter CELLS_W  = $clog2(XP_CELLS + 1)
) (
    input wire clk,
    input wire rst_n,
    input wire s_flush,

    input wire                     s_valid,
    input wire                     s_sop,
    input wire [`LPPS_PHASE_W-1:0] s_beat,
    input wire [       DATA_W-1:0] s_data,
    input wire [        HDR_W-1:0] s_hdr,

    input  wire                        read_enable,
    input  wire                        read_take,
    input  wire                        read_done,
    input  wire [   `LPPS_PHASE_W-1:0] read_beat,
    output wire [          DATA_W-1:0] m_data,
    output wire [           HDR_W-1:0] m_hdr,
    output wire [         CELLS_W-1:0] m_cells,
    output wire [`LPPS_XP_COUNT_W-1:0] m_take_count
);

  localparam integer LAST_BEAT_INT = `LPPS_BEATS_PER_CELL - 1;
  localparam [`LPPS_PHASE_W-1:0] LAST_BEAT = LAST_BEAT_INT[`LPPS_PHASE_W-1:0];

  reg  [CELLS_W-1:0] cells_reg;
  wire               arrive;

  assign arrive = s_valid && s_sop;

  // Cells written and not yet taken
  always @(posedge clk) begin
    if (!rst_n || s_flush) begin
      cells_reg <= {CELLS_W{1'b0}};
    end else if (arrive && !read_take) begin
      cells_reg <= cells_reg + 1'b1;
    end else if (read_take && !arrive) begin
      cells_reg <= cells_reg - 1'b1;
    end
  end

  assign m_cells = cells_reg;

  generate
    if (XP_CELLS == 2) begin : g_flops
      localparam WORDS = 2 * `LPPS_BEATS_PER_CELL;

      reg  [DATA_W-1:0] word_reg           [0:WORDS-1];
      reg  [ HDR_W-1:0] hdr_reg            [      0:1];
      reg               write_half_reg;
      reg               read_half_reg;
      wire              unused_read_enable;

      assign unused_read_enable = read_enable;

      // Half pointers
      always @(posedge clk) begin
        if (!rst_n || s_flush) begin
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

      // With eight beats a cell's beat 0 can land in a half in the cycle its
      // last beat is read. That is safe word by word only, so the header is
      // taken by the output scheduler with beat 0 and nothing per half is
      // kept beyond it.
      always @(posedge clk) begin
        if (s_valid) begin
          word_reg[{write_half_reg, s_beat}] <= s_data;
        end
        if (arrive) begin
          hdr_reg[write_half_reg] <= s_hdr;
        end
      end

      assign m_data       = word_reg[{read_half_reg, read_beat}];
      assign m_hdr        = hdr_reg[read_half_reg];
      assign m_take_count = {`LPPS_XP_COUNT_W{1'b0}};

    end else begin : g_ram
      localparam SLOT_W = $clog2(XP_CELLS);
      localparam integer LAST_SLOT_INT = XP_CELLS - 1;
      localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_INT[SLOT_W-1:0];
      localparam WORDS = XP_CELLS * `LPPS_BEATS_PER_CELL;
      localparam ADDR_W = SLOT_W + `LPPS_PHASE_W;
      localparam WORD_W = HDR_W + DATA_W;

      reg  [          SLOT_W-1:0] write_slot_reg;
      reg  [          SLOT_W-1:0] read_slot_reg;
      reg  [`LPPS_XP_COUNT_W-1:0] take_count_reg;
      wire [          WORD_W-1:0] read_word;

      // Cells taken, modulo 2^LPPS_XP_COUNT_W, for the link
      always @(posedge clk) begin
        if (!rst_n || s_flush) begin
          take_count_reg <= {`LPPS_XP_COUNT_W{1'b0}};
        end else if (read_take) begin
          take_count_reg <= take_count_reg + 1'b1;
        end
      end

      // Slot pointers, modulo XP_CELLS
      always @(posedge clk) begin
        if (!rst_n || s_flush) begin
          write_slot_reg <= {SLOT_W{1'b0}};
          read_slot_reg  <= {SLOT_W{1'b0}};
        end else begin
          if (s_valid && (s_beat == LAST_BEAT)) begin
            write_slot_reg <= (write_slot_reg == LAST_SLOT) ? {SLOT_W{1'b0}} : write_slot_reg + 1'b1;
          end
          if (read_done) begin
            read_slot_reg <= (read_slot_reg == LAST_SLOT) ? {SLOT_W{1'b0}} : read_slot_reg + 1'b1;
          end
        end
      end

      // Every beat is written with the header code beside it. Only the word
      // of beat 0 holds a header that is read.
      lpps_ram_1r1w #(
          .DEPTH(WORDS),
          .WIDTH(WORD_W),
          .AW   (ADDR_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (read_enable),
          .rd_addr({read_slot_reg, read_beat}),
          .rd_data(read_word),
          .wr_en  (s_valid),
          .wr_addr({write_slot_reg, s_beat}),
          .wr_data({s_hdr, s_data})
      );

      assign m_data       = read_word[DATA_W-1:0];
      assign m_hdr        = read_word[WORD_W-1:DATA_W];
      assign m_take_count = take_count_reg;
    end
  endgenerate

endmodule
