// Plane gearboxes and write stage of one output buffer
`include "lpps_defs.vh"

// Each plane port feeds a gearbox that collects the beats of a cell. The
// planes end their cells in different slot phases, plane p in phase
// p + TAIL_LAG, and we pick that cell from its gearbox as its last beat
// arrives and register it for the write in the next cycle. So the cell store
// sees at most one write per cycle, and the phase select and plane mux stay
// out of the path into the SECDED encoder.
module lpps_reasm_gearbox #(
    parameter NUM_PORTS  = `LPPS_NUM_PORTS,
    parameter NUM_PLANES = `LPPS_NUM_PLANES,
    parameter CONTEXT_AW = `LPPS_PLANE_W + $clog2(NUM_PORTS) + `LPPS_CLASS_W
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [`LPPS_PHASE_W-1:0] slot_phase,
    input wire                     s_stop,

    input wire [             NUM_PLANES-1:0] s_valid,
    input wire [             NUM_PLANES-1:0] s_sop,
    input wire [NUM_PLANES*`LPPS_BEAT_W-1:0] s_data,
    input wire [ NUM_PLANES*`LPPS_HDR_W-1:0] s_hdr,

    output wire                  m_tail_valid,
    output wire [CONTEXT_AW-1:0] m_tail_context,

    output wire                     m_write_valid,
    output wire [`LPPS_PLANE_W-1:0] m_write_plane,
    output wire [ `LPPS_CELL_W-1:0] m_write_cell,
    output wire [  `LPPS_HDR_W-1:0] m_write_hdr,
    output wire [   CONTEXT_AW-1:0] m_write_context,

    output wire [NUM_PLANES-1:0] m_busy
);

  localparam BEAT_W = `LPPS_BEAT_W;
  localparam CELL_W = `LPPS_CELL_W;
  localparam HEAD_BEATS_W = CELL_W - BEAT_W;
  localparam HDR_W = `LPPS_HDR_W;
  localparam PLANE_W = `LPPS_PLANE_W;
  localparam SRC_W = $clog2(NUM_PORTS);
  localparam BEATS = `LPPS_BEATS_PER_CELL;
  localparam COUNT_W = `LPPS_PHASE_W;
  localparam integer LAST_BEAT_INT = BEATS - 1;
  localparam [COUNT_W-1:0] LAST_BEAT = LAST_BEAT_INT[COUNT_W-1:0];

  // Plane p sends beat 0 five cycles after phase p, so its last beat comes
  // in phase p + 4 modulo the slot (phase p with four beats)
  localparam integer TAIL_LAG_INT = (5 + BEATS - 1) % BEATS;
  localparam [COUNT_W-1:0] TAIL_LAG = TAIL_LAG_INT[COUNT_W-1:0];

  genvar p;
  genvar b;

  // Gearboxes, flattened by plane
  wire [NUM_PLANES*HEAD_BEATS_W-1:0] gear_cell;
  wire [       NUM_PLANES*HDR_W-1:0] gear_hdr;
  wire [             NUM_PLANES-1:0] gear_tail;
  wire [  NUM_PLANES*CONTEXT_AW-1:0] gear_context;

  generate
    for (p = 0; p < NUM_PLANES; p = p + 1) begin : g_gearbox
      reg  [     COUNT_W-1:0] beat_reg;
      reg  [HEAD_BEATS_W-1:0] cell_reg;
      reg  [       HDR_W-1:0] hdr_reg;
      reg                     complete_reg;
      wire [     COUNT_W-1:0] slot;
      wire [      BEAT_W-1:0] beat;
      wire [`LPPS_PORT_W-1:0] src;
      localparam [PLANE_W-1:0] PLANE = p;

      assign slot         = s_sop[p] ? {COUNT_W{1'b0}} : beat_reg;
      assign beat         = s_data[p*BEAT_W+:BEAT_W];
      assign gear_tail[p] = s_valid[p] && (slot == LAST_BEAT);

      always @(posedge clk) begin
        if (!rst_n) begin
          beat_reg     <= {COUNT_W{1'b0}};
          complete_reg <= 1'b0;
        end else begin
          complete_reg <= gear_tail[p];
          if (s_valid[p]) begin
            beat_reg <= slot + 1'b1;
          end
        end
      end

      // Beats are placed by the beat count alone. A cell is always one beat
      // per cycle with no gap, so the count is 0 whenever s_sop is high, and
      // s_sop stays off the enables of the data flops. The last beat goes
      // straight to the write register.
      for (b = 0; b < BEATS - 1; b = b + 1) begin : g_beat
        localparam [COUNT_W-1:0] BEAT_INDEX = b;

        always @(posedge clk) begin
          if (s_valid[p] && (beat_reg == BEAT_INDEX)) begin
            cell_reg[b*BEAT_W+:BEAT_W] <= beat;
          end
        end
      end

      always @(posedge clk) begin
        if (s_valid[p] && s_sop[p]) begin
          hdr_reg <= s_hdr[p*HDR_W+:HDR_W];
        end
      end

      assign gear_cell[p*HEAD_BEATS_W+:HEAD_BEATS_W] = cell_reg;
      assign gear_hdr[p*HDR_W+:HDR_W] = hdr_reg;
      assign m_busy[p] = (beat_reg != {COUNT_W{1'b0}}) || complete_reg;

      assign src = hdr_reg[`LPPS_HDR_SRC];
      assign gear_context[p*CONTEXT_AW+:CONTEXT_AW] = {
        PLANE, src[SRC_W-1:0], hdr_reg[`LPPS_HDR_CLASS]
      };

      if (SRC_W < `LPPS_PORT_W) begin : g_narrow
        wire [`LPPS_PORT_W-SRC_W-1:0] unused_src;
        assign unused_src = src[`LPPS_PORT_W-1:SRC_W];
      end
    end
  endgenerate

  // Plane on its last beat now
  wire [PLANE_W-1:0] tail_plane;

  assign tail_plane     = slot_phase - TAIL_LAG;
  assign m_tail_valid   = gear_tail[tail_plane];
  assign m_tail_context = gear_context[tail_plane*CONTEXT_AW+:CONTEXT_AW];

  // Write stage. The write strobe drops a cell that ends while s_stop is
  // high. Taking the stop here, a cycle ahead of the write, keeps it off the
  // bank choice and free list paths, and the strobe and plane leave a
  // register, so the slot phase does not reach the read handshake.
  reg                  write_valid_reg;
  reg [   PLANE_W-1:0] write_plane_reg;
  reg [    CELL_W-1:0] write_cell_reg;
  reg [     HDR_W-1:0] write_hdr_reg;
  reg [CONTEXT_AW-1:0] write_context_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= m_tail_valid && !s_stop;
    end
  end

  always @(posedge clk) begin
    write_plane_reg <= tail_plane;
    if (m_tail_valid) begin
      write_cell_reg <= {
        s_data[tail_plane*BEAT_W+:BEAT_W], gear_cell[tail_plane*HEAD_BEATS_W+:HEAD_BEATS_W]
      };
      write_hdr_reg <= gear_hdr[tail_plane*HDR_W+:HDR_W];
      write_context_reg <= m_tail_context;
    end
  end

  assign m_write_valid   = write_valid_reg;
  assign m_write_plane   = write_plane_reg;
  assign m_write_cell    = write_cell_reg;
  assign m_write_hdr     = write_hdr_reg;
  assign m_write_context = write_context_reg;

endmodule
