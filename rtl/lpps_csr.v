// APB4 register block
//
// A zero-wait APB4 slave. Reads are muxed from the registers in the access
// phase and writes land at the end of it, so a read returns the value before
// any event of the same cycle. Counters saturate, and a clearing write that
// meets an event leaves the counter at 1. We answer with PSLVERR for addresses
// outside the map, writes to read-only registers and failed value checks.
`include "lpps_defs.vh"

module lpps_csr #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter EBUF_CELLS  = `LPPS_EBUF_CELLS,
    parameter LMAX        = `LPPS_LMAX,
    parameter IBUF_CELLS  = `LPPS_IBUF_CELLS
) (
    input wire clk,
    input wire rst_n,

    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    output wire [                NUM_PLANES-1:0] cfg_plane_enable,
    output wire [   NUM_CLASSES*`LPPS_CNT_W-1:0] cfg_pool_size,
    output wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0] cfg_isch_weight,
    output wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0] cfg_reseq_weight,
    output wire [               NUM_CLASSES-1:0] cfg_lossless,
    output wire [ NUM_CLASSES*`LPPS_ALPHA_W-1:0] cfg_alpha,
    output wire [   NUM_CLASSES*`LPPS_CNT_W-1:0] cfg_headroom,

    input wire [             NUM_PLANES-1:0] s_plane_empty,
    input wire [              NUM_PORTS-1:0] s_drop_valid,
    input wire [NUM_PORTS*`LPPS_CLASS_W-1:0] s_drop_class,
    input wire [              NUM_PORTS-1:0] s_malformed_valid,
    input wire [              NUM_PORTS-1:0] s_lenerr_valid,

    output wire irq
);

  localparam NP = NUM_PORTS;
  localparam NC = NUM_CLASSES;
  localparam CNT_W = `LPPS_CNT_W;
  localparam WEIGHT_W = `LPPS_WEIGHT_W;
  localparam ALPHA_W = `LPPS_ALPHA_W;
  localparam COUNTER_W = 32;
  localparam SUM_W = CNT_W + 2;
  localparam PORT_IW = (NP > 1) ? $clog2(NP) : 1;
  localparam INT_W = 6;

  // Register addresses
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_BUILD = 12'h004;
  localparam [11:0] ADDR_LIMITS = 12'h008;
  localparam [11:0] ADDR_PLANE_EN = 12'h010;
  localparam [11:0] ADDR_PLANE_STATUS = 12'h014;
  localparam [11:0] ADDR_INT_STATUS = 12'h060;
  localparam [11:0] ADDR_INT_ENABLE = 12'h064;

  // Per-class blocks at 0x020, 0x030, 0x040 and 0x050, by paddr[11:4]
  localparam [7:0] BLOCK_CLASS_CFG = 8'h02;
  localparam [7:0] BLOCK_ISCH_WEIGHT = 8'h03;
  localparam [7:0] BLOCK_RESEQ_WEIGHT = 8'h04;
  localparam [7:0] BLOCK_POOL_SIZE = 8'h05;

  // Counter arrays: DROP_COUNT at 0x100 by paddr[11:8], MALFORMED_COUNT at
  // 0x200 and LENERR_COUNT at 0x240 by paddr[11:6]
  localparam [3:0] BLOCK_DROP_COUNT = 4'h1;
  localparam [5:0] BLOCK_MALFORMED_COUNT = 6'h08;
  localparam [5:0] BLOCK_LENERR_COUNT = 6'h09;

  // Interrupt bits
  localparam INT_LENERR = 0;
  localparam INT_MALFORMED = 1;

  // Constant registers
  localparam [31:0] ID_VALUE = 32'h4C50_5053;
  localparam [7:0] BUILD_VERSION = 8'd1;
`ifdef LPPS_NO_MCAST
  localparam BUILD_MCAST = 1'b0;
`else
  localparam BUILD_MCAST = 1'b1;
`endif
`ifdef LPPS_NO_DRAIN
  localparam BUILD_DRAIN = 1'b0;
`else
  localparam BUILD_DRAIN = 1'b1;
`endif
`ifdef LPPS_NO_FLOWSTATS
  localparam BUILD_FLOWSTATS = 1'b0;
`else
  localparam BUILD_FLOWSTATS = 1'b1;
`endif
  localparam [7:0] BUILD_PORTS = NP;
  localparam [3:0] BUILD_PLANES = NUM_PLANES;
  localparam [3:0] BUILD_CLASSES = NC;
  localparam [31:0] BUILD_VALUE = {
    BUILD_VERSION,
    5'd0,
    BUILD_FLOWSTATS,
    BUILD_DRAIN,
    BUILD_MCAST,
    BUILD_CLASSES,
    BUILD_PLANES,
    BUILD_PORTS
  };
  localparam [11:0] LIMITS_IBUF = IBUF_CELLS / 8;
  localparam [11:0] LIMITS_EBUF = EBUF_CELLS / 8;
  localparam [7:0] LIMITS_LMAX = LMAX;
  localparam [31:0] LIMITS_VALUE = {LIMITS_LMAX, LIMITS_EBUF, LIMITS_IBUF};

  // Reset values
  localparam [CNT_W-1:0] HEADROOM_RESET = 2 * LMAX;
  localparam [ALPHA_W-1:0] ALPHA_RESET = 3'd4;
  localparam [WEIGHT_W-1:0] WEIGHT_RESET = LMAX;
  localparam [CNT_W-1:0] POOL_RESET = EBUF_CELLS / 4;
  localparam [INT_W-1:0] INT_ENABLE_RESET = 6'h3B;
  localparam [CNT_W-1:0] POOL_MIN = LMAX;
  localparam [SUM_W-1:0] POOL_TOTAL_MAX = EBUF_CELLS;

  reg  [             NC-1:0] lossless_reg;
  reg  [     NC*ALPHA_W-1:0] alpha_reg;
  reg  [       NC*CNT_W-1:0] headroom_reg;
  reg  [    NC*WEIGHT_W-1:0] isch_weight_reg;
  reg  [    NC*WEIGHT_W-1:0] reseq_weight_reg;
  reg  [       NC*CNT_W-1:0] pool_size_reg;
  reg  [          INT_W-1:0] int_status_reg;
  reg  [          INT_W-1:0] int_enable_reg;
  reg                        irq_reg;

  wire [NP*NC*COUNTER_W-1:0] drop_count;
  wire [   NP*COUNTER_W-1:0] malformed_count;
  wire [   NP*COUNTER_W-1:0] lenerr_count;

  // Access phase
  wire                       access;
  wire                       write_access;
  wire                       word_aligned;
  wire [                1:0] class_index;
  wire [                3:0] drop_port_field;
  wire [                3:0] event_port_field;
  wire [        PORT_IW-1:0] drop_port_index;
  wire [        PORT_IW-1:0] event_port_index;
  wire                       class_in_build;
  wire                       drop_port_in_build;
  wire                       event_port_in_build;

  assign access              = s_apb_psel && s_apb_penable;
  assign write_access        = access && s_apb_pwrite;
  assign word_aligned        = (s_apb_paddr[1:0] == 2'b00);
  assign class_index         = s_apb_paddr[3:2];

  // Counter arrays put the port in paddr[7:4] (drops) or paddr[5:2] (events)
  assign drop_port_field     = s_apb_paddr[7:4];
  assign event_port_field    = s_apb_paddr[5:2];
  assign drop_port_index     = drop_port_field[PORT_IW-1:0];
  assign event_port_index    = event_port_field[PORT_IW-1:0];
  assign class_in_build      = ({30'd0, class_index} < NC);
  assign drop_port_in_build  = ({28'd0, drop_port_field} < NP);
  assign event_port_in_build = ({28'd0, event_port_field} < NP);

  // Address decode
  wire hit_id = word_aligned && (s_apb_paddr == ADDR_ID);
  wire hit_build = word_aligned && (s_apb_paddr == ADDR_BUILD);
  wire hit_limits = word_aligned && (s_apb_paddr == ADDR_LIMITS);
  wire hit_plane_enable = word_aligned && (s_apb_paddr == ADDR_PLANE_EN);
  wire hit_plane_status = word_aligned && (s_apb_paddr == ADDR_PLANE_STATUS);
  wire hit_int_status = word_aligned && (s_apb_paddr == ADDR_INT_STATUS);
  wire hit_int_enable = word_aligned && (s_apb_paddr == ADDR_INT_ENABLE);
  wire hit_class_cfg = word_aligned && class_in_build && (s_apb_paddr[11:4] == BLOCK_CLASS_CFG);
  wire hit_isch_weight = word_aligned && class_in_build && (s_apb_paddr[11:4] == BLOCK_ISCH_WEIGHT);
  wire hit_reseq_weight = word_aligned && class_in_build &&
      (s_apb_paddr[11:4] == BLOCK_RESEQ_WEIGHT);
  wire hit_pool_size = word_aligned && class_in_build && (s_apb_paddr[11:4] == BLOCK_POOL_SIZE);
  wire hit_drop_count = word_aligned && class_in_build && drop_port_in_build &&
      (s_apb_paddr[11:8] == BLOCK_DROP_COUNT);
  wire hit_malformed_count = word_aligned && event_port_in_build &&
      (s_apb_paddr[11:6] == BLOCK_MALFORMED_COUNT);
  wire hit_lenerr_count = word_aligned && event_port_in_build &&
      (s_apb_paddr[11:6] == BLOCK_LENERR_COUNT);

`ifdef LPPS_NO_DRAIN
  wire plane_enable_read_only = 1'b1;
`else
  wire plane_enable_read_only = 1'b0;
`endif

  wire in_map = hit_id || hit_build || hit_limits || hit_plane_enable || hit_plane_status ||
      hit_int_status || hit_int_enable || hit_class_cfg || hit_isch_weight ||
      hit_reseq_weight || hit_pool_size || hit_drop_count || hit_malformed_count ||
      hit_lenerr_count;
  wire read_only = hit_id || hit_build || hit_limits || hit_plane_status ||
      (hit_plane_enable && plane_enable_read_only);

  // Current values of the addressed class
  wire [31:0] class_cfg_value;
  wire [31:0] isch_weight_value;
  wire [31:0] reseq_weight_value;
  wire [31:0] pool_size_value;
  wire [31:0] plane_enable_value;
  wire [31:0] plane_status_value;
  wire [31:0] int_status_value;
  wire [31:0] int_enable_value;

  assign class_cfg_value = {
    4'd0,
    headroom_reg[class_index*CNT_W+:CNT_W],
    12'd0,
    alpha_reg[class_index*ALPHA_W+:ALPHA_W],
    lossless_reg[class_index]
  };
  assign isch_weight_value = {16'd0, isch_weight_reg[class_index*WEIGHT_W+:WEIGHT_W]};
  assign reseq_weight_value = {16'd0, reseq_weight_reg[class_index*WEIGHT_W+:WEIGHT_W]};
  assign pool_size_value = {20'd0, pool_size_reg[class_index*CNT_W+:CNT_W]};
  assign plane_enable_value = {{(32 - NUM_PLANES) {1'b0}}, cfg_plane_enable};
  assign plane_status_value = {
    {(32 - 2 * NUM_PLANES) {1'b0}}, cfg_plane_enable, {NUM_PLANES{1'b0}}
  };
  assign int_status_value = {{(32 - INT_W) {1'b0}}, int_status_reg};
  assign int_enable_value = {{(32 - INT_W) {1'b0}}, int_enable_reg};

  // Write data after the byte strobes, over the bits that hold a field
  wire [27:0] lane_mask = {
    {4{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  wire [3:0] class_flags_write = (class_cfg_value[3:0] & ~lane_mask[3:0]) |
      (s_apb_pwdata[3:0] & lane_mask[3:0]);
  wire [CNT_W-1:0] headroom_write = (class_cfg_value[27:16] & ~lane_mask[27:16]) |
      (s_apb_pwdata[27:16] & lane_mask[27:16]);
  wire [WEIGHT_W-1:0] isch_weight_write = (isch_weight_value[WEIGHT_W-1:0] &
      ~lane_mask[WEIGHT_W-1:0]) | (s_apb_pwdata[WEIGHT_W-1:0] & lane_mask[WEIGHT_W-1:0]);
  wire [WEIGHT_W-1:0] reseq_weight_write = (reseq_weight_value[WEIGHT_W-1:0] &
      ~lane_mask[WEIGHT_W-1:0]) | (s_apb_pwdata[WEIGHT_W-1:0] & lane_mask[WEIGHT_W-1:0]);
  wire [CNT_W-1:0] pool_new = (pool_size_value[CNT_W-1:0] & ~lane_mask[CNT_W-1:0]) |
      (s_apb_pwdata[CNT_W-1:0] & lane_mask[CNT_W-1:0]);
  wire [INT_W-1:0] int_enable_write = (int_enable_reg & ~lane_mask[INT_W-1:0]) |
      (s_apb_pwdata[INT_W-1:0] & lane_mask[INT_W-1:0]);
  wire [INT_W-1:0] int_clear = s_apb_pwdata[INT_W-1:0] & lane_mask[INT_W-1:0];

  // Value checks
  reg [SUM_W-1:0] pool_others;
  integer pool_class;

  always @(*) begin
    pool_others = {SUM_W{1'b0}};
    for (pool_class = 0; pool_class < NC; pool_class = pool_class + 1) begin
      if (pool_class[1:0] != class_index) begin
        pool_others = pool_others + {2'b00, pool_size_reg[pool_class*CNT_W+:CNT_W]};
      end
    end
  end

  wire pool_refused = (pool_new < POOL_MIN) || ((pool_others + {2'b00, pool_new}) > POOL_TOTAL_MAX);
  wire value_refused = (hit_isch_weight && (isch_weight_write == 0)) ||
      (hit_reseq_weight && (reseq_weight_write == 0)) ||
      (hit_pool_size && pool_refused);

  wire slave_error = access && (!in_map || (s_apb_pwrite && (read_only || value_refused)));
  wire write_enable = write_access && !slave_error;

  // Configuration registers
  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_class
      wire class_write = write_enable && (class_index == c);

      always @(posedge clk) begin
        if (!rst_n) begin
          lossless_reg[c] <= 1'b0;
          alpha_reg[c*ALPHA_W+:ALPHA_W] <= ALPHA_RESET;
          headroom_reg[c*CNT_W+:CNT_W] <= HEADROOM_RESET;
          isch_weight_reg[c*WEIGHT_W+:WEIGHT_W] <= WEIGHT_RESET;
          reseq_weight_reg[c*WEIGHT_W+:WEIGHT_W] <= WEIGHT_RESET;
          pool_size_reg[c*CNT_W+:CNT_W] <= POOL_RESET;
        end else begin
          if (class_write && hit_class_cfg) begin
            lossless_reg[c] <= class_flags_write[0];
            alpha_reg[c*ALPHA_W+:ALPHA_W] <= class_flags_write[3:1];
            headroom_reg[c*CNT_W+:CNT_W] <= headroom_write;
          end
          if (class_write && hit_isch_weight) begin
            isch_weight_reg[c*WEIGHT_W+:WEIGHT_W] <= isch_weight_write;
          end
          if (class_write && hit_reseq_weight) begin
            reseq_weight_reg[c*WEIGHT_W+:WEIGHT_W] <= reseq_weight_write;
          end
          if (class_write && hit_pool_size) begin
            pool_size_reg[c*CNT_W+:CNT_W] <= pool_new;
          end
        end
      end
    end
  endgenerate

  // Plane enables
`ifdef LPPS_NO_DRAIN
  assign cfg_plane_enable = {NUM_PLANES{1'b1}};
`else
  reg [NUM_PLANES-1:0] plane_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      plane_enable_reg <= {NUM_PLANES{1'b1}};
    end else if (write_enable && hit_plane_enable) begin
      plane_enable_reg <= (plane_enable_reg & ~lane_mask[NUM_PLANES-1:0]) |
          (s_apb_pwdata[NUM_PLANES-1:0] & lane_mask[NUM_PLANES-1:0]);
    end
  end

  assign cfg_plane_enable = plane_enable_reg;
`endif

  // Interrupt status and enable
  reg  [INT_W-1:0] int_event;
  wire [INT_W-1:0] int_status_next;
  wire [INT_W-1:0] int_enable_next;

  always @(*) begin
    int_event                = {INT_W{1'b0}};
    int_event[INT_LENERR]    = |s_lenerr_valid;
    int_event[INT_MALFORMED] = |s_malformed_valid;
  end

  // A new event wins over a clear in the same cycle, so no event is lost
  assign int_status_next = (int_status_reg &
      ~(int_clear & {INT_W{write_enable && hit_int_status}})) | int_event;
  assign int_enable_next = (write_enable && hit_int_enable) ? int_enable_write : int_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      int_status_reg <= {INT_W{1'b0}};
      int_enable_reg <= INT_ENABLE_RESET;
      irq_reg        <= 1'b0;
    end else begin
      int_status_reg <= int_status_next;
      int_enable_reg <= int_enable_next;
      irq_reg        <= |(int_status_next & int_enable_next);
    end
  end

  // Event counters
  genvar port;
  generate
    for (port = 0; port < NP; port = port + 1) begin : g_port
      wire [`LPPS_CLASS_W-1:0] drop_class = s_drop_class[port*`LPPS_CLASS_W+:`LPPS_CLASS_W];
      wire port_selected = (drop_port_index == port);

      for (c = 0; c < NC; c = c + 1) begin : g_drop
        reg [COUNTER_W-1:0] count_reg;
        wire increment = s_drop_valid[port] && (drop_class == c);
        wire clear = write_enable && hit_drop_count && port_selected && (class_index == c);

        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= {COUNTER_W{1'b0}};
          end else if (clear) begin
            count_reg <= {{(COUNTER_W - 1) {1'b0}}, increment};
          end else if (increment && !(&count_reg)) begin
            count_reg <= count_reg + 1'b1;
          end
        end

        assign drop_count[(port*NC+c)*COUNTER_W+:COUNTER_W] = count_reg;
      end

      reg [COUNTER_W-1:0] malformed_reg;
      reg [COUNTER_W-1:0] lenerr_reg;
      wire event_selected = (event_port_index == port);
      wire malformed_clear = write_enable && hit_malformed_count && event_selected;
      wire lenerr_clear = write_enable && hit_lenerr_count && event_selected;

      always @(posedge clk) begin
        if (!rst_n) begin
          malformed_reg <= {COUNTER_W{1'b0}};
          lenerr_reg    <= {COUNTER_W{1'b0}};
        end else begin
          if (malformed_clear) begin
            malformed_reg <= {{(COUNTER_W - 1) {1'b0}}, s_malformed_valid[port]};
          end else if (s_malformed_valid[port] && !(&malformed_reg)) begin
            malformed_reg <= malformed_reg + 1'b1;
          end
          if (lenerr_clear) begin
            lenerr_reg <= {{(COUNTER_W - 1) {1'b0}}, s_lenerr_valid[port]};
          end else if (s_lenerr_valid[port] && !(&lenerr_reg)) begin
            lenerr_reg <= lenerr_reg + 1'b1;
          end
        end
      end

      assign malformed_count[port*COUNTER_W+:COUNTER_W] = malformed_reg;
      assign lenerr_count[port*COUNTER_W+:COUNTER_W] = lenerr_reg;
    end
  endgenerate

  // Read mux
  reg [31:0] read_data;

  always @(*) begin
    read_data = 32'd0;
    if (hit_id) read_data = ID_VALUE;
    if (hit_build) read_data = BUILD_VALUE;
    if (hit_limits) read_data = LIMITS_VALUE;
    if (hit_plane_enable) read_data = plane_enable_value;
    if (hit_plane_status) read_data = plane_status_value;
    if (hit_class_cfg) read_data = class_cfg_value;
    if (hit_isch_weight) read_data = isch_weight_value;
    if (hit_reseq_weight) read_data = reseq_weight_value;
    if (hit_pool_size) read_data = pool_size_value;
    if (hit_int_status) read_data = int_status_value;
    if (hit_int_enable) read_data = int_enable_value;
    if (hit_drop_count) read_data = drop_count[{drop_port_index, class_index}*COUNTER_W+:COUNTER_W];
    if (hit_malformed_count) begin
      read_data = malformed_count[event_port_index*COUNTER_W+:COUNTER_W];
    end
    if (hit_lenerr_count) begin
      read_data = lenerr_count[event_port_index*COUNTER_W+:COUNTER_W];
    end
  end

  // During reset the slave answers every access with zero and no error
  assign s_apb_prdata     = (rst_n && access && !s_apb_pwrite) ? read_data : 32'd0;
  assign s_apb_pready     = 1'b1;
  assign s_apb_pslverr    = rst_n && slave_error;
  assign irq              = irq_reg;

  // Configuration outputs
  assign cfg_pool_size    = pool_size_reg;
  assign cfg_isch_weight  = isch_weight_reg;
  assign cfg_reseq_weight = reseq_weight_reg;
  assign cfg_lossless     = lossless_reg;
  assign cfg_alpha        = alpha_reg;
  assign cfg_headroom     = headroom_reg;

endmodule
