// APB4 register block
//
// Configuration, event and memory error counters, the error log, interrupt,
// drain status, flow statistics fetch and multicast groups. We decode the
// address in the APB setup phase and register it, so the access phase muxes
// read data and applies writes from registered selects. PREADY is low in reset
// and in the cycle after it, and high otherwise. A read returns the value
// before any event of its cycle, and a clearing write that meets an event
// keeps the event.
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
    output wire [   NUM_CLASSES*`LPPS_CNT_W-1:0] cfg_pool_min,
    output wire [   NUM_CLASSES*`LPPS_CNT_W-1:0] cfg_pool_cap,
    output wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0] cfg_isch_weight,
    output wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0] cfg_reseq_weight,
    output wire [               NUM_CLASSES-1:0] cfg_lossless,
    output wire [ NUM_CLASSES*`LPPS_ALPHA_W-1:0] cfg_alpha,
    output wire [   NUM_CLASSES*`LPPS_CNT_W-1:0] cfg_headroom,
    output wire [`LPPS_NUM_GROUPS*NUM_PORTS-1:0] cfg_mcast_group,

    output wire [                `LPPS_PORT_W-1:0] m_stat_input,
    output wire [               `LPPS_CLASS_W-1:0] m_stat_class,
    input  wire [ NUM_PORTS*`LPPS_STAT_PKTS_W-1:0] s_stat_pkts,
    input  wire [NUM_PORTS*`LPPS_STAT_BYTES_W-1:0] s_stat_bytes,

    input wire [NUM_PORTS*NUM_PLANES-1:0] s_disp_busy,
    input wire [NUM_PORTS*NUM_PLANES-1:0] s_ibuf_busy,
    input wire [NUM_PORTS*NUM_PLANES-1:0] s_reasm_busy,

    input wire [                NUM_PORTS*2-1:0] s_ibuf_ecc_corr,
    input wire [                NUM_PORTS*2-1:0] s_ibuf_ecc_uncorr,
    input wire [                  NUM_PORTS-1:0] s_ibuf_ecc_log_valid,
    input wire [ NUM_PORTS*`LPPS_ERR_KIND_W-1:0] s_ibuf_ecc_log_kind,
    input wire [ NUM_PORTS*`LPPS_ERR_ADDR_W-1:0] s_ibuf_ecc_log_addr,
    input wire [  NUM_PORTS*`LPPS_ERR_SYN_W-1:0] s_ibuf_ecc_log_syndrome,
    input wire [NUM_PORTS*`LPPS_ERR_TABLE_W-1:0] s_ibuf_ecc_log_table,
    input wire [                NUM_PORTS*2-1:0] s_ebuf_ecc_corr,
    input wire [                NUM_PORTS*2-1:0] s_ebuf_ecc_uncorr,
    input wire [                  NUM_PORTS-1:0] s_ebuf_ecc_log_valid,
    input wire [ NUM_PORTS*`LPPS_ERR_KIND_W-1:0] s_ebuf_ecc_log_kind,
    input wire [ NUM_PORTS*`LPPS_ERR_ADDR_W-1:0] s_ebuf_ecc_log_addr,
    input wire [  NUM_PORTS*`LPPS_ERR_SYN_W-1:0] s_ebuf_ecc_log_syndrome,
    input wire [NUM_PORTS*`LPPS_ERR_TABLE_W-1:0] s_ebuf_ecc_log_table,
    input wire [                  NUM_PORTS-1:0] s_eseq_ecc_corr,
    input wire [                  NUM_PORTS-1:0] s_eseq_ecc_uncorr,
    input wire [                  NUM_PORTS-1:0] s_eseq_ecc_log_valid,
    input wire [ NUM_PORTS*`LPPS_ERR_ADDR_W-1:0] s_eseq_ecc_log_addr,
    input wire [  NUM_PORTS*`LPPS_ERR_SYN_W-1:0] s_eseq_ecc_log_syndrome,

    input wire [             NUM_PLANES-1:0] s_plane_empty,
    input wire [              NUM_PORTS-1:0] s_drop_valid,
    input wire [NUM_PORTS*`LPPS_CLASS_W-1:0] s_drop_class,
    input wire [              NUM_PORTS-1:0] s_malformed_valid,
    input wire [              NUM_PORTS-1:0] s_lenerr_valid,

    output wire irq
);
  localparam NP = NUM_PORTS;
  localparam NK = NUM_PLANES;
  localparam NC = NUM_CLASSES;
  localparam NG = `LPPS_NUM_GROUPS;
  localparam CNT_W = `LPPS_CNT_W;
  localparam WEIGHT_W = `LPPS_WEIGHT_W;
  localparam ALPHA_W = `LPPS_ALPHA_W;
  localparam GROUP_W = `LPPS_GROUP_W;
  localparam KIND_W = `LPPS_ERR_KIND_W;
  localparam ERR_ADDR_W = `LPPS_ERR_ADDR_W;
  localparam SYN_W = `LPPS_ERR_SYN_W;
  localparam COUNTER_W = 32;
  localparam SUM_W = CNT_W + 2;
  localparam PORT_IW = (NP > 1) ? $clog2(NP) : 1;
  localparam INT_W = 6;
  localparam TABLE_W = `LPPS_ERR_TABLE_W;
  localparam ERR_SOURCES = 3 * NP;
  localparam EVENT_W = $clog2(5 * NP + 1);

  // Register addresses
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_BUILD = 12'h004;
  localparam [11:0] ADDR_LIMITS = 12'h008;
  localparam [11:0] ADDR_PLANE_EN = 12'h010;
  localparam [11:0] ADDR_PLANE_STATUS = 12'h014;
  localparam [11:0] ADDR_INT_STATUS = 12'h060;
  localparam [11:0] ADDR_INT_ENABLE = 12'h064;
  localparam [11:0] ADDR_ECC_CORR_COUNT = 12'h070;
  localparam [11:0] ADDR_ECC_UNCORR_COUNT = 12'h074;
  localparam [11:0] ADDR_ERRLOG0 = 12'h080;
  localparam [11:0] ADDR_ERRLOG1 = 12'h084;
  localparam [11:0] ADDR_FLOW_SEL = 12'h300;
  localparam [11:0] ADDR_FLOW_STATUS = 12'h304;
  localparam [11:0] ADDR_FLOW_PKTS = 12'h308;
  localparam [11:0] ADDR_FLOW_BYTES_LO = 12'h30C;
  localparam [11:0] ADDR_FLOW_BYTES_HI = 12'h310;

  // Per-class blocks at 0x020 to 0x050 and 0x090, by paddr[11:4]
  localparam [7:0] BLOCK_CLASS_CFG = 8'h02;
  localparam [7:0] BLOCK_ISCH_WEIGHT = 8'h03;
  localparam [7:0] BLOCK_RESEQ_WEIGHT = 8'h04;
  localparam [7:0] BLOCK_POOL_MIN = 8'h05;
  localparam [7:0] BLOCK_POOL_CAP = 8'h09;

  // Arrays: DROP_COUNT at 0x100 and MCAST_GROUP at 0x400 by paddr[11:8],
  // MALFORMED_COUNT at 0x200 and LENERR_COUNT at 0x240 by paddr[11:6]
  localparam [3:0] BLOCK_DROP_COUNT = 4'h1;
  localparam [3:0] BLOCK_MCAST_GROUP = 4'h4;
  localparam [5:0] BLOCK_MALFORMED_COUNT = 6'h08;
  localparam [5:0] BLOCK_LENERR_COUNT = 6'h09;

  // Register selects
  localparam SEL_ID = 0;
  localparam SEL_BUILD = 1;
  localparam SEL_LIMITS = 2;
  localparam SEL_PLANE_EN = 3;
  localparam SEL_PLANE_STATUS = 4;
  localparam SEL_CLASS_CFG = 5;
  localparam SEL_ISCH_WEIGHT = 6;
  localparam SEL_RESEQ_WEIGHT = 7;
  localparam SEL_POOL_MIN = 8;
  localparam SEL_INT_STATUS = 9;
  localparam SEL_INT_ENABLE = 10;
  localparam SEL_ECC_CORR_COUNT = 11;
  localparam SEL_ECC_UNCORR_COUNT = 12;
  localparam SEL_ERRLOG0 = 13;
  localparam SEL_ERRLOG1 = 14;
  localparam SEL_DROP_COUNT = 15;
  localparam SEL_MALFORMED_COUNT = 16;
  localparam SEL_LENERR_COUNT = 17;
  localparam SEL_FLOW_SEL = 18;
  localparam SEL_FLOW_STATUS = 19;
  localparam SEL_FLOW_PKTS = 20;
  localparam SEL_FLOW_BYTES_LO = 21;
  localparam SEL_FLOW_BYTES_HI = 22;
  localparam SEL_MCAST_GROUP = 23;
  localparam SEL_POOL_CAP = 24;
  localparam SEL_W = 25;

  // Interrupt bits
  localparam INT_LENERR = 0;
  localparam INT_MALFORMED = 1;
  localparam INT_ECC_CORR = 2;
  localparam INT_ECC_UNCORR = 3;
  localparam INT_FATAL = 4;
  localparam INT_DRAINED = 5;

  // Bits of the two-bit memory error strobes
  localparam ECC_CELL = 0;
  localparam ECC_TABLE = 1;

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
  localparam [3:0] BUILD_PLANES = NK;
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
  localparam [CNT_W-1:0] POOL_MIN_RESET = LMAX;
  localparam [CNT_W-1:0] POOL_CAP_RESET = EBUF_CELLS - 3 * LMAX;
  localparam [INT_W-1:0] INT_ENABLE_RESET = 6'h3B;
  localparam [CNT_W-1:0] POOL_MIN_LOW = LMAX;
  localparam [SUM_W-1:0] POOL_TOTAL_MAX = EBUF_CELLS;

  reg  [             NC-1:0] lossless_reg;
  reg  [     NC*ALPHA_W-1:0] alpha_reg;
  reg  [       NC*CNT_W-1:0] headroom_reg;
  reg  [    NC*WEIGHT_W-1:0] isch_weight_reg;
  reg  [    NC*WEIGHT_W-1:0] reseq_weight_reg;
  reg  [       NC*CNT_W-1:0] pool_min_reg;
  reg  [       NC*CNT_W-1:0] pool_cap_reg;
  reg  [          INT_W-1:0] int_status_reg;
  reg  [          INT_W-1:0] int_enable_reg;
  reg                        irq_reg;

  wire [NP*NC*COUNTER_W-1:0] drop_count;
  wire [   NP*COUNTER_W-1:0] malformed_count;
  wire [   NP*COUNTER_W-1:0] lenerr_count;

  // Address decode in the setup phase
  wire                       setup;
  wire                       word_aligned;
  wire [                1:0] class_field;
  wire [                3:0] drop_port_field;
  wire [                3:0] event_port_field;
  wire                       class_in_build;
  wire                       drop_port_in_build;
  wire                       event_port_in_build;
  reg  [          SEL_W-1:0] select;
  wire                       read_only;

  assign setup               = s_apb_psel && !s_apb_penable;
  assign word_aligned        = (s_apb_paddr[1:0] == 2'b00);
  assign class_field         = s_apb_paddr[3:2];

  // Counter arrays put the port in paddr[7:4] (drops) or paddr[5:2] (events)
  assign drop_port_field     = s_apb_paddr[7:4];
  assign event_port_field    = s_apb_paddr[5:2];
  assign class_in_build      = ({30'd0, class_field} < NC);
  assign drop_port_in_build  = ({28'd0, drop_port_field} < NP);
  assign event_port_in_build = ({28'd0, event_port_field} < NP);

  always @(*) begin
    select = {SEL_W{1'b0}};
    select[SEL_ID] = (s_apb_paddr == ADDR_ID);
    select[SEL_BUILD] = (s_apb_paddr == ADDR_BUILD);
    select[SEL_LIMITS] = (s_apb_paddr == ADDR_LIMITS);
    select[SEL_PLANE_EN] = (s_apb_paddr == ADDR_PLANE_EN);
    select[SEL_PLANE_STATUS] = (s_apb_paddr == ADDR_PLANE_STATUS);
    select[SEL_CLASS_CFG] = class_in_build && (s_apb_paddr[11:4] == BLOCK_CLASS_CFG);
    select[SEL_ISCH_WEIGHT] = class_in_build && (s_apb_paddr[11:4] == BLOCK_ISCH_WEIGHT);
    select[SEL_RESEQ_WEIGHT] = class_in_build && (s_apb_paddr[11:4] == BLOCK_RESEQ_WEIGHT);
    select[SEL_POOL_MIN] = class_in_build && (s_apb_paddr[11:4] == BLOCK_POOL_MIN);
    select[SEL_POOL_CAP] = class_in_build && (s_apb_paddr[11:4] == BLOCK_POOL_CAP);
    select[SEL_INT_STATUS] = (s_apb_paddr == ADDR_INT_STATUS);
    select[SEL_INT_ENABLE] = (s_apb_paddr == ADDR_INT_ENABLE);
    select[SEL_ECC_CORR_COUNT] = (s_apb_paddr == ADDR_ECC_CORR_COUNT);
    select[SEL_ECC_UNCORR_COUNT] = (s_apb_paddr == ADDR_ECC_UNCORR_COUNT);
    select[SEL_ERRLOG0] = (s_apb_paddr == ADDR_ERRLOG0);
    select[SEL_ERRLOG1] = (s_apb_paddr == ADDR_ERRLOG1);
    select[SEL_DROP_COUNT]       = class_in_build && drop_port_in_build &&
        (s_apb_paddr[11:8] == BLOCK_DROP_COUNT);
    select[SEL_MALFORMED_COUNT]  = event_port_in_build &&
        (s_apb_paddr[11:6] == BLOCK_MALFORMED_COUNT);
    select[SEL_LENERR_COUNT] = event_port_in_build && (s_apb_paddr[11:6] == BLOCK_LENERR_COUNT);
    select[SEL_FLOW_SEL] = BUILD_FLOWSTATS && (s_apb_paddr == ADDR_FLOW_SEL);
    select[SEL_FLOW_STATUS] = BUILD_FLOWSTATS && (s_apb_paddr == ADDR_FLOW_STATUS);
    select[SEL_FLOW_PKTS] = BUILD_FLOWSTATS && (s_apb_paddr == ADDR_FLOW_PKTS);
    select[SEL_FLOW_BYTES_LO] = BUILD_FLOWSTATS && (s_apb_paddr == ADDR_FLOW_BYTES_LO);
    select[SEL_FLOW_BYTES_HI] = BUILD_FLOWSTATS && (s_apb_paddr == ADDR_FLOW_BYTES_HI);
    select[SEL_MCAST_GROUP] = BUILD_MCAST && (s_apb_paddr[11:8] == BLOCK_MCAST_GROUP);
    if (!word_aligned) begin
      select = {SEL_W{1'b0}};
    end
  end

  assign read_only = select[SEL_ID] || select[SEL_BUILD] || select[SEL_LIMITS] ||
      select[SEL_PLANE_STATUS] || select[SEL_ERRLOG1] || select[SEL_FLOW_STATUS] ||
      select[SEL_FLOW_PKTS] || select[SEL_FLOW_BYTES_LO] || select[SEL_FLOW_BYTES_HI] ||
      (select[SEL_PLANE_EN] && !BUILD_DRAIN);

  // The access phase works from these registers only, which keeps paddr off
  // the read data and PSLVERR paths. They load in every setup phase, in reset
  // too, because an access may come in the first cycle after reset.
  reg [  SEL_W-1:0] select_reg;
  reg               in_map_reg;
  reg               read_only_reg;
  reg [        1:0] class_reg;
  reg [PORT_IW-1:0] drop_port_reg;
  reg [PORT_IW-1:0] event_port_reg;
  reg [GROUP_W-1:0] group_reg;

  always @(posedge clk) begin
    if (setup) begin
      select_reg     <= select;
      in_map_reg     <= |select;
      read_only_reg  <= read_only;
      class_reg      <= class_field;
      drop_port_reg  <= drop_port_field[PORT_IW-1:0];
      event_port_reg <= event_port_field[PORT_IW-1:0];
      group_reg      <= s_apb_paddr[GROUP_W+1:2];
    end
  end

  // Access phase, held off during reset and in the first cycle after it
  reg  ready_reg;
  wire ready;
  wire access;
  wire complete;
  wire write_access;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= 1'b1;
    end
  end

  // The first reset cycle still holds the ready of before, so we mask it
  assign ready        = ready_reg && rst_n;
  assign access       = s_apb_psel && s_apb_penable;
  assign complete     = access && ready;
  assign write_access = complete && s_apb_pwrite;

  // Current values of the addressed class
  wire [31:0] class_cfg_value;
  wire [31:0] isch_weight_value;
  wire [31:0] reseq_weight_value;
  wire [31:0] pool_min_value;
  wire [31:0] pool_cap_value;

  assign class_cfg_value = {
    4'd0,
    headroom_reg[class_reg*CNT_W+:CNT_W],
    12'd0,
    alpha_reg[class_reg*ALPHA_W+:ALPHA_W],
    lossless_reg[class_reg]
  };
  assign isch_weight_value = {16'd0, isch_weight_reg[class_reg*WEIGHT_W+:WEIGHT_W]};
  assign reseq_weight_value = {16'd0, reseq_weight_reg[class_reg*WEIGHT_W+:WEIGHT_W]};
  assign pool_min_value = {20'd0, pool_min_reg[class_reg*CNT_W+:CNT_W]};
  assign pool_cap_value = {20'd0, pool_cap_reg[class_reg*CNT_W+:CNT_W]};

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
  wire [CNT_W-1:0] pool_min_write = (pool_min_value[CNT_W-1:0] & ~lane_mask[CNT_W-1:0]) |
      (s_apb_pwdata[CNT_W-1:0] & lane_mask[CNT_W-1:0]);
  wire [CNT_W-1:0] pool_cap_write = (pool_cap_value[CNT_W-1:0] & ~lane_mask[CNT_W-1:0]) |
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
      if (pool_class[1:0] != class_reg) begin
        pool_others = pool_others + {2'b00, pool_min_reg[pool_class*CNT_W+:CNT_W]};
      end
    end
  end

  wire pool_min_refused = (pool_min_write < POOL_MIN_LOW) ||
      (pool_min_write > pool_cap_value[CNT_W-1:0]) ||
      ((pool_others + {2'b00, pool_min_write}) > POOL_TOTAL_MAX);
  wire pool_cap_refused = (pool_cap_write < pool_min_value[CNT_W-1:0]) ||
      ({2'b00, pool_cap_write} > POOL_TOTAL_MAX);
  wire value_refused = (select_reg[SEL_ISCH_WEIGHT] && (isch_weight_write == 0)) ||
      (select_reg[SEL_RESEQ_WEIGHT] && (reseq_weight_write == 0)) ||
      (select_reg[SEL_POOL_MIN] && pool_min_refused) ||
      (select_reg[SEL_POOL_CAP] && pool_cap_refused);

  wire slave_error = complete &&
      (!in_map_reg || (s_apb_pwrite && (read_only_reg || value_refused)));

  // Only weights and pool sizes have value checks, so every other register
  // takes its write from the registered decode alone. This keeps the check
  // adders off the counter clears.
  wire write_enable = write_access && in_map_reg && !read_only_reg;
  wire checked_write_enable = write_enable && !value_refused;

  // Configuration registers
  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_class
      wire class_write = checked_write_enable && (class_reg == c);

      always @(posedge clk) begin
        if (!rst_n) begin
          lossless_reg[c] <= 1'b0;
          alpha_reg[c*ALPHA_W+:ALPHA_W] <= ALPHA_RESET;
          headroom_reg[c*CNT_W+:CNT_W] <= HEADROOM_RESET;
          isch_weight_reg[c*WEIGHT_W+:WEIGHT_W] <= WEIGHT_RESET;
          reseq_weight_reg[c*WEIGHT_W+:WEIGHT_W] <= WEIGHT_RESET;
          pool_min_reg[c*CNT_W+:CNT_W] <= POOL_MIN_RESET;
          pool_cap_reg[c*CNT_W+:CNT_W] <= POOL_CAP_RESET;
        end else begin
          if (class_write && select_reg[SEL_CLASS_CFG]) begin
            lossless_reg[c] <= class_flags_write[0];
            alpha_reg[c*ALPHA_W+:ALPHA_W] <= class_flags_write[3:1];
            headroom_reg[c*CNT_W+:CNT_W] <= headroom_write;
          end
          if (class_write && select_reg[SEL_ISCH_WEIGHT]) begin
            isch_weight_reg[c*WEIGHT_W+:WEIGHT_W] <= isch_weight_write;
          end
          if (class_write && select_reg[SEL_RESEQ_WEIGHT]) begin
            reseq_weight_reg[c*WEIGHT_W+:WEIGHT_W] <= reseq_weight_write;
          end
          if (class_write && select_reg[SEL_POOL_MIN]) begin
            pool_min_reg[c*CNT_W+:CNT_W] <= pool_min_write;
          end
          if (class_write && select_reg[SEL_POOL_CAP]) begin
            pool_cap_reg[c*CNT_W+:CNT_W] <= pool_cap_write;
          end
        end
      end
    end
  endgenerate

  // Plane enables and drain status
  wire [NK-1:0] drained;
  wire          drained_rise;
  genvar p;

`ifdef LPPS_NO_DRAIN
  wire unused_drain_inputs;

  assign cfg_plane_enable    = {NK{1'b1}};
  assign drained             = {NK{1'b0}};
  assign drained_rise        = 1'b0;
  assign unused_drain_inputs = |{s_disp_busy, s_ibuf_busy, s_reasm_busy, s_plane_empty};
`else
  // A copy can still be dispatched to a plane two cycles after its enable
  // falls and show up in a busy flag after that. The idle flags only count
  // once the enable has been low for DRAIN_WAIT + 1 cycles.
  localparam [1:0] DRAIN_WAIT = 2'd3;

  reg  [NK-1:0] plane_enable_reg;
  reg  [NK-1:0] drained_reg;
  wire [NK-1:0] plane_enable_next;
  wire [NK-1:0] drained_next;

  assign plane_enable_next = (write_enable && select_reg[SEL_PLANE_EN]) ?
      ((plane_enable_reg & ~lane_mask[NK-1:0]) | (s_apb_pwdata[NK-1:0] & lane_mask[NK-1:0])) :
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

  assign cfg_plane_enable = plane_enable_reg;
  assign drained          = drained_reg;
  assign drained_rise     = |(drained_next & ~drained_reg);
`endif

  // Memory error reports come from every buffer across the die, so we count
  // them and pick the one to log in a register stage of their own. Events
  // reach the counters, the log and INT_STATUS one cycle after the strobes.
  reg     [EVENT_W-1:0] corr_events;
  reg     [EVENT_W-1:0] uncorr_events;
  reg                   cell_uncorr_event;
  reg                   table_uncorr_event;
  integer               buffer;

  always @(*) begin
    corr_events        = {EVENT_W{1'b0}};
    uncorr_events      = {EVENT_W{1'b0}};
    cell_uncorr_event  = 1'b0;
    table_uncorr_event = 1'b0;
    for (buffer = 0; buffer < NP; buffer = buffer + 1) begin
      corr_events = corr_events +
          {{(EVENT_W - 1) {1'b0}}, s_ibuf_ecc_corr[2*buffer+ECC_CELL]} +
          {{(EVENT_W - 1) {1'b0}}, s_ibuf_ecc_corr[2*buffer+ECC_TABLE]} +
          {{(EVENT_W - 1) {1'b0}}, s_ebuf_ecc_corr[2*buffer+ECC_CELL]} +
          {{(EVENT_W - 1) {1'b0}}, s_ebuf_ecc_corr[2*buffer+ECC_TABLE]};
      uncorr_events = uncorr_events +
          {{(EVENT_W - 1) {1'b0}}, s_ibuf_ecc_uncorr[2*buffer+ECC_CELL]} +
          {{(EVENT_W - 1) {1'b0}}, s_ibuf_ecc_uncorr[2*buffer+ECC_TABLE]} +
          {{(EVENT_W - 1) {1'b0}}, s_ebuf_ecc_uncorr[2*buffer+ECC_CELL]} +
          {{(EVENT_W - 1) {1'b0}}, s_ebuf_ecc_uncorr[2*buffer+ECC_TABLE]};
      cell_uncorr_event = cell_uncorr_event || s_ibuf_ecc_uncorr[2*buffer+ECC_CELL] ||
          s_ebuf_ecc_uncorr[2*buffer+ECC_CELL];
      table_uncorr_event = table_uncorr_event || s_ibuf_ecc_uncorr[2*buffer+ECC_TABLE] ||
          s_ebuf_ecc_uncorr[2*buffer+ECC_TABLE];
      corr_events = corr_events + {{(EVENT_W - 1) {1'b0}}, s_eseq_ecc_corr[buffer]};
      uncorr_events = uncorr_events + {{(EVENT_W - 1) {1'b0}}, s_eseq_ecc_uncorr[buffer]};
      table_uncorr_event = table_uncorr_event || s_eseq_ecc_uncorr[buffer];
    end
  end

  // Error log sources in priority order: per port the input buffer, the
  // output buffer, then the resequencer links
  localparam SOURCE_IBUF = 0;
  localparam SOURCE_EBUF = 1;
  localparam SOURCE_ESEQ = 2;

  wire    [ERR_SOURCES-1:0] log_valid;
  wire    [ERR_SOURCES-1:0] log_first;
  reg     [     KIND_W-1:0] log_kind;
  reg                       log_egress;
  reg     [            3:0] log_port;
  reg     [ ERR_ADDR_W-1:0] log_addr;
  reg     [      SYN_W-1:0] log_syndrome;
  reg     [    TABLE_W-1:0] log_table;
  integer                   source_port;

  generate
    for (p = 0; p < NP; p = p + 1) begin : g_log_source
      assign log_valid[3*p+SOURCE_IBUF] = s_ibuf_ecc_log_valid[p];
      assign log_valid[3*p+SOURCE_EBUF] = s_ebuf_ecc_log_valid[p];
      assign log_valid[3*p+SOURCE_ESEQ] = s_eseq_ecc_log_valid[p];
    end
  endgenerate

  assign log_first = log_valid & ~(log_valid - 1'b1);

  // The resequencer reports only table errors of one table, so its kind
  // comes from its strobes and its table code is fixed
  always @(*) begin
    log_kind     = {KIND_W{1'b0}};
    log_egress   = 1'b0;
    log_port     = 4'd0;
    log_addr     = {ERR_ADDR_W{1'b0}};
    log_syndrome = {SYN_W{1'b0}};
    log_table    = {TABLE_W{1'b0}};
    for (source_port = 0; source_port < NP; source_port = source_port + 1) begin
      if (log_first[3*source_port+SOURCE_IBUF]) begin
        log_port = log_port | source_port[3:0];
        log_kind = log_kind | s_ibuf_ecc_log_kind[source_port*KIND_W+:KIND_W];
        log_addr = log_addr | s_ibuf_ecc_log_addr[source_port*ERR_ADDR_W+:ERR_ADDR_W];
        log_syndrome = log_syndrome | s_ibuf_ecc_log_syndrome[source_port*SYN_W+:SYN_W];
        log_table = log_table | s_ibuf_ecc_log_table[source_port*TABLE_W+:TABLE_W];
      end
      if (log_first[3*source_port+SOURCE_EBUF]) begin
        log_egress = 1'b1;
        log_port = log_port | source_port[3:0];
        log_kind = log_kind | s_ebuf_ecc_log_kind[source_port*KIND_W+:KIND_W];
        log_addr = log_addr | s_ebuf_ecc_log_addr[source_port*ERR_ADDR_W+:ERR_ADDR_W];
        log_syndrome = log_syndrome | s_ebuf_ecc_log_syndrome[source_port*SYN_W+:SYN_W];
        log_table = log_table | s_ebuf_ecc_log_table[source_port*TABLE_W+:TABLE_W];
      end
      if (log_first[3*source_port+SOURCE_ESEQ]) begin
        log_egress = 1'b1;
        log_port = log_port | source_port[3:0];
        log_kind = log_kind | (s_eseq_ecc_uncorr[source_port] ? `LPPS_ERR_TABLE_UNCORR :
            `LPPS_ERR_TABLE_CORR);
        log_addr = log_addr | s_eseq_ecc_log_addr[source_port*ERR_ADDR_W+:ERR_ADDR_W];
        log_syndrome = log_syndrome | s_eseq_ecc_log_syndrome[source_port*SYN_W+:SYN_W];
        log_table = log_table | `LPPS_TABLE_PACKET_LINK;
      end
    end
  end

  reg [   EVENT_W-1:0] corr_events_reg;
  reg [   EVENT_W-1:0] uncorr_events_reg;
  reg                  cell_uncorr_reg;
  reg                  table_uncorr_reg;
  reg                  error_valid_reg;
  reg [    KIND_W-1:0] error_kind_reg;
  reg                  error_egress_reg;
  reg [           3:0] error_port_reg;
  reg [ERR_ADDR_W-1:0] error_addr_reg;
  reg [     SYN_W-1:0] error_syndrome_reg;
  reg [   TABLE_W-1:0] error_table_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_events_reg   <= {EVENT_W{1'b0}};
      uncorr_events_reg <= {EVENT_W{1'b0}};
      cell_uncorr_reg   <= 1'b0;
      table_uncorr_reg  <= 1'b0;
      error_valid_reg   <= 1'b0;
    end else begin
      corr_events_reg   <= corr_events;
      uncorr_events_reg <= uncorr_events;
      cell_uncorr_reg   <= cell_uncorr_event;
      table_uncorr_reg  <= table_uncorr_event;
      error_valid_reg   <= |log_valid;
    end
  end

  always @(posedge clk) begin
    error_kind_reg     <= log_kind;
    error_egress_reg   <= log_egress;
    error_port_reg     <= log_port;
    error_addr_reg     <= log_addr;
    error_syndrome_reg <= log_syndrome;
    error_table_reg    <= log_table;
  end

  // Memory error counters; a clearing write keeps the events of its cycle
  reg  [COUNTER_W-1:0] ecc_corr_count_reg;
  reg  [COUNTER_W-1:0] ecc_uncorr_count_reg;
  wire [  COUNTER_W:0] corr_sum;
  wire [  COUNTER_W:0] uncorr_sum;
  wire                 corr_clear;
  wire                 uncorr_clear;

  assign corr_sum = {1'b0, ecc_corr_count_reg} +
      {{(COUNTER_W + 1 - EVENT_W) {1'b0}}, corr_events_reg};
  assign uncorr_sum = {1'b0, ecc_uncorr_count_reg} +
      {{(COUNTER_W + 1 - EVENT_W) {1'b0}}, uncorr_events_reg};
  assign corr_clear = write_enable && select_reg[SEL_ECC_CORR_COUNT];
  assign uncorr_clear = write_enable && select_reg[SEL_ECC_UNCORR_COUNT];

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr_count_reg   <= {COUNTER_W{1'b0}};
      ecc_uncorr_count_reg <= {COUNTER_W{1'b0}};
    end else begin
      if (corr_clear) begin
        ecc_corr_count_reg <= {{(COUNTER_W - EVENT_W) {1'b0}}, corr_events_reg};
      end else begin
        ecc_corr_count_reg <= corr_sum[COUNTER_W] ? {COUNTER_W{1'b1}} : corr_sum[COUNTER_W-1:0];
      end
      if (uncorr_clear) begin
        ecc_uncorr_count_reg <= {{(COUNTER_W - EVENT_W) {1'b0}}, uncorr_events_reg};
      end else begin
        ecc_uncorr_count_reg <= uncorr_sum[COUNTER_W] ? {COUNTER_W{1'b1}} :
            uncorr_sum[COUNTER_W-1:0];
      end
    end
  end

  // Error log, the first error since reset or the last clear
  reg                   errlog_valid_reg;
  reg  [    KIND_W-1:0] errlog_kind_reg;
  reg                   errlog_egress_reg;
  reg  [           3:0] errlog_port_reg;
  reg  [ERR_ADDR_W-1:0] errlog_addr_reg;
  reg  [     SYN_W-1:0] errlog_syndrome_reg;
  reg  [   TABLE_W-1:0] errlog_table_reg;
  wire                  errlog_clear;
  wire                  errlog_load;

  assign errlog_clear = write_enable && select_reg[SEL_ERRLOG0];
  assign errlog_load  = error_valid_reg && (errlog_clear || !errlog_valid_reg);

  always @(posedge clk) begin
    if (!rst_n || (errlog_clear && !errlog_load)) begin
      errlog_valid_reg    <= 1'b0;
      errlog_kind_reg     <= {KIND_W{1'b0}};
      errlog_egress_reg   <= 1'b0;
      errlog_port_reg     <= 4'd0;
      errlog_addr_reg     <= {ERR_ADDR_W{1'b0}};
      errlog_syndrome_reg <= {SYN_W{1'b0}};
      errlog_table_reg    <= {TABLE_W{1'b0}};
    end else if (errlog_load) begin
      errlog_valid_reg    <= 1'b1;
      errlog_kind_reg     <= error_kind_reg;
      errlog_egress_reg   <= error_egress_reg;
      errlog_port_reg     <= error_port_reg;
      errlog_addr_reg     <= error_addr_reg;
      errlog_syndrome_reg <= error_syndrome_reg;
      errlog_table_reg    <= error_table_reg;
    end
  end

  // Interrupt status and enable
  reg  [INT_W-1:0] int_event;
  wire [INT_W-1:0] int_status_next;
  wire [INT_W-1:0] int_enable_next;

  always @(*) begin
    int_event                 = {INT_W{1'b0}};
    int_event[INT_LENERR]     = |s_lenerr_valid;
    int_event[INT_MALFORMED]  = |s_malformed_valid;
    int_event[INT_ECC_CORR]   = (corr_events_reg != {EVENT_W{1'b0}});
    int_event[INT_ECC_UNCORR] = cell_uncorr_reg;
    int_event[INT_FATAL]      = table_uncorr_reg;
    int_event[INT_DRAINED]    = drained_rise;
  end

  // A new event wins over a clear in the same cycle, so no event is lost
  assign int_status_next = (int_status_reg &
      ~(int_clear & {INT_W{write_enable && select_reg[SEL_INT_STATUS]}})) | int_event;
  assign int_enable_next = (write_enable && select_reg[SEL_INT_ENABLE]) ? int_enable_write :
      int_enable_reg;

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
      wire port_selected = (drop_port_reg == port);

      for (c = 0; c < NC; c = c + 1) begin : g_drop
        reg [COUNTER_W-1:0] count_reg;
        wire increment = s_drop_valid[port] && (drop_class == c);
        wire clear = write_enable && select_reg[SEL_DROP_COUNT] && port_selected &&
            (class_reg == c);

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
      wire event_selected = (event_port_reg == port);
      wire malformed_clear = write_enable && select_reg[SEL_MALFORMED_COUNT] && event_selected;
      wire lenerr_clear = write_enable && select_reg[SEL_LENERR_COUNT] && event_selected;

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

  // Flow statistics fetch
  wire [31:0] flow_sel_value;
  wire [31:0] flow_status_value;
  wire [31:0] flow_pkts_value;
  wire [31:0] flow_bytes_lo_value;
  wire [31:0] flow_bytes_hi_value;

`ifdef LPPS_NO_FLOWSTATS
  wire unused_stats;

  assign m_stat_input        = {`LPPS_PORT_W{1'b0}};
  assign m_stat_class        = {`LPPS_CLASS_W{1'b0}};
  assign flow_sel_value      = 32'd0;
  assign flow_status_value   = 32'd0;
  assign flow_pkts_value     = 32'd0;
  assign flow_bytes_lo_value = 32'd0;
  assign flow_bytes_hi_value = 32'd0;
  assign unused_stats        = |{s_stat_pkts, s_stat_bytes};
`else
  localparam PKTS_W = `LPPS_STAT_PKTS_W;
  localparam BYTES_W = `LPPS_STAT_BYTES_W;
  localparam FLOW_SEL_W = 10;

  // The resequencers register the counters of the selected flow one cycle
  // after the select moves, so a fetch takes its snapshot in the second cycle
  // after the write.
  reg  [FLOW_SEL_W-1:0] flow_sel_reg;
  reg  [           1:0] fetch_reg;
  reg  [    PKTS_W-1:0] flow_pkts_reg;
  reg  [   BYTES_W-1:0] flow_bytes_reg;
  wire                  flow_sel_write;
  wire [           3:0] flow_output;
  wire                  flow_output_in_build;
  wire [   PORT_IW-1:0] flow_output_index;

  assign flow_sel_write = write_enable && select_reg[SEL_FLOW_SEL];
  assign flow_output = flow_sel_reg[7:4];
  assign flow_output_in_build = ({28'd0, flow_output} < NP);
  assign flow_output_index = flow_output[PORT_IW-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      flow_sel_reg   <= {FLOW_SEL_W{1'b0}};
      fetch_reg      <= 2'b00;
      flow_pkts_reg  <= {PKTS_W{1'b0}};
      flow_bytes_reg <= {BYTES_W{1'b0}};
    end else begin
      if (flow_sel_write) begin
        flow_sel_reg <= (flow_sel_reg & ~lane_mask[FLOW_SEL_W-1:0]) |
            (s_apb_pwdata[FLOW_SEL_W-1:0] & lane_mask[FLOW_SEL_W-1:0]);
      end
      fetch_reg <= {fetch_reg[0], flow_sel_write};
      if (fetch_reg[1]) begin
        flow_pkts_reg <= flow_output_in_build ?
            s_stat_pkts[flow_output_index*PKTS_W+:PKTS_W] : {PKTS_W{1'b0}};
        flow_bytes_reg <= flow_output_in_build ?
            s_stat_bytes[flow_output_index*BYTES_W+:BYTES_W] : {BYTES_W{1'b0}};
      end
    end
  end

  assign m_stat_input        = flow_sel_reg[3:0];
  assign m_stat_class        = flow_sel_reg[9:8];
  assign flow_sel_value      = {{(32 - FLOW_SEL_W) {1'b0}}, flow_sel_reg};
  assign flow_status_value   = {31'd0, |fetch_reg};
  assign flow_pkts_value     = flow_pkts_reg;
  assign flow_bytes_lo_value = flow_bytes_reg[31:0];
  assign flow_bytes_hi_value = {{(64 - BYTES_W) {1'b0}}, flow_bytes_reg[BYTES_W-1:32]};
`endif

  // Multicast groups
  wire [31:0] mcast_group_value;

`ifdef LPPS_NO_MCAST
  wire unused_group;

  assign cfg_mcast_group   = {(NG * NP) {1'b0}};
  assign mcast_group_value = 32'd0;
  assign unused_group      = |group_reg;
`else
  reg  [NG*NP-1:0] mcast_group_reg;
  wire [   NP-1:0] mcast_group_current;
  wire [   NP-1:0] mcast_group_write;
  genvar g;

  assign mcast_group_current = mcast_group_reg[group_reg*NP+:NP];
  assign mcast_group_write = (mcast_group_current & ~lane_mask[NP-1:0]) |
      (s_apb_pwdata[NP-1:0] & lane_mask[NP-1:0]);

  generate
    for (g = 0; g < NG; g = g + 1) begin : g_group
      always @(posedge clk) begin
        if (!rst_n) begin
          mcast_group_reg[g*NP+:NP] <= {NP{1'b0}};
        end else if (write_enable && select_reg[SEL_MCAST_GROUP] && (group_reg == g)) begin
          mcast_group_reg[g*NP+:NP] <= mcast_group_write;
        end
      end
    end
  endgenerate

  assign cfg_mcast_group   = mcast_group_reg;
  assign mcast_group_value = {{(32 - NP) {1'b0}}, mcast_group_current};
`endif

  // Read mux
  reg [31:0] read_data;

  always @(*) begin
    read_data = 32'd0;
    if (select_reg[SEL_ID]) read_data = ID_VALUE;
    if (select_reg[SEL_BUILD]) read_data = BUILD_VALUE;
    if (select_reg[SEL_LIMITS]) read_data = LIMITS_VALUE;
    if (select_reg[SEL_PLANE_EN]) read_data = {{(32 - NK) {1'b0}}, cfg_plane_enable};
    if (select_reg[SEL_PLANE_STATUS]) begin
      read_data = {{(32 - 2 * NK) {1'b0}}, cfg_plane_enable, drained};
    end
    if (select_reg[SEL_CLASS_CFG]) read_data = class_cfg_value;
    if (select_reg[SEL_ISCH_WEIGHT]) read_data = isch_weight_value;
    if (select_reg[SEL_RESEQ_WEIGHT]) read_data = reseq_weight_value;
    if (select_reg[SEL_POOL_MIN]) read_data = pool_min_value;
    if (select_reg[SEL_POOL_CAP]) read_data = pool_cap_value;
    if (select_reg[SEL_INT_STATUS]) read_data = {{(32 - INT_W) {1'b0}}, int_status_reg};
    if (select_reg[SEL_INT_ENABLE]) read_data = {{(32 - INT_W) {1'b0}}, int_enable_reg};
    if (select_reg[SEL_ECC_CORR_COUNT]) read_data = ecc_corr_count_reg;
    if (select_reg[SEL_ECC_UNCORR_COUNT]) read_data = ecc_uncorr_count_reg;
    if (select_reg[SEL_ERRLOG0]) begin
      read_data = {
        4'd0,
        errlog_addr_reg,
        4'd0,
        errlog_port_reg,
        3'd0,
        errlog_egress_reg,
        1'b0,
        errlog_kind_reg,
        errlog_valid_reg
      };
    end
    if (select_reg[SEL_ERRLOG1]) begin
      read_data = {16'd0, errlog_table_reg, {(12 - SYN_W) {1'b0}}, errlog_syndrome_reg};
    end
    if (select_reg[SEL_DROP_COUNT]) begin
      read_data = drop_count[{drop_port_reg, class_reg}*COUNTER_W+:COUNTER_W];
    end
    if (select_reg[SEL_MALFORMED_COUNT]) begin
      read_data = malformed_count[event_port_reg*COUNTER_W+:COUNTER_W];
    end
    if (select_reg[SEL_LENERR_COUNT]) begin
      read_data = lenerr_count[event_port_reg*COUNTER_W+:COUNTER_W];
    end
    if (select_reg[SEL_FLOW_SEL]) read_data = flow_sel_value;
    if (select_reg[SEL_FLOW_STATUS]) read_data = flow_status_value;
    if (select_reg[SEL_FLOW_PKTS]) read_data = flow_pkts_value;
    if (select_reg[SEL_FLOW_BYTES_LO]) read_data = flow_bytes_lo_value;
    if (select_reg[SEL_FLOW_BYTES_HI]) read_data = flow_bytes_hi_value;
    if (select_reg[SEL_MCAST_GROUP]) read_data = mcast_group_value;
  end

  assign s_apb_prdata     = (complete && !s_apb_pwrite) ? read_data : 32'd0;
  assign s_apb_pready     = ready;
  assign s_apb_pslverr    = slave_error;
  assign irq              = irq_reg;

  // Configuration outputs
  assign cfg_pool_min     = pool_min_reg;
  assign cfg_pool_cap     = pool_cap_reg;
  assign cfg_isch_weight  = isch_weight_reg;
  assign cfg_reseq_weight = reseq_weight_reg;
  assign cfg_lossless     = lossless_reg;
  assign cfg_alpha        = alpha_reg;
  assign cfg_headroom     = headroom_reg;

endmodule
