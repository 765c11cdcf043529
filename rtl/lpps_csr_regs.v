// Configuration registers of the APB block
//
// Class settings, egress pools, plane enables with the drain status, and the
// multicast groups. The value checks run in the APB setup phase on the
// addressed class, and the register block keeps their result for the access
// phase, where the write takes the registered class. Every register here
// changes only by an APB write, so a check made in setup still holds in the
// access phase.
`include "lpps_defs.vh"

module lpps_csr_regs #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter EBUF_CELLS  = `LPPS_EBUF_CELLS,
    parameter LMAX        = `LPPS_LMAX
) (
    input wire clk,
    input wire rst_n,

    input wire [`LPPS_WEIGHT_W-1:0] s_check_data,
    input wire [               1:0] s_check_strobe,
    input wire [              31:0] s_data,
    input wire [              31:0] s_mask,

    input  wire [1:0] s_check_class,
    input  wire       s_check_load,
    input  wire       s_check_isch_weight,
    input  wire       s_check_reseq_weight,
    input  wire       s_check_pool_min,
    input  wire       s_check_pool_cap,
    output wire       m_check_refused,

    input wire [                 1:0] s_access_class,
    input wire [     NUM_CLASSES-1:0] s_access_select,
    input wire [`LPPS_NUM_GROUPS-1:0] s_group_select,
    input wire                        s_write_class_cfg,
    input wire                        s_write_isch_weight,
    input wire                        s_write_reseq_weight,
    input wire                        s_write_pool_min,
    input wire                        s_write_pool_cap,
    input wire                        s_write_plane_enable,
    input wire                        s_write_mcast_group,

    output wire [31:0] m_class_cfg_value,
    output wire [31:0] m_isch_weight_value,
    output wire [31:0] m_reseq_weight_value,
    output wire [31:0] m_pool_min_value,
    output wire [31:0] m_pool_cap_value,
    output wire [31:0] m_mcast_group_value,

    input  wire [NUM_PORTS*NUM_PLANES-1:0] s_disp_busy,
    input  wire [NUM_PORTS*NUM_PLANES-1:0] s_ibuf_busy,
    input  wire [NUM_PORTS*NUM_PLANES-1:0] s_reasm_busy,
    input  wire [          NUM_PLANES-1:0] s_plane_empty,
    output wire [          NUM_PLANES-1:0] m_drained,
    output wire [          NUM_PLANES-1:0] m_drained_next,
    output wire                            m_drained_rise,
    output wire [          NUM_PLANES-1:0] m_plane_enable_next,

    output wire [                NUM_PLANES-1:0] cfg_plane_enable,
    output wire [   NUM_CLASSES*`LPPS_CNT_W-1:0] cfg_pool_min,
    output wire [   NUM_CLASSES*`LPPS_CNT_W-1:0] cfg_pool_cap,
    output wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0] cfg_isch_weight,
    output wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0] cfg_reseq_weight,
    output wire [               NUM_CLASSES-1:0] cfg_lossless,
    output wire [ NUM_CLASSES*`LPPS_ALPHA_W-1:0] cfg_alpha,
    output wire [   NUM_CLASSES*`LPPS_CNT_W-1:0] cfg_headroom,
    output wire [`LPPS_NUM_GROUPS*NUM_PORTS-1:0] cfg_mcast_group
);
  localparam NP = NUM_PORTS;

  // Bits 31:28 carry group bits in a build of more than 28 ports only
  wire unused_data_top;
  assign unused_data_top = |{s_data[31:28], s_mask[31:28]};
  localparam NK = NUM_PLANES;
  localparam NC = NUM_CLASSES;
  localparam NG = `LPPS_NUM_GROUPS;
  localparam CNT_W = `LPPS_CNT_W;
  localparam WEIGHT_W = `LPPS_WEIGHT_W;
  localparam ALPHA_W = `LPPS_ALPHA_W;

  // Reset values
  localparam [CNT_W-1:0] HEADROOM_RESET = 2 * LMAX;
  localparam [ALPHA_W-1:0] ALPHA_RESET = 3'd4;
  localparam [WEIGHT_W-1:0] WEIGHT_RESET = LMAX;
  localparam [CNT_W-1:0] POOL_MIN_RESET = LMAX;
  localparam [CNT_W-1:0] POOL_CAP_RESET = EBUF_CELLS - 3 * LMAX;
  localparam [CNT_W-1:0] ROOM_RESET = EBUF_CELLS - (NUM_CLASSES - 1) * LMAX;

  // Pool limits
  localparam [CNT_W-1:0] POOL_MIN_LOW = LMAX;
  localparam [CNT_W-1:0] POOL_TOTAL_MAX = EBUF_CELLS;

  reg [NC-1:0] lossless_reg;
  reg [NC*ALPHA_W-1:0] alpha_reg;
  reg [NC*CNT_W-1:0] headroom_reg;
  reg [NC*WEIGHT_W-1:0] isch_weight_reg;
  reg [NC*WEIGHT_W-1:0] reseq_weight_reg;
  reg [NC*CNT_W-1:0] pool_min_reg;
  reg [NC*CNT_W-1:0] pool_cap_reg;

  // Room that the other three minimums leave each class, kept in registers
  // so the setup-phase check of a POOL_MIN write is a plain compare. It is
  // worked out from the values of the next cycle, because the setup phase of
  // the next access can follow a pool write at once.
  reg [NC*CNT_W-1:0] room_reg;

  // Value checks of the setup phase. Every class is checked against its own
  // registers and the class from the address picks a result at the end, so
  // the address does not sit in front of the compares. The byte strobes
  // likewise pick between the compares of the written and the kept lanes.
  function lanes_above;
    input [CNT_W-1:0] data;
    input [CNT_W-1:0] current;
    input [1:0] strobe;
    input [CNT_W-1:0] limit;
    reg high_above;
    reg high_equal;
    reg low_above;
    begin
      high_above = strobe[1] ? (data[CNT_W-1:8] > limit[CNT_W-1:8]) :
          (current[CNT_W-1:8] > limit[CNT_W-1:8]);
      high_equal = strobe[1] ? (data[CNT_W-1:8] == limit[CNT_W-1:8]) :
          (current[CNT_W-1:8] == limit[CNT_W-1:8]);
      low_above = strobe[0] ? (data[7:0] > limit[7:0]) : (current[7:0] > limit[7:0]);
      lanes_above = high_above || (high_equal && low_above);
    end
  endfunction

  function lanes_below;
    input [CNT_W-1:0] data;
    input [CNT_W-1:0] current;
    input [1:0] strobe;
    input [CNT_W-1:0] limit;
    reg high_below;
    reg high_equal;
    reg low_below;
    begin
      high_below = strobe[1] ? (data[CNT_W-1:8] < limit[CNT_W-1:8]) :
          (current[CNT_W-1:8] < limit[CNT_W-1:8]);
      high_equal = strobe[1] ? (data[CNT_W-1:8] == limit[CNT_W-1:8]) :
          (current[CNT_W-1:8] == limit[CNT_W-1:8]);
      low_below = strobe[0] ? (data[7:0] < limit[7:0]) : (current[7:0] < limit[7:0]);
      lanes_below = high_below || (high_equal && low_below);
    end
  endfunction

  wire [CNT_W-1:0] check_count = s_check_data[CNT_W-1:0];
  wire data_low_zero = (s_check_data[7:0] == 8'd0);
  wire data_high_zero = (s_check_data[WEIGHT_W-1:8] == 8'd0);
  wire [NC-1:0] isch_refused;
  wire [NC-1:0] reseq_refused;
  wire [NC-1:0] pool_min_refused;
  wire [NC-1:0] pool_cap_refused;
  genvar c;

  generate
    for (c = 0; c < NC; c = c + 1) begin : g_check
      wire [WEIGHT_W-1:0] isch_current;
      wire [WEIGHT_W-1:0] reseq_current;
      wire [   CNT_W-1:0] min_current;
      wire [   CNT_W-1:0] cap_current;
      wire [   CNT_W-1:0] room_current;

      assign isch_current = isch_weight_reg[c*WEIGHT_W+:WEIGHT_W];
      assign reseq_current = reseq_weight_reg[c*WEIGHT_W+:WEIGHT_W];
      assign min_current = pool_min_reg[c*CNT_W+:CNT_W];
      assign cap_current = pool_cap_reg[c*CNT_W+:CNT_W];
      assign room_current = room_reg[c*CNT_W+:CNT_W];

      assign isch_refused[c] =
          (s_check_strobe[1] ? data_high_zero : (isch_current[WEIGHT_W-1:8] == 8'd0)) &&
          (s_check_strobe[0] ? data_low_zero : (isch_current[7:0] == 8'd0));
      assign reseq_refused[c] =
          (s_check_strobe[1] ? data_high_zero : (reseq_current[WEIGHT_W-1:8] == 8'd0)) &&
          (s_check_strobe[0] ? data_low_zero : (reseq_current[7:0] == 8'd0));
      assign pool_min_refused[c] = lanes_below(
          check_count, min_current, s_check_strobe, POOL_MIN_LOW
      ) || lanes_above(
          check_count, min_current, s_check_strobe, cap_current
      ) || lanes_above(
          check_count, min_current, s_check_strobe, room_current
      );
      assign pool_cap_refused[c] = lanes_below(
          check_count, cap_current, s_check_strobe, min_current
      ) || lanes_above(
          check_count, cap_current, s_check_strobe, POOL_TOTAL_MAX
      );
    end
  endgenerate

  assign m_check_refused = (s_check_isch_weight && isch_refused[s_check_class]) ||
      (s_check_reseq_weight && reseq_refused[s_check_class]) ||
      (s_check_pool_min && pool_min_refused[s_check_class]) ||
      (s_check_pool_cap && pool_cap_refused[s_check_class]);

  // Current values of the accessed class
  assign m_class_cfg_value = {
    4'd0,
    headroom_reg[s_access_class*CNT_W+:CNT_W],
    12'd0,
    alpha_reg[s_access_class*ALPHA_W+:ALPHA_W],
    lossless_reg[s_access_class]
  };
  assign m_isch_weight_value = {16'd0, isch_weight_reg[s_access_class*WEIGHT_W+:WEIGHT_W]};
  assign m_reseq_weight_value = {16'd0, reseq_weight_reg[s_access_class*WEIGHT_W+:WEIGHT_W]};
  assign m_pool_min_value = {20'd0, pool_min_reg[s_access_class*CNT_W+:CNT_W]};
  assign m_pool_cap_value = {20'd0, pool_cap_reg[s_access_class*CNT_W+:CNT_W]};

  // Write data after the byte strobes
  wire [           3:0] class_flags_write = (m_class_cfg_value[3:0] & ~s_mask[3:0]) |
      (s_data[3:0] & s_mask[3:0]);
  wire [     CNT_W-1:0] headroom_write = (m_class_cfg_value[27:16] & ~s_mask[27:16]) |
      (s_data[27:16] & s_mask[27:16]);
  wire [  WEIGHT_W-1:0] isch_weight_write = (m_isch_weight_value[WEIGHT_W-1:0] &
      ~s_mask[WEIGHT_W-1:0]) | (s_data[WEIGHT_W-1:0] & s_mask[WEIGHT_W-1:0]);
  wire [  WEIGHT_W-1:0] reseq_weight_write = (m_reseq_weight_value[WEIGHT_W-1:0] &
      ~s_mask[WEIGHT_W-1:0]) | (s_data[WEIGHT_W-1:0] & s_mask[WEIGHT_W-1:0]);
  wire [     CNT_W-1:0] pool_min_write = (m_pool_min_value[CNT_W-1:0] & ~s_mask[CNT_W-1:0]) |
      (s_data[CNT_W-1:0] & s_mask[CNT_W-1:0]);
  wire [     CNT_W-1:0] pool_cap_write = (m_pool_cap_value[CNT_W-1:0] & ~s_mask[CNT_W-1:0]) |
      (s_data[CNT_W-1:0] & s_mask[CNT_W-1:0]);

  // Class registers
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_class
      wire class_selected = s_access_select[c];

      always @(posedge clk) begin
        if (!rst_n) begin
          lossless_reg[c] <= 1'b0;
          alpha_reg[c*ALPHA_W+:ALPHA_W] <= ALPHA_RESET;
          headroom_reg[c*CNT_W+:CNT_W] <= HEADROOM_RESET;
          isch_weight_reg[c*WEIGHT_W+:WEIGHT_W] <= WEIGHT_RESET;
          reseq_weight_reg[c*WEIGHT_W+:WEIGHT_W] <= WEIGHT_RESET;
          pool_min_reg[c*CNT_W+:CNT_W] <= POOL_MIN_RESET;
          pool_cap_reg[c*CNT_W+:CNT_W] <= POOL_CAP_RESET;
        end else if (class_selected) begin
          if (s_write_class_cfg) begin
            lossless_reg[c] <= class_flags_write[0];
            alpha_reg[c*ALPHA_W+:ALPHA_W] <= class_flags_write[3:1];
            headroom_reg[c*CNT_W+:CNT_W] <= headroom_write;
          end
          if (s_write_isch_weight) begin
            isch_weight_reg[c*WEIGHT_W+:WEIGHT_W] <= isch_weight_write;
          end
          if (s_write_reseq_weight) begin
            reseq_weight_reg[c*WEIGHT_W+:WEIGHT_W] <= reseq_weight_write;
          end
          if (s_write_pool_min) begin
            pool_min_reg[c*CNT_W+:CNT_W] <= pool_min_write;
          end
          if (s_write_pool_cap) begin
            pool_cap_reg[c*CNT_W+:CNT_W] <= pool_cap_write;
          end
        end
      end
    end
  endgenerate

  // Room of the next cycle. A POOL_MIN write moves one minimum, and the room
  // of every other class moves by the same amount the other way. The change
  // (old minimum less new) is worked out in the setup phase with the decode,
  // so the access phase only adds it to the rooms. No register changes
  // between the two phases, so the old minimum read in setup is still the
  // one written over. The minimums never sum above EBUF_CELLS, so CNT_W bits
  // hold every room and the change can wrap.
  wire [CNT_W-1:0] setup_min_old;
  wire [CNT_W-1:0] setup_min_new;
  reg  [CNT_W-1:0] room_change_reg;

  assign setup_min_old = pool_min_reg[s_check_class*CNT_W+:CNT_W];
  assign setup_min_new = {
    s_check_strobe[1] ? check_count[CNT_W-1:8] : setup_min_old[CNT_W-1:8],
    s_check_strobe[0] ? check_count[7:0] : setup_min_old[7:0]
  };

  always @(posedge clk) begin
    if (s_check_load) begin
      room_change_reg <= setup_min_old - setup_min_new;
    end
  end

  generate
    for (c = 0; c < NC; c = c + 1) begin : g_room
      wire moved;

      assign moved = s_write_pool_min && !s_access_select[c];

      always @(posedge clk) begin
        if (!rst_n) begin
          room_reg[c*CNT_W+:CNT_W] <= ROOM_RESET;
        end else if (moved) begin
          room_reg[c*CNT_W+:CNT_W] <= room_reg[c*CNT_W+:CNT_W] + room_change_reg;
        end
      end
    end
  endgenerate

  // Plane enables and drain status
`ifdef LPPS_NO_DRAIN
  wire unused_drain;

  assign cfg_plane_enable = {NK{1'b1}};
  assign m_drained = {NK{1'b0}};
  assign m_drained_next = {NK{1'b0}};
  assign m_drained_rise = 1'b0;
  assign m_plane_enable_next = {NK{1'b1}};
  assign unused_drain     = |{s_disp_busy, s_ibuf_busy, s_reasm_busy, s_plane_empty,
      s_write_plane_enable};
`else
  // A copy can still be dispatched to a plane two cycles after its enable
  // falls and show up in a busy flag after that. The idle flags only count
  // once the enable has been low for DRAIN_WAIT + 1 cycles.
  localparam [1:0] DRAIN_WAIT = 2'd3;

  reg  [NK-1:0] plane_enable_reg;
  reg  [NK-1:0] drained_reg;
  wire [NK-1:0] plane_enable_next;
  wire [NK-1:0] drained_next;
  genvar p;

  assign plane_enable_next = s_write_plane_enable ?
      ((plane_enable_reg & ~s_mask[NK-1:0]) | (s_data[NK-1:0] & s_mask[NK-1:0])) :
      plane_enable_reg;

  generate
    for (p = 0; p < NK; p = p + 1) begin : g_plane
      reg  [   1:0] disabled_cycles_reg;
      wire [NP-1:0] busy;
      wire          idle;
      genvar i;

      for (i = 0; i < NP; i = i + 1) begin : g_input
        assign busy[i] = s_disp_busy[i*NK+p] || s_ibuf_busy[i*NK+p] || s_reasm_busy[i*NK+p];
      end

      assign idle = s_plane_empty[p] && !(|busy);

      always @(posedge clk) begin
        if (!rst_n || plane_enable_reg[p]) begin
          disabled_cycles_reg <= 2'd0;
        end else if (disabled_cycles_reg != DRAIN_WAIT) begin
          disabled_cycles_reg <= disabled_cycles_reg + 2'd1;
        end
      end

      assign drained_next[p] = idle && !plane_enable_reg[p] && !plane_enable_next[p] &&
          (disabled_cycles_reg == DRAIN_WAIT);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      plane_enable_reg <= {NK{1'b1}};
      drained_reg      <= {NK{1'b0}};
    end else begin
      plane_enable_reg <= plane_enable_next;
      drained_reg      <= drained_next;
    end
  end

  assign cfg_plane_enable    = plane_enable_reg;
  assign m_drained           = drained_reg;
  assign m_drained_next      = drained_next;
  assign m_drained_rise      = |(drained_next & ~drained_reg);
  assign m_plane_enable_next = plane_enable_next;
`endif

  // Multicast groups
`ifdef LPPS_NO_MCAST
  wire unused_group;

  assign cfg_mcast_group     = {(NG * NP) {1'b0}};
  assign m_mcast_group_value = 32'd0;
  assign unused_group        = |{s_group_select, s_write_mcast_group};
`else
  reg  [NG*NP-1:0] mcast_group_reg;
  wire [   NP-1:0] mcast_group_write;
  genvar g;

  reg     [NP-1:0] mcast_group_current;
  integer          group;

  always @(*) begin
    mcast_group_current = {NP{1'b0}};
    for (group = 0; group < NG; group = group + 1) begin
      mcast_group_current = mcast_group_current |
          (mcast_group_reg[group*NP+:NP] & {NP{s_group_select[group]}});
    end
  end

  assign mcast_group_write = (mcast_group_current & ~s_mask[NP-1:0]) |
      (s_data[NP-1:0] & s_mask[NP-1:0]);

  generate
    for (g = 0; g < NG; g = g + 1) begin : g_group
      always @(posedge clk) begin
        if (!rst_n) begin
          mcast_group_reg[g*NP+:NP] <= {NP{1'b0}};
        end else if (s_write_mcast_group && s_group_select[g]) begin
          mcast_group_reg[g*NP+:NP] <= mcast_group_write;
        end
      end
    end
  endgenerate

  assign cfg_mcast_group     = mcast_group_reg;
  assign m_mcast_group_value = {{(32 - NP) {1'b0}}, mcast_group_current};
`endif

  // Configuration outputs
  assign cfg_pool_min     = pool_min_reg;
  assign cfg_pool_cap     = pool_cap_reg;
  assign cfg_isch_weight  = isch_weight_reg;
  assign cfg_reseq_weight = reseq_weight_reg;
  assign cfg_lossless     = lossless_reg;
  assign cfg_alpha        = alpha_reg;
  assign cfg_headroom     = headroom_reg;

endmodule
