// Input buffer read pipeline and plane serializers
//
// The header of the cell read for a decision is carried one cycle beside the
// RAM access, then the corrected cell and its header are loaded into the
// serializer of the decision's plane, which sends it in BEATS_PER_CELL beats.
// The leave and free strobes come with beat 0, when the cell (after its last
// reader) and, after its last cell, the descriptor go back to their pools.
`include "lpps_defs.vh"

module lpps_ibuf_read #(
    parameter NUM_PLANES = `LPPS_NUM_PLANES,
    parameter IBUF_CELLS = `LPPS_IBUF_CELLS,
    parameter IBUF_AW    = $clog2(IBUF_CELLS),
    parameter PORT_INDEX = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                     s_read_valid,
    input wire [`LPPS_PLANE_W-1:0] s_read_plane,
    input wire [ `LPPS_PORT_W-1:0] s_read_dest,
    input wire [`LPPS_CLASS_W-1:0] s_read_class,
    input wire [      IBUF_AW-1:0] s_read_cell,
    input wire [  `LPPS_SEQ_W-1:0] s_read_seq,
    input wire [  `LPPS_LEN_W-1:0] s_read_len,
    input wire [ `LPPS_BCNT_W-1:0] s_read_bcnt,
    input wire                     s_read_first,
    input wire                     s_read_last,
    input wire                     s_read_err,
    input wire [      IBUF_AW-1:0] s_read_desc,

    input wire [`LPPS_CELL_W-1:0] s_data,
    input wire                    s_data_bad,
    input wire                    s_cell_free,

    output wire [             NUM_PLANES-1:0] m_plane_valid,
    output wire [             NUM_PLANES-1:0] m_plane_sop,
    output wire [NUM_PLANES*`LPPS_BEAT_W-1:0] m_plane_data,
    output wire [ NUM_PLANES*`LPPS_HDR_W-1:0] m_plane_hdr,

    output wire                     m_leave_valid,
    output wire [ `LPPS_PORT_W-1:0] m_leave_dest,
    output wire [`LPPS_CLASS_W-1:0] m_leave_class,
    output wire                     m_free_valid,
    output wire [      IBUF_AW-1:0] m_free_cell,
    output wire                     m_desc_free_valid,
    output wire [      IBUF_AW-1:0] m_desc_free,

    output wire [NUM_PLANES-1:0] m_plane_busy
);

  localparam PORT_W = `LPPS_PORT_W;
  localparam PLANE_W = `LPPS_PLANE_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam CELL_W = `LPPS_CELL_W;
  localparam BEAT_W = `LPPS_BEAT_W;
  localparam HDR_W = `LPPS_HDR_W;
  localparam BEATS = `LPPS_BEATS_PER_CELL;
  localparam [PORT_W-1:0] SOURCE = PORT_INDEX;

  reg                data_valid_reg;
  reg  [PLANE_W-1:0] data_plane_reg;
  reg  [  HDR_W-1:0] data_hdr_reg;
  reg  [IBUF_AW-1:0] data_cell_reg;
  reg                data_pop_reg;
  reg  [IBUF_AW-1:0] data_desc_reg;

  reg                leave_valid_reg;
  reg  [ PORT_W-1:0] leave_dest_reg;
  reg  [CLASS_W-1:0] leave_class_reg;
  reg  [IBUF_AW-1:0] leave_cell_reg;
  reg                leave_pop_reg;
  reg  [IBUF_AW-1:0] leave_desc_reg;

  wire [  HDR_W-1:0] read_hdr;
  reg  [  HDR_W-1:0] cell_hdr;

  // Cell header
  assign read_hdr[`LPPS_HDR_DEST]  = s_read_dest;
  assign read_hdr[`LPPS_HDR_SRC]   = SOURCE;
  assign read_hdr[`LPPS_HDR_CLASS] = s_read_class;
  assign read_hdr[`LPPS_HDR_SEQ]   = s_read_seq;
  assign read_hdr[`LPPS_HDR_FIRST] = s_read_first;
  assign read_hdr[`LPPS_HDR_LAST]  = s_read_last;
  assign read_hdr[`LPPS_HDR_LEN]   = s_read_len;
  assign read_hdr[`LPPS_HDR_BCNT]  = s_read_bcnt;
  assign read_hdr[`LPPS_HDR_ERR]   = s_read_err;

  // RAM access stage
  always @(posedge clk) begin
    if (!rst_n) begin
      data_valid_reg <= 1'b0;
    end else begin
      data_valid_reg <= s_read_valid;
    end
  end

  always @(posedge clk) begin
    if (s_read_valid) begin
      data_plane_reg <= s_read_plane;
      data_hdr_reg   <= read_hdr;
      data_cell_reg  <= s_read_cell;
      data_pop_reg   <= s_read_last;
      data_desc_reg  <= s_read_desc;
    end
  end

  // An uncorrectable error marks this cell, and the VOQ keeps it for the rest of the packet
  always @(*) begin
    cell_hdr = data_hdr_reg;
    cell_hdr[`LPPS_HDR_ERR] = data_hdr_reg[`LPPS_HDR_ERR] || s_data_bad;
  end

  // Beat-0 stage
  always @(posedge clk) begin
    if (!rst_n) begin
      leave_valid_reg <= 1'b0;
    end else begin
      leave_valid_reg <= data_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (data_valid_reg) begin
      leave_dest_reg  <= data_hdr_reg[`LPPS_HDR_DEST];
      leave_class_reg <= data_hdr_reg[`LPPS_HDR_CLASS];
      leave_cell_reg  <= data_cell_reg;
      leave_pop_reg   <= data_pop_reg;
      leave_desc_reg  <= data_desc_reg;
    end
  end

  assign m_leave_valid     = leave_valid_reg;
  assign m_leave_dest      = leave_dest_reg;
  assign m_leave_class     = leave_class_reg;
  assign m_free_valid      = s_cell_free;
  assign m_free_cell       = leave_cell_reg;
  assign m_desc_free_valid = leave_valid_reg && leave_pop_reg;
  assign m_desc_free       = leave_desc_reg;

  // Serializers
  genvar plane;
  generate
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_plane
      localparam [PLANE_W-1:0] PLANE_INDEX = plane;

      reg  [CELL_W-1:0] shift_reg;
      reg  [ HDR_W-1:0] hdr_reg;
      reg  [ BEATS-1:0] beat_reg;
      reg               valid_reg;
      wire              load;

      assign load = data_valid_reg && (data_plane_reg == PLANE_INDEX);

      // The valid output has its own register, equal to the OR of beat_reg,
      // so that it leaves the unit straight from a flop
      always @(posedge clk) begin
        if (!rst_n) begin
          beat_reg  <= {BEATS{1'b0}};
          valid_reg <= 1'b0;
        end else if (load) begin
          beat_reg  <= {{(BEATS - 1) {1'b0}}, 1'b1};
          valid_reg <= 1'b1;
        end else begin
          beat_reg  <= {beat_reg[BEATS-2:0], 1'b0};
          valid_reg <= |beat_reg[BEATS-2:0];
        end
      end

      always @(posedge clk) begin
        if (load) begin
          shift_reg <= s_data;
          hdr_reg   <= cell_hdr;
        end else if (beat_reg != {BEATS{1'b0}}) begin
          shift_reg <= {{BEAT_W{1'b0}}, shift_reg[CELL_W-1:BEAT_W]};
        end
      end

      assign m_plane_valid[plane] = valid_reg;
      assign m_plane_busy[plane] = (data_valid_reg && (data_plane_reg == PLANE_INDEX)) || (|beat_reg);
      assign m_plane_sop[plane] = beat_reg[0];
      assign m_plane_data[plane*BEAT_W+:BEAT_W] = shift_reg[BEAT_W-1:0];
      assign m_plane_hdr[plane*HDR_W+:HDR_W] = hdr_reg;
    end
  endgenerate

endmodule
