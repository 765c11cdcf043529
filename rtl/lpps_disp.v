// Credit-based plane dispatcher
`include "lpps_defs.vh"

// Each (output, class) group keeps a credit offset per plane and a sequence
// number, and a copy goes to the enabled plane with the largest offset, as in
// "A Scheduling Algorithm Based on Credit in Variable-length Packet Parallel
// Switching Network", Section 2. The copy's length comes off that offset, and
// when the offset would go negative the shortfall is added to the other
// enabled planes instead. We read the group when the request is taken, update
// it in the next cycle with a bypass for a copy of the same group right
// behind, and register the result two cycles after the request. The group
// table is written a cycle after the update, from registers, and a second
// bypass covers a copy two cycles behind. A multicast request takes one copy
// per handshake, for the lowest destination it lists.
module lpps_disp #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter LMAX        = `LPPS_LMAX,
    parameter TAG_W       = 11
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_PLANES-1:0] cfg_plane_enable,

    input  wire                     s_req_valid,
    output wire                     s_req_ready,
    input  wire [ `LPPS_PORT_W-1:0] s_req_dest,
    input  wire [`LPPS_CLASS_W-1:0] s_req_class,
    input  wire [  `LPPS_LEN_W-1:0] s_req_len,
    input  wire [        TAG_W-1:0] s_req_tag,
    input  wire                     s_req_mcast,
    input  wire [    NUM_PORTS-1:0] s_req_dests,

    output wire                     m_res_valid,
    output wire [ `LPPS_PORT_W-1:0] m_res_dest,
    output wire [`LPPS_CLASS_W-1:0] m_res_class,
    output wire [`LPPS_PLANE_W-1:0] m_res_plane,
    output wire [  `LPPS_SEQ_W-1:0] m_res_seq,
    output wire [        TAG_W-1:0] m_res_tag,

    output wire [NUM_PLANES-1:0] m_plane_busy
);

  localparam NUM_GROUPS = NUM_PORTS * NUM_CLASSES;
  localparam GROUP_W = $clog2(NUM_GROUPS);
  localparam DEST_W = GROUP_W - `LPPS_CLASS_W;
  localparam OFFSET_W = $clog2(LMAX + 1);
  localparam OFFSETS_W = NUM_PLANES * OFFSET_W;
  localparam SEQ_W = `LPPS_SEQ_W;
  localparam PLANE_W = `LPPS_PLANE_W;

  integer i;
  integer j;
  integer group;
  genvar p;
  genvar q;

  // Plane enables, registered once
  reg  [   NUM_PLANES-1:0] enable_reg;

  // Group state
  reg  [    OFFSETS_W-1:0] offset_reg      [           0:NUM_GROUPS-1];
  reg  [        SEQ_W-1:0] seq_reg         [           0:NUM_GROUPS-1];
  reg  [   NUM_PLANES-1:0] stale_reg       [           0:NUM_GROUPS-1];

  // Update stage
  reg                      upd_valid_reg;
  reg  [ `LPPS_PORT_W-1:0] upd_dest_reg;
  reg  [`LPPS_CLASS_W-1:0] upd_class_reg;
  reg  [     OFFSET_W-1:0] upd_len_reg;
  reg  [        TAG_W-1:0] upd_tag_reg;
  reg  [   NUM_PLANES-1:0] upd_enable_reg;
  reg  [    OFFSETS_W-1:0] upd_offset_reg;
  reg  [   NUM_PLANES-1:0] upd_stale_reg;
  reg  [        SEQ_W-1:0] upd_seq_reg;

  // Write-back stage
  reg                      back_valid_reg;
  reg  [      GROUP_W-1:0] back_group_reg;
  reg  [    OFFSETS_W-1:0] back_offset_reg;
  reg  [   NUM_PLANES-1:0] back_stale_reg;
  reg  [        SEQ_W-1:0] back_seq_reg;

  // Result stage
  reg                      res_valid_reg;
  reg  [ `LPPS_PORT_W-1:0] res_dest_reg;
  reg  [`LPPS_CLASS_W-1:0] res_class_reg;
  reg  [      PLANE_W-1:0] res_plane_reg;
  reg  [        SEQ_W-1:0] res_seq_reg;
  reg  [        TAG_W-1:0] res_tag_reg;

  wire                     take;
  reg  [ `LPPS_PORT_W-1:0] req_dest;
  wire [      GROUP_W-1:0] req_group;
  wire [      GROUP_W-1:0] upd_group;
  wire                     bypass;
  wire                     bypass_back;
  wire [    OFFSETS_W-1:0] read_offset;
  wire [   NUM_PLANES-1:0] read_stale;
  wire [        SEQ_W-1:0] read_seq;

  wire [   NUM_PLANES-1:0] fresh;
  wire [   NUM_PLANES-1:0] rejoin;
  wire [   NUM_PLANES-1:0] leader;
  wire                     no_leader;
  wire [   NUM_PLANES-1:0] chosen;
  wire [     OFFSET_W-1:0] len;
  wire [     OFFSET_W-1:0] offset          [           0:NUM_PLANES-1];
  wire [   NUM_PLANES-1:0] covers;
  wire [     OFFSET_W-1:0] remainder       [           0:NUM_PLANES-1];
  wire [     OFFSET_W-1:0] rejoin_level    [           0:NUM_PLANES-1];
  wire [     OFFSET_W-1:0] raised          [0:NUM_PLANES*NUM_PLANES-1];
  reg  [     OFFSET_W-1:0] chosen_next;
  reg  [     OFFSET_W-1:0] rejoin_next;
  reg  [    OFFSETS_W-1:0] offset_next;
  reg  [      PLANE_W-1:0] chosen_index;
  wire [        SEQ_W-1:0] seq_next;

  // Request side
`ifdef LPPS_NO_MCAST
  always @(*) begin
    req_dest = s_req_dest;
  end

  wire unused_multicast;
  assign unused_multicast = |{1'b0, s_req_mcast, s_req_dests};
`else
  integer port;

  always @(*) begin
    req_dest = s_req_dest;
    if (s_req_mcast) begin
      req_dest = {`LPPS_PORT_W{1'b0}};
      for (port = NUM_PORTS - 1; port >= 0; port = port - 1) begin
        if (s_req_dests[port]) begin
          req_dest = port[`LPPS_PORT_W-1:0];
        end
      end
    end
  end
`endif

  assign s_req_ready = |enable_reg;
  assign take = s_req_valid && s_req_ready;
  assign req_group = {req_dest[DEST_W-1:0], s_req_class};

  // Group read, bypassed when one of the two copies ahead updates the same
  // group
  assign upd_group = {upd_dest_reg[DEST_W-1:0], upd_class_reg};
  assign bypass = upd_valid_reg && (upd_group == req_group);
  assign bypass_back = back_valid_reg && (back_group_reg == req_group);
  assign read_offset = bypass ? offset_next : bypass_back ? back_offset_reg : offset_reg[req_group];
  assign read_stale = bypass ? ~upd_enable_reg :
      bypass_back ? back_stale_reg : stale_reg[req_group];
  assign read_seq = bypass ? seq_next : bypass_back ? back_seq_reg : seq_reg[req_group];

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg    <= {NUM_PLANES{1'b1}};
      upd_valid_reg <= 1'b0;
    end else begin
      enable_reg    <= cfg_plane_enable;
      upd_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      upd_dest_reg   <= req_dest;
      upd_class_reg  <= s_req_class;
      upd_len_reg    <= s_req_len[OFFSET_W-1:0];
      upd_tag_reg    <= s_req_tag;
      upd_enable_reg <= enable_reg;
      upd_offset_reg <= read_offset;
      upd_stale_reg  <= read_stale;
      upd_seq_reg    <= read_seq;
    end
  end

  // Plane roles. A rejoining plane was disabled since the group was last used,
  // and it takes the largest offset of the fresh planes.
  assign fresh  = upd_enable_reg & ~upd_stale_reg;
  assign rejoin = upd_enable_reg & upd_stale_reg;
  assign len    = upd_len_reg;

  generate
    for (p = 0; p < NUM_PLANES; p = p + 1) begin : g_plane
      wire [NUM_PLANES-1:0] beats;

      assign offset[p] = upd_offset_reg[p*OFFSET_W+:OFFSET_W];

      // Leader: fresh plane that no other fresh plane beats
      for (q = 0; q < NUM_PLANES; q = q + 1) begin : g_versus
        if (q < p) begin : g_lower
          assign beats[q] = fresh[q] && (offset[q] >= offset[p]);
        end else if (q > p) begin : g_higher
          assign beats[q] = fresh[q] && (offset[q] > offset[p]);
        end else begin : g_self
          assign beats[q] = 1'b0;
        end
      end
      assign leader[p] = fresh[p] && !(|beats);

      // Results as if plane p led, for every p at once. Picking by leader
      // afterwards keeps the same-group loop through the bypass down to one
      // compare, one add and the selects.
      assign covers[p] = (offset[p] >= len);
      assign remainder[p] = covers[p] ? offset[p] - len : {OFFSET_W{1'b0}};
      assign rejoin_level[p] = covers[p] ? offset[p] : len;

      // Raised offsets fit the offset width, so the sum can wrap on the way
      for (q = 0; q < NUM_PLANES; q = q + 1) begin : g_raise
        assign raised[p*NUM_PLANES+q] = covers[p] ? offset[q] : offset[q] + len - offset[p];
      end
    end
  endgenerate

  assign no_leader = ~|fresh;

  // The copy goes to the lowest rejoining plane or the leader, whichever
  // index is lower, because a rejoining plane ties with the leader.
  generate
    for (p = 0; p < NUM_PLANES; p = p + 1) begin : g_choose
      if (p == 0) begin : g_first
        assign chosen[p] = rejoin[p] || leader[p];
      end else begin : g_rest
        assign chosen[p] = (rejoin[p] || leader[p]) && !(|(rejoin[p-1:0] | leader[p-1:0]));
      end
    end
  endgenerate

  // Select by leader. With no fresh plane the group restarts from zero.
  always @(*) begin
    chosen_next  = {OFFSET_W{1'b0}};
    rejoin_next  = no_leader ? len : {OFFSET_W{1'b0}};
    chosen_index = {PLANE_W{1'b0}};
    for (i = 0; i < NUM_PLANES; i = i + 1) begin
      if (leader[i]) begin
        chosen_next = chosen_next | remainder[i];
        rejoin_next = rejoin_next | rejoin_level[i];
      end
      if (chosen[i]) begin
        chosen_index = chosen_index | i[PLANE_W-1:0];
      end
    end
  end

  always @(*) begin
    for (j = 0; j < NUM_PLANES; j = j + 1) begin
      offset_next[j*OFFSET_W+:OFFSET_W] = {OFFSET_W{1'b0}};
      if (!upd_enable_reg[j]) begin
        offset_next[j*OFFSET_W+:OFFSET_W] = offset[j];
      end else if (chosen[j]) begin
        offset_next[j*OFFSET_W+:OFFSET_W] = chosen_next;
      end else if (rejoin[j]) begin
        offset_next[j*OFFSET_W+:OFFSET_W] = rejoin_next;
      end else begin
        for (i = 0; i < NUM_PLANES; i = i + 1) begin
          if (leader[i]) begin
            offset_next[j*OFFSET_W+:OFFSET_W] =
                offset_next[j*OFFSET_W+:OFFSET_W] | raised[i*NUM_PLANES+j];
          end
        end
      end
    end
  end

  assign seq_next = upd_seq_reg + 1'b1;

  // Group write-back, a cycle after the update. Every plane disabled in this
  // cycle goes stale in every group, and the group just used is stale
  // exactly in the planes its copy could not use. The update result feeds
  // only the stage registers, so the same-group loop drives no table fan-out.
  always @(posedge clk) begin
    if (!rst_n) begin
      back_valid_reg <= 1'b0;
    end else begin
      back_valid_reg <= upd_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (upd_valid_reg) begin
      back_group_reg  <= upd_group;
      back_offset_reg <= offset_next;
      back_stale_reg  <= ~upd_enable_reg | ~enable_reg;
      back_seq_reg    <= seq_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (group = 0; group < NUM_GROUPS; group = group + 1) begin
        offset_reg[group] <= {OFFSETS_W{1'b0}};
        seq_reg[group]    <= {SEQ_W{1'b0}};
        stale_reg[group]  <= {NUM_PLANES{1'b0}};
      end
    end else begin
      for (group = 0; group < NUM_GROUPS; group = group + 1) begin
        if (back_valid_reg && (back_group_reg == group[GROUP_W-1:0])) begin
          offset_reg[group] <= back_offset_reg;
          seq_reg[group]    <= back_seq_reg;
          stale_reg[group]  <= back_stale_reg | ~enable_reg;
        end else begin
          stale_reg[group] <= stale_reg[group] | ~enable_reg;
        end
      end
    end
  end

  // Result
  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg <= 1'b0;
    end else begin
      res_valid_reg <= upd_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (upd_valid_reg) begin
      res_dest_reg  <= upd_dest_reg;
      res_class_reg <= upd_class_reg;
      res_plane_reg <= chosen_index;
      res_seq_reg   <= upd_seq_reg;
      res_tag_reg   <= upd_tag_reg;
    end
  end

  assign m_res_valid = res_valid_reg;
  assign m_res_dest  = res_dest_reg;
  assign m_res_class = res_class_reg;
  assign m_res_plane = res_plane_reg;
  assign m_res_seq   = res_seq_reg;
  assign m_res_tag   = res_tag_reg;

  // Drain status. The plane choice is too late in the cycle to leave the
  // unit, so we register it. A copy then shows busy in its result cycle and
  // the cycle after, when the input buffer already holds it. The drain
  // status waits longer than that after an enable falls, so the copy is
  // still covered from its choice on.
  reg [NUM_PLANES-1:0] busy_reg;

  generate
    for (p = 0; p < NUM_PLANES; p = p + 1) begin : g_busy
      localparam [PLANE_W-1:0] PLANE_INDEX = p;

      always @(posedge clk) begin
        if (!rst_n) begin
          busy_reg[p] <= 1'b0;
        end else begin
          busy_reg[p] <= (upd_valid_reg && chosen[p]) ||
              (res_valid_reg && (res_plane_reg == PLANE_INDEX));
        end
      end
    end
  endgenerate

  assign m_plane_busy = busy_reg;

  // Length bits above LMAX
  wire unused_len_bits;
  assign unused_len_bits = |{1'b0, s_req_len};

endmodule
