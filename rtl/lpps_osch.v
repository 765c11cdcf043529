// Output scheduler of one plane output
//
// Picks one crosspoint of its column per slot by a single round-robin pointer
// that moves one past the input served, and streams that cell's four beats
// through the column mux into the output register. We arbitrate one cycle
// early, in the last read phase of the slot, and count a beat 0 arriving in
// that cycle as held. The grant is then already a flop when the first beat is
// read, which keeps the arbiter out of the mux path.
`include "lpps_defs.vh"

module lpps_osch #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter PLANE_INDEX = 0
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [`LPPS_PHASE_W-1:0] slot_phase,

    input wire [             NUM_PORTS-1:0] s_request,
    input wire [NUM_PORTS*`LPPS_BEAT_W-1:0] s_data,
    input wire [ NUM_PORTS*`LPPS_HDR_W-1:0] s_hdr,

    output wire [NUM_PORTS-1:0] m_take,
    output wire [NUM_PORTS-1:0] m_done,
    output wire [NUM_PORTS-1:0] m_credit,

    output wire                    m_valid,
    output wire                    m_sop,
    output wire [`LPPS_BEAT_W-1:0] m_data,
    output wire [ `LPPS_HDR_W-1:0] m_hdr,
    output wire                    m_idle
);

  localparam IW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer FIRST_PHASE_INT = PLANE_INDEX % 4;
  localparam integer LAST_PHASE_INT = (PLANE_INDEX + 3) % 4;
  localparam [`LPPS_PHASE_W-1:0] FIRST_PHASE = FIRST_PHASE_INT[`LPPS_PHASE_W-1:0];
  localparam [`LPPS_PHASE_W-1:0] LAST_PHASE = LAST_PHASE_INT[`LPPS_PHASE_W-1:0];

  reg                     active_reg;
  reg  [   NUM_PORTS-1:0] select_reg;
  reg  [          IW-1:0] select_index_reg;
  reg  [   NUM_PORTS-1:0] credit_reg;
  reg                     valid_reg;
  reg                     sop_reg;
  reg  [`LPPS_BEAT_W-1:0] data_reg;
  reg  [ `LPPS_HDR_W-1:0] hdr_reg;

  wire                    read_first;
  wire                    read_last;
  wire [   NUM_PORTS-1:0] grant;
  wire [          IW-1:0] grant_index;
  wire                    grant_valid;

  assign read_first = (slot_phase == FIRST_PHASE);
  assign read_last  = (slot_phase == LAST_PHASE);

  // Column arbiter
  lpps_rr_arb #(
      .N (NUM_PORTS),
      .IW(IW)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (s_request),
      .advance    (read_last),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // Selected crosspoint for the next slot
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg       <= 1'b0;
      select_reg       <= {NUM_PORTS{1'b0}};
      select_index_reg <= {IW{1'b0}};
    end else if (read_last) begin
      active_reg       <= grant_valid;
      select_reg       <= grant;
      select_index_reg <= grant_index;
    end
  end

  assign m_take = select_reg & {NUM_PORTS{active_reg && read_first}};
  assign m_done = select_reg & {NUM_PORTS{active_reg && read_last}};

  // Credit return, the cycle after the take
  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= {NUM_PORTS{1'b0}};
    end else begin
      credit_reg <= m_take;
    end
  end

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      sop_reg   <= 1'b0;
    end else begin
      valid_reg <= active_reg;
      sop_reg   <= active_reg && read_first;
    end
  end

  always @(posedge clk) begin
    if (active_reg) begin
      data_reg <= s_data[select_index_reg*`LPPS_BEAT_W+:`LPPS_BEAT_W];
    end
    if (active_reg && read_first) begin
      hdr_reg <= s_hdr[select_index_reg*`LPPS_HDR_W+:`LPPS_HDR_W];
    end
  end

  assign m_credit = credit_reg;
  assign m_valid  = valid_reg;
  assign m_sop    = sop_reg;
  assign m_data   = data_reg;
  assign m_hdr    = hdr_reg;
  assign m_idle   = !active_reg && !valid_reg;

endmodule
