// Link receiver alignment FIFO
//
// Two accepted cells wait here for the die's slot phase, and the head cell
// leaves with beat 0 in a cycle with slot_phase == RELEASE_PHASE. The phase
// test is registered a cycle ahead and the beats are driven from an output
// register loaded the cycle before, so the outputs come from registers. The
// cell of a frame is written when the frame ends, whether or not it is
// accepted, and only accept counts it. The entry written is always free,
// because a lane ends a frame at most every four cycles and the head leaves
// within seven cycles of its own write. A flush drops the waiting cells, and a
// cell already leaving finishes, so the die never sees part of a cell.
`include "lpps_defs.vh"

module lpps_link_rx_align #(
    parameter RELEASE_PHASE = 0
) (
    input wire clk,
    input wire rst_n,

    input wire [`LPPS_PHASE_W-1:0] slot_phase,
    input wire                     flush,

    input wire                    wr_en,
    input wire                    accept,
    input wire [`LPPS_CELL_W-1:0] wr_data,
    input wire [ `LPPS_HDR_W-1:0] wr_hdr,

    output wire                    m_valid,
    output wire                    m_sop,
    output wire [`LPPS_BEAT_W-1:0] m_data,
    output wire [ `LPPS_HDR_W-1:0] m_hdr,

    output wire [1:0] count,
    output wire       leaving,
    output wire       overflow
);

  localparam ENTRIES = 2;
  localparam BEAT_W = `LPPS_BEAT_W;
  localparam [1:0] LAST_BEAT = 2'd3;
  localparam [`LPPS_PHASE_W-1:0] BEFORE_PHASE = RELEASE_PHASE - 1;

  reg [`LPPS_CELL_W-1:0] data_reg    [0:ENTRIES-1];
  reg [ `LPPS_HDR_W-1:0] hdr_reg     [0:ENTRIES-1];
  reg                    wr_ptr_reg;
  reg                    rd_ptr_reg;
  reg [             1:0] count_reg;
  reg                    release_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_reg <= 1'b0;
    end else begin
      release_reg <= (slot_phase == BEFORE_PHASE);
    end
  end

  // Release sequence
  reg        leaving_reg;
  reg  [1:0] beat_reg;
  wire       start;
  wire       busy;
  wire [1:0] beat;
  wire       pop;

  // The beat count rests at 0 between cells, so the data select never waits
  // for the start decision.
  assign start = release_reg && !leaving_reg && !flush && (count_reg != 2'd0);
  assign busy  = start || leaving_reg;
  assign beat  = beat_reg;
  assign pop   = busy && (beat == LAST_BEAT);

  always @(posedge clk) begin
    if (!rst_n) begin
      leaving_reg <= 1'b0;
      beat_reg    <= 2'd0;
    end else begin
      leaving_reg <= busy && !pop;
      if (busy) begin
        beat_reg <= beat_reg + 2'd1;
      end
    end
  end

  // Entries
  always @(posedge clk) begin
    if (wr_en) begin
      data_reg[wr_ptr_reg] <= wr_data;
      hdr_reg[wr_ptr_reg]  <= wr_hdr;
    end
  end

  // A flush keeps only a cell that is already leaving. The frame that takes
  // a lane up from seen is accepted while the flush is still on, into the
  // entry at rd_ptr_reg, because an empty FIFO has both pointers equal.
  wire keep;

  assign keep = leaving_reg && !pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= 1'b0;
      rd_ptr_reg <= 1'b0;
      count_reg  <= 2'd0;
    end else if (flush) begin
      wr_ptr_reg <= (rd_ptr_reg ^ pop ^ keep) ^ accept;
      rd_ptr_reg <= rd_ptr_reg ^ pop;
      count_reg  <= {1'b0, keep} + {1'b0, accept};
    end else begin
      wr_ptr_reg <= wr_ptr_reg ^ accept;
      rd_ptr_reg <= rd_ptr_reg ^ pop;
      count_reg  <= count_reg + {1'b0, accept} - {1'b0, pop};
    end
  end

  // Output register, loaded a cycle ahead with the beat the die sees next:
  // the next beat of the leaving cell, beat 0 of the next waiting cell, or
  // beat 0 of the frame that ends now when no other cell remains. That frame
  // may not be accepted, and then m_valid stays low over the loaded beat.
  reg  [     BEAT_W-1:0] out_data_reg;
  reg  [`LPPS_HDR_W-1:0] out_hdr_reg;
  wire                   next_rd_ptr;
  wire                   none_left;
  wire [            1:0] next_beat;

  assign next_rd_ptr = rd_ptr_reg ^ pop;
  assign next_beat   = beat + 2'd1;
  assign none_left   = flush || (count_reg == {1'b0, pop});

  always @(posedge clk) begin
    if (busy && !pop) begin
      out_data_reg <= data_reg[rd_ptr_reg][next_beat*BEAT_W+:BEAT_W];
    end else if (none_left) begin
      out_data_reg <= wr_data[BEAT_W-1:0];
      out_hdr_reg  <= wr_hdr;
    end else begin
      out_data_reg <= data_reg[next_rd_ptr][BEAT_W-1:0];
      out_hdr_reg  <= hdr_reg[next_rd_ptr];
    end
  end

  assign m_valid  = busy;
  assign m_sop    = start;
  assign m_data   = out_data_reg;
  assign m_hdr    = out_hdr_reg;
  assign count    = count_reg;
  assign leaving  = leaving_reg;
  assign overflow = wr_en && (count_reg == ENTRIES) && !pop;

endmodule
