// Link receiver alignment FIFO
//
// Two accepted cells wait here for the die's slot phase. The head cell starts
// when slot_phase is one before RELEASE_PHASE, so its beat 0 leaves the output
// register at RELEASE_PHASE, and its entry is freed with beat 3. A flush drops
// every waiting cell but lets a cell already leaving finish, so the die never
// sees part of a cell.
`include "lpps_defs.vh"

module lpps_link_rx_align #(
    parameter RELEASE_PHASE = 0
) (
    input wire clk,
    input wire rst_n,

    input wire [`LPPS_PHASE_W-1:0] slot_phase,
    input wire                     flush,

    input wire                    wr_en,
    input wire [`LPPS_CELL_W-1:0] wr_data,
    input wire [ `LPPS_HDR_W-1:0] wr_hdr,

    output wire                    m_valid,
    output wire                    m_sop,
    output wire [`LPPS_BEAT_W-1:0] m_data,
    output wire [ `LPPS_HDR_W-1:0] m_hdr,

    output wire [1:0] count,
    output wire       overflow
);

  localparam ENTRIES = 2;
  localparam BEAT_W = `LPPS_BEAT_W;
  localparam [1:0] LAST_BEAT = 2'd3;
  localparam [`LPPS_PHASE_W-1:0] START_PHASE = RELEASE_PHASE - 1;

  reg [`LPPS_CELL_W-1:0] data_reg [0:ENTRIES-1];
  reg [ `LPPS_HDR_W-1:0] hdr_reg  [0:ENTRIES-1];
  reg                    wr_ptr_reg;
  reg                    rd_ptr_reg;
  reg [             1:0] count_reg;

  // Release sequence
  reg        leaving_reg;
  reg  [1:0] beat_reg;
  wire       start;
  wire       leaving;
  wire [1:0] beat;
  wire       pop;

  assign start   = !leaving_reg && !flush && (count_reg != 2'd0) && (slot_phase == START_PHASE);
  assign leaving = start || leaving_reg;
  assign beat    = start ? 2'd0 : beat_reg;
  assign pop     = leaving && (beat == LAST_BEAT);

  always @(posedge clk) begin
    if (!rst_n) begin
      leaving_reg <= 1'b0;
      beat_reg    <= 2'd0;
    end else begin
      leaving_reg <= leaving && !pop;
      beat_reg    <= beat + 2'd1;
    end
  end

  // Entries
  always @(posedge clk) begin
    if (wr_en) begin
      data_reg[wr_ptr_reg] <= wr_data;
      hdr_reg[wr_ptr_reg]  <= wr_hdr;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= 1'b0;
      rd_ptr_reg <= 1'b0;
      count_reg  <= 2'd0;
    end else if (flush) begin
      wr_ptr_reg <= leaving ? !rd_ptr_reg : rd_ptr_reg;
      rd_ptr_reg <= pop ? !rd_ptr_reg : rd_ptr_reg;
      count_reg  <= (leaving && !pop) ? 2'd1 : 2'd0;
    end else begin
      wr_ptr_reg <= wr_ptr_reg ^ wr_en;
      rd_ptr_reg <= rd_ptr_reg ^ pop;
      count_reg  <= count_reg + {1'b0, wr_en} - {1'b0, pop};
    end
  end

  // Output register
  reg              out_valid_reg;
  reg              out_sop_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg [`LPPS_HDR_W-1:0] out_hdr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_sop_reg   <= 1'b0;
    end else begin
      out_valid_reg <= leaving;
      out_sop_reg   <= start;
    end
  end

  always @(posedge clk) begin
    out_data_reg <= data_reg[rd_ptr_reg][beat*BEAT_W+:BEAT_W];
    if (start) begin
      out_hdr_reg <= hdr_reg[rd_ptr_reg];
    end
  end

  assign m_valid  = out_valid_reg;
  assign m_sop    = out_sop_reg;
  assign m_data   = out_data_reg;
  assign m_hdr    = out_hdr_reg;
  assign count    = count_reg;
  assign overflow = wr_en && (count_reg == ENTRIES) && !pop;

endmodule
