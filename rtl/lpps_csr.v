// APB4 register block
//
// The APB slave of the core, with the register file, counters, error log,
// flow statistics and on the port die the link registers in submodules. We decode the address page by page and run
// the value checks in the setup phase, and keep the result and the write data
// in registers, so the access phase drives PRDATA and PSLVERR and writes from
// registers alone. PREADY is low in reset and in the cycle after it and high
// otherwise, so an access that meets a reset waits and then acts on the reset
// register file.
`include "lpps_defs.vh"

module lpps_csr #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter EBUF_CELLS  = `LPPS_EBUF_CELLS,
    parameter LMAX        = `LPPS_LMAX,
    parameter IBUF_CELLS  = `LPPS_IBUF_CELLS,
    parameter DIE_BUILD   = 0
) (
    input wire clk,
    input wire rst_n,

    input  wire        s_apb_presetn,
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

    input wire [          NUM_PLANES-1:0] s_plane_avail,
    input wire [          NUM_PLANES-1:0] s_plane_down,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_lane_up,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_down,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_crc_err,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_nak,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_replay,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_ecc_corr,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_ecc_uncorr,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_ecc_fatal,

    output wire irq,

    output wire [NUM_PLANES-1:0] m_plane_hold
);

  localparam NP = NUM_PORTS;
  localparam NK = NUM_PLANES;
  localparam NC = NUM_CLASSES;
  localparam NG = `LPPS_NUM_GROUPS;
  localparam PORT_W = `LPPS_PORT_W;
  localparam DATA_W = 32;
  localparam INT_W = 8;
  localparam EVENT_W = $clog2(5 * NP + 1);
  localparam LINK_W = DIE_BUILD ? $clog2(2 * NK * NP + 1) : 1;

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

  // DROP_COUNT takes a word per (input, class). With a five-bit port field
  // it no longer fits page 1, so the 32-port family moves it to 0x600-0x7FF.
  localparam DROP_SPAN_W = PORT_W + 4;
  localparam [11:0] ADDR_DROP_COUNT = (PORT_W > 4) ? 12'h600 : 12'h100;

  // One-hot entries cover a multicast group page or the whole DROP_COUNT
  // block, whichever needs more address bits
  localparam ENTRY_W = (PORT_W + 2 > 6) ? PORT_W + 2 : 6;
  localparam WORDS = 1 << ENTRY_W;

  // Pages by paddr[11:8]: the core registers, MALFORMED_COUNT and
  // LENERR_COUNT, flow statistics, MCAST_GROUP
  localparam [3:0] PAGE_CORE = 4'h0;
  localparam [3:0] PAGE_EVENT_COUNT = 4'h2;
  localparam [3:0] PAGE_FLOW = 4'h3;
  localparam [3:0] PAGE_MCAST_GROUP = 4'h4;
  localparam [3:0] PAGE_LINK = 4'h5;

  // Per-class blocks of the core page by paddr[7:4], event counters by the
  // address bits above the port field
  localparam [3:0] BLOCK_CLASS_CFG = 4'h2;
  localparam [3:0] BLOCK_ISCH_WEIGHT = 4'h3;
  localparam [3:0] BLOCK_RESEQ_WEIGHT = 4'h4;
  localparam [3:0] BLOCK_POOL_MIN = 4'h5;
  localparam [3:0] BLOCK_POOL_CAP = 4'h9;
  localparam EVENT_BLOCK_W = 6 - PORT_W;
  localparam [EVENT_BLOCK_W-1:0] BLOCK_MALFORMED_COUNT = 0;
  localparam [EVENT_BLOCK_W-1:0] BLOCK_LENERR_COUNT = 1;

  // Link page of the port die by paddr[7:4], the plane by paddr[3:2]
  localparam [3:0] BLOCK_LANE_UP = 4'h0;
  localparam [3:0] BLOCK_LANE_DOWN = 4'h1;
  localparam [3:0] BLOCK_CRC_ERR_COUNT = 4'h2;
  localparam [3:0] BLOCK_DOWN_COUNT = 4'h5;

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
  localparam SEL_LANE_UP = 25;
  localparam SEL_LANE_DOWN = 26;
  localparam SEL_LINK_COUNT = 27;
  localparam SEL_W = 28;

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
  localparam BUILD_PORT_DIE = (DIE_BUILD != 0);
  localparam [7:0] BUILD_PORTS = NP;
  localparam [3:0] BUILD_PLANES = NK;
  localparam [3:0] BUILD_CLASSES = NC;
  localparam [31:0] BUILD_VALUE = {
    BUILD_VERSION,
    4'd0,
    BUILD_PORT_DIE,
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

  // Handshake: ready from the second cycle after reset
  // The handshake registers take the APB reset, which is the core's pin,
  // while the rest of the block takes its unit reset one cycle later. This
  // keeps PREADY low from the first cycle with the pin low, and an access
  // set up in the first cycle after reset still meets the reset values.
  reg  ready_reg;
  wire ready;

  always @(posedge clk) begin
    if (!s_apb_presetn) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= 1'b1;
    end
  end

  // The first reset cycle still holds the ready of before, so we mask it
  assign ready = ready_reg && s_apb_presetn;

  // Address fields
  wire word_aligned;
  wire [3:0] page;
  wire [5:0] word;
  wire [3:0] block;
  wire [1:0] class_field;
  wire [PORT_W-1:0] drop_port_field;
  wire [PORT_W-1:0] event_port_field;
  wire [EVENT_BLOCK_W-1:0] event_block;
  wire [ENTRY_W-1:0] entry_field;
  wire drop_region;
  wire class_in_build;
  wire drop_port_in_build;
  wire event_port_in_build;
  wire plane_in_build;

  assign word_aligned        = (s_apb_paddr[1:0] == 2'b00);
  assign page                = s_apb_paddr[11:8];
  assign word                = s_apb_paddr[7:2];
  assign block               = s_apb_paddr[7:4];
  assign class_field         = s_apb_paddr[3:2];
  assign drop_port_field     = s_apb_paddr[DROP_SPAN_W-1:4];
  assign event_port_field    = s_apb_paddr[PORT_W+1:2];
  assign event_block         = s_apb_paddr[7:PORT_W+2];
  assign entry_field         = s_apb_paddr[ENTRY_W+1:2];
  assign drop_region         = (s_apb_paddr[11:DROP_SPAN_W] == ADDR_DROP_COUNT[11:DROP_SPAN_W]);
  assign class_in_build      = ({30'd0, class_field} < NC);
  assign drop_port_in_build  = ({{(32 - PORT_W) {1'b0}}, drop_port_field} < NP);
  assign event_port_in_build = ({{(32 - PORT_W) {1'b0}}, event_port_field} < NP);
  assign plane_in_build      = ({30'd0, class_field} < NK);

  // Page selects
  wire core_page;
  wire drop_page;
  wire event_page;
  wire flow_page;
  wire group_page;
  wire link_page;

  assign core_page  = word_aligned && (page == PAGE_CORE);
  assign drop_page  = word_aligned && drop_region;
  assign event_page = word_aligned && (page == PAGE_EVENT_COUNT);
  assign flow_page  = word_aligned && (page == PAGE_FLOW) && BUILD_FLOWSTATS;
  assign group_page = word_aligned && (page == PAGE_MCAST_GROUP) && BUILD_MCAST;
  assign link_page  = word_aligned && (page == PAGE_LINK) && BUILD_PORT_DIE && plane_in_build;

  // Register selects, each from its page and at most six address bits
  reg [SEL_W-1:0] select;

  always @(*) begin
    select = {SEL_W{1'b0}};
    select[SEL_ID] = core_page && (word == ADDR_ID[7:2]);
    select[SEL_BUILD] = core_page && (word == ADDR_BUILD[7:2]);
    select[SEL_LIMITS] = core_page && (word == ADDR_LIMITS[7:2]);
    select[SEL_PLANE_EN] = core_page && (word == ADDR_PLANE_EN[7:2]);
    select[SEL_PLANE_STATUS] = core_page && (word == ADDR_PLANE_STATUS[7:2]);
    select[SEL_CLASS_CFG] = core_page && class_in_build && (block == BLOCK_CLASS_CFG);
    select[SEL_ISCH_WEIGHT] = core_page && class_in_build && (block == BLOCK_ISCH_WEIGHT);
    select[SEL_RESEQ_WEIGHT] = core_page && class_in_build && (block == BLOCK_RESEQ_WEIGHT);
    select[SEL_POOL_MIN] = core_page && class_in_build && (block == BLOCK_POOL_MIN);
    select[SEL_POOL_CAP] = core_page && class_in_build && (block == BLOCK_POOL_CAP);
    select[SEL_INT_STATUS] = core_page && (word == ADDR_INT_STATUS[7:2]);
    select[SEL_INT_ENABLE] = core_page && (word == ADDR_INT_ENABLE[7:2]);
    select[SEL_ECC_CORR_COUNT] = core_page && (word == ADDR_ECC_CORR_COUNT[7:2]);
    select[SEL_ECC_UNCORR_COUNT] = core_page && (word == ADDR_ECC_UNCORR_COUNT[7:2]);
    select[SEL_ERRLOG0] = core_page && (word == ADDR_ERRLOG0[7:2]);
    select[SEL_ERRLOG1] = core_page && (word == ADDR_ERRLOG1[7:2]);
    select[SEL_DROP_COUNT] = drop_page && class_in_build && drop_port_in_build;
    select[SEL_MALFORMED_COUNT] = event_page && event_port_in_build &&
        (event_block == BLOCK_MALFORMED_COUNT);
    select[SEL_LENERR_COUNT] = event_page && event_port_in_build &&
        (event_block == BLOCK_LENERR_COUNT);
    select[SEL_FLOW_SEL] = flow_page && (word == ADDR_FLOW_SEL[7:2]);
    select[SEL_FLOW_STATUS] = flow_page && (word == ADDR_FLOW_STATUS[7:2]);
    select[SEL_FLOW_PKTS] = flow_page && (word == ADDR_FLOW_PKTS[7:2]);
    select[SEL_FLOW_BYTES_LO] = flow_page && (word == ADDR_FLOW_BYTES_LO[7:2]);
    select[SEL_FLOW_BYTES_HI] = flow_page && (word == ADDR_FLOW_BYTES_HI[7:2]);
    select[SEL_MCAST_GROUP] = group_page;
    select[SEL_LANE_UP] = link_page && (block == BLOCK_LANE_UP);
    select[SEL_LANE_DOWN] = link_page && (block == BLOCK_LANE_DOWN);
    select[SEL_LINK_COUNT] = link_page && (block >= BLOCK_CRC_ERR_COUNT) &&
        (block <= BLOCK_DOWN_COUNT);
  end

  // Access checks of the setup phase
  wire in_map;
  wire read_only;
  wire value_refused;

  assign in_map = |select;
  assign read_only = select[SEL_ID] || select[SEL_BUILD] || select[SEL_LIMITS] ||
      select[SEL_PLANE_STATUS] || select[SEL_ERRLOG1] || select[SEL_FLOW_STATUS] ||
      select[SEL_FLOW_PKTS] || select[SEL_FLOW_BYTES_LO] || select[SEL_FLOW_BYTES_HI] ||
      select[SEL_LANE_UP] || (select[SEL_PLANE_EN] && !BUILD_DRAIN);

  // Array entries as one-hot selects, so the counters and groups need no
  // index decode behind the registers. Drop counters and multicast groups
  // both take their entry from the word address. A group page has paddr[8]
  // low, so a group entry stays below 64 where the field is seven bits.
  wire [WORDS-1:0] entry_select;
  wire [NP-1:0] event_select;
  wire [NC-1:0] class_select;
  genvar entry;

  generate
    for (entry = 0; entry < WORDS; entry = entry + 1) begin : g_entry_select
      assign entry_select[entry] = (entry_field == entry);
    end
    for (entry = 0; entry < NP; entry = entry + 1) begin : g_event_select
      assign event_select[entry] = (event_port_field == entry);
    end
    for (entry = 0; entry < NC; entry = entry + 1) begin : g_class_select
      assign class_select[entry] = (class_field == entry);
    end
  endgenerate

  // Decode registers. They load in the setup phase and again in every cycle
  // the access phase waits, so an access that meets a reset is decoded and
  // checked against the reset register file in the first cycle after it. The
  // write data is taken here too, because APB holds it through the access
  // phase and the registers then see no port in the cycle they are written.
  wire              decode_load;
  reg               pending_reg;
  reg  [ SEL_W-1:0] select_reg;
  reg               read_reg;
  reg               error_reg;
  reg               write_ok_reg;
  reg  [       1:0] class_reg;
  reg  [    NC-1:0] class_select_reg;
  reg  [ WORDS-1:0] entry_select_reg;
  reg  [    NP-1:0] event_select_reg;
  reg  [DATA_W-1:0] data_reg;
  reg  [       3:0] strobe_reg;

  assign decode_load = s_apb_psel && (!s_apb_penable || !ready);

  // Entries past both the groups and the drop counters of a small build
  wire unused_entry_select;
  assign unused_entry_select = |{1'b0, entry_select_reg};

  always @(posedge clk) begin
    if (!s_apb_presetn) begin
      pending_reg  <= 1'b0;
      select_reg   <= {SEL_W{1'b0}};
      read_reg     <= 1'b0;
      error_reg    <= 1'b0;
      write_ok_reg <= 1'b0;
    end else begin
      pending_reg <= decode_load;
      if (decode_load) begin
        select_reg   <= select;
        read_reg     <= !s_apb_pwrite;
        error_reg    <= !in_map || (s_apb_pwrite && (read_only || value_refused));
        write_ok_reg <= s_apb_pwrite && in_map && !read_only && !value_refused;
      end
    end
  end

  always @(posedge clk) begin
    if (decode_load) begin
      class_reg        <= class_field;
      class_select_reg <= class_select;
      entry_select_reg <= entry_select;
      event_select_reg <= event_select;
      data_reg         <= s_apb_pwdata;
      strobe_reg       <= s_apb_pstrb;
    end
  end

  wire [DATA_W-1:0] write_data = data_reg;
  wire [DATA_W-1:0] write_mask = {
    {8{strobe_reg[3]}}, {8{strobe_reg[2]}}, {8{strobe_reg[1]}}, {8{strobe_reg[0]}}
  };

  // Access phase. APB follows a setup phase with its access phase, so a
  // pending decode marks the access phase without looking at the bus. In the
  // first reset cycle this can complete a write, but every register it
  // enables is in reset then.
  wire complete;
  wire write_enable;

  assign complete     = pending_reg && ready_reg;
  assign write_enable = complete && write_ok_reg;

  // Configuration registers
  wire [31:0] class_cfg_value;
  wire [31:0] isch_weight_value;
  wire [31:0] reseq_weight_value;
  wire [31:0] pool_min_value;
  wire [31:0] pool_cap_value;
  wire [31:0] mcast_group_value;
  wire [NK-1:0] plane_enable;
  wire [NK-1:0] plane_enable_next;
  wire [NK-1:0] drained;
  wire [NK-1:0] drained_next;
  wire drained_rise;

  lpps_csr_regs #(
      .NUM_PORTS  (NP),
      .NUM_PLANES (NK),
      .NUM_CLASSES(NC),
      .EBUF_CELLS (EBUF_CELLS),
      .LMAX       (LMAX)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_check_data        (s_apb_pwdata[15:0]),
      .s_check_strobe      (s_apb_pstrb[1:0]),
      .s_data              (write_data),
      .s_mask              (write_mask),
      .s_check_class       (class_field),
      .s_check_load        (decode_load),
      .s_check_isch_weight (select[SEL_ISCH_WEIGHT]),
      .s_check_reseq_weight(select[SEL_RESEQ_WEIGHT]),
      .s_check_pool_min    (select[SEL_POOL_MIN]),
      .s_check_pool_cap    (select[SEL_POOL_CAP]),
      .m_check_refused     (value_refused),
      .s_access_class      (class_reg),
      .s_access_select     (class_select_reg),
      .s_group_select      (entry_select_reg[NG-1:0]),
      .s_write_class_cfg   (write_enable && select_reg[SEL_CLASS_CFG]),
      .s_write_isch_weight (write_enable && select_reg[SEL_ISCH_WEIGHT]),
      .s_write_reseq_weight(write_enable && select_reg[SEL_RESEQ_WEIGHT]),
      .s_write_pool_min    (write_enable && select_reg[SEL_POOL_MIN]),
      .s_write_pool_cap    (write_enable && select_reg[SEL_POOL_CAP]),
      .s_write_plane_enable(write_enable && select_reg[SEL_PLANE_EN]),
      .s_write_mcast_group (write_enable && select_reg[SEL_MCAST_GROUP]),
      .m_class_cfg_value   (class_cfg_value),
      .m_isch_weight_value (isch_weight_value),
      .m_reseq_weight_value(reseq_weight_value),
      .m_pool_min_value    (pool_min_value),
      .m_pool_cap_value    (pool_cap_value),
      .m_mcast_group_value (mcast_group_value),
      .s_disp_busy         (s_disp_busy),
      .s_ibuf_busy         (s_ibuf_busy),
      .s_reasm_busy        (s_reasm_busy),
      .s_plane_empty       (s_plane_empty),
      .m_drained           (drained),
      .m_drained_next      (drained_next),
      .m_drained_rise      (drained_rise),
      .m_plane_enable_next (plane_enable_next),
      .cfg_plane_enable    (plane_enable),
      .cfg_pool_min        (cfg_pool_min),
      .cfg_pool_cap        (cfg_pool_cap),
      .cfg_isch_weight     (cfg_isch_weight),
      .cfg_reseq_weight    (cfg_reseq_weight),
      .cfg_lossless        (cfg_lossless),
      .cfg_alpha           (cfg_alpha),
      .cfg_headroom        (cfg_headroom),
      .cfg_mcast_group     (cfg_mcast_group)
  );

  // Link registers of the port die. In lpps_top the plane enables are
  // PLANE_EN itself.
  wire [      31:0] link_value;
  wire [LINK_W-1:0] link_corr_events;
  wire [LINK_W-1:0] link_uncorr_events;
  wire              link_ecc_corr;
  wire              link_ecc_uncorr;
  wire              link_fatal;
  wire              link_down;
  wire              links_up;

  generate
    if (DIE_BUILD) begin : g_link
      lpps_csr_link #(
          .NUM_PORTS (NP),
          .NUM_PLANES(NK),
          .LINK_W    (LINK_W)
      ) u_link (
          .clk                (clk),
          .rst_n              (rst_n),
          .s_plane_avail      (s_plane_avail),
          .s_plane_down       (s_plane_down),
          .s_lane_up          (s_lane_up),
          .s_link_down        (s_link_down),
          .s_link_crc_err     (s_link_crc_err),
          .s_link_nak         (s_link_nak),
          .s_link_replay      (s_link_replay),
          .s_link_ecc_corr    (s_link_ecc_corr),
          .s_link_ecc_uncorr  (s_link_ecc_uncorr),
          .s_link_ecc_fatal   (s_link_ecc_fatal),
          .s_plane_enable_next(plane_enable_next),
          .s_drained_next     (drained_next),
          .s_data             (write_data[NP-1:0]),
          .s_mask             (write_mask[NP-1:0]),
          .s_lane_up_select   (entry_select_reg[0+:NK]),
          .s_lane_down_select (entry_select_reg[4+:NK]),
          .s_crc_select       (entry_select_reg[8+:NK]),
          .s_nak_select       (entry_select_reg[12+:NK]),
          .s_replay_select    (entry_select_reg[16+:NK]),
          .s_down_select      (entry_select_reg[20+:NK]),
          .s_clear_lane_down  (write_enable && select_reg[SEL_LANE_DOWN]),
          .s_clear_counter    (write_enable && select_reg[SEL_LINK_COUNT]),
          .cfg_plane_enable   (cfg_plane_enable),
          .m_link_value       (link_value),
          .m_corr_events      (link_corr_events),
          .m_uncorr_events    (link_uncorr_events),
          .m_ecc_corr_event   (link_ecc_corr),
          .m_ecc_uncorr_event (link_ecc_uncorr),
          .m_fatal_event      (link_fatal),
          .m_link_down_event  (link_down),
          .m_links_up_event   (links_up),
          .m_plane_hold       (m_plane_hold)
      );
    end else begin : g_no_link
      wire unused_link;

      assign cfg_plane_enable = plane_enable;
      assign link_value = 32'd0;
      assign link_corr_events = {LINK_W{1'b0}};
      assign link_uncorr_events = {LINK_W{1'b0}};
      assign link_ecc_corr = 1'b0;
      assign link_ecc_uncorr = 1'b0;
      assign link_fatal = 1'b0;
      assign link_down = 1'b0;
      assign links_up = 1'b0;
      assign m_plane_hold = {NK{1'b0}};
      assign unused_link        = |{s_plane_avail, s_plane_down, s_lane_up, s_link_down,
          s_link_crc_err, s_link_nak, s_link_replay, s_link_ecc_corr, s_link_ecc_uncorr,
          s_link_ecc_fatal, plane_enable_next, drained_next};
    end
  endgenerate

  // Memory error log and interrupt
  wire [EVENT_W-1:0] corr_events;
  wire [EVENT_W-1:0] uncorr_events;
  wire [       31:0] errlog0_value;
  wire [       31:0] errlog1_value;
  wire [  INT_W-1:0] int_status;
  wire [  INT_W-1:0] int_enable;

  lpps_csr_errlog #(
      .NUM_PORTS(NP),
      .EVENT_W  (EVENT_W),
      .DIE_BUILD(DIE_BUILD)
  ) u_errlog (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_ibuf_ecc_corr        (s_ibuf_ecc_corr),
      .s_ibuf_ecc_uncorr      (s_ibuf_ecc_uncorr),
      .s_ibuf_ecc_log_valid   (s_ibuf_ecc_log_valid),
      .s_ibuf_ecc_log_kind    (s_ibuf_ecc_log_kind),
      .s_ibuf_ecc_log_addr    (s_ibuf_ecc_log_addr),
      .s_ibuf_ecc_log_syndrome(s_ibuf_ecc_log_syndrome),
      .s_ibuf_ecc_log_table   (s_ibuf_ecc_log_table),
      .s_ebuf_ecc_corr        (s_ebuf_ecc_corr),
      .s_ebuf_ecc_uncorr      (s_ebuf_ecc_uncorr),
      .s_ebuf_ecc_log_valid   (s_ebuf_ecc_log_valid),
      .s_ebuf_ecc_log_kind    (s_ebuf_ecc_log_kind),
      .s_ebuf_ecc_log_addr    (s_ebuf_ecc_log_addr),
      .s_ebuf_ecc_log_syndrome(s_ebuf_ecc_log_syndrome),
      .s_ebuf_ecc_log_table   (s_ebuf_ecc_log_table),
      .s_eseq_ecc_corr        (s_eseq_ecc_corr),
      .s_eseq_ecc_uncorr      (s_eseq_ecc_uncorr),
      .s_eseq_ecc_log_valid   (s_eseq_ecc_log_valid),
      .s_eseq_ecc_log_addr    (s_eseq_ecc_log_addr),
      .s_eseq_ecc_log_syndrome(s_eseq_ecc_log_syndrome),
      .s_malformed_valid      (s_malformed_valid),
      .s_lenerr_valid         (s_lenerr_valid),
      .s_drained_rise         (drained_rise),
      .s_link_ecc_corr        (link_ecc_corr),
      .s_link_ecc_uncorr      (link_ecc_uncorr),
      .s_link_fatal           (link_fatal),
      .s_link_down            (link_down),
      .s_links_up             (links_up),
      .s_data                 (write_data[INT_W-1:0]),
      .s_mask                 (write_mask[INT_W-1:0]),
      .s_clear_status         (write_enable && select_reg[SEL_INT_STATUS]),
      .s_write_enable         (write_enable && select_reg[SEL_INT_ENABLE]),
      .s_clear_log            (write_enable && select_reg[SEL_ERRLOG0]),
      .m_corr_events          (corr_events),
      .m_uncorr_events        (uncorr_events),
      .m_errlog0_value        (errlog0_value),
      .m_errlog1_value        (errlog1_value),
      .m_int_status           (int_status),
      .m_int_enable           (int_enable),
      .irq                    (irq)
  );

  // Event counters
  wire [31:0] drop_count_value;
  wire [31:0] malformed_count_value;
  wire [31:0] lenerr_count_value;
  wire [31:0] ecc_corr_count_value;
  wire [31:0] ecc_uncorr_count_value;

  lpps_csr_counters #(
      .NUM_PORTS  (NP),
      .NUM_CLASSES(NC),
      .EVENT_W    (EVENT_W),
      .LINK_W     (LINK_W)
  ) u_counters (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_drop_valid            (s_drop_valid),
      .s_drop_class            (s_drop_class),
      .s_malformed_valid       (s_malformed_valid),
      .s_lenerr_valid          (s_lenerr_valid),
      .s_corr_events           (corr_events),
      .s_uncorr_events         (uncorr_events),
      .s_link_corr_events      (link_corr_events),
      .s_link_uncorr_events    (link_uncorr_events),
      .s_drop_select           (entry_select_reg[NP*NC-1:0]),
      .s_event_select          (event_select_reg),
      .s_clear_drop            (write_enable && select_reg[SEL_DROP_COUNT]),
      .s_clear_malformed       (write_enable && select_reg[SEL_MALFORMED_COUNT]),
      .s_clear_lenerr          (write_enable && select_reg[SEL_LENERR_COUNT]),
      .s_clear_ecc_corr        (write_enable && select_reg[SEL_ECC_CORR_COUNT]),
      .s_clear_ecc_uncorr      (write_enable && select_reg[SEL_ECC_UNCORR_COUNT]),
      .m_drop_count_value      (drop_count_value),
      .m_malformed_count_value (malformed_count_value),
      .m_lenerr_count_value    (lenerr_count_value),
      .m_ecc_corr_count_value  (ecc_corr_count_value),
      .m_ecc_uncorr_count_value(ecc_uncorr_count_value)
  );

  // Flow statistics
  wire [31:0] flow_sel_value;
  wire [31:0] flow_status_value;
  wire [31:0] flow_pkts_value;
  wire [31:0] flow_bytes_lo_value;
  wire [31:0] flow_bytes_hi_value;

  lpps_csr_flow #(
      .NUM_PORTS(NP)
  ) u_flow (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_data               (write_data[2*PORT_W+1:0]),
      .s_mask               (write_mask[2*PORT_W+1:0]),
      .s_write_select       (write_enable && select_reg[SEL_FLOW_SEL]),
      .m_stat_input         (m_stat_input),
      .m_stat_class         (m_stat_class),
      .s_stat_pkts          (s_stat_pkts),
      .s_stat_bytes         (s_stat_bytes),
      .m_flow_sel_value     (flow_sel_value),
      .m_flow_status_value  (flow_status_value),
      .m_flow_pkts_value    (flow_pkts_value),
      .m_flow_bytes_lo_value(flow_bytes_lo_value),
      .m_flow_bytes_hi_value(flow_bytes_hi_value)
  );

  // Read mux. The selects are one-hot, so an AND-OR keeps it flat.
  wire [31:0] read_data;

  assign read_data = ({32{select_reg[SEL_ID]}} & ID_VALUE) |
      ({32{select_reg[SEL_BUILD]}} & BUILD_VALUE) |
      ({32{select_reg[SEL_LIMITS]}} & LIMITS_VALUE) |
      ({32{select_reg[SEL_PLANE_EN]}} & {{(32 - NK) {1'b0}}, plane_enable}) |
      ({32{select_reg[SEL_PLANE_STATUS]}} & {{(32 - 2 * NK) {1'b0}}, cfg_plane_enable, drained}) |
      ({32{select_reg[SEL_CLASS_CFG]}} & class_cfg_value) |
      ({32{select_reg[SEL_ISCH_WEIGHT]}} & isch_weight_value) |
      ({32{select_reg[SEL_RESEQ_WEIGHT]}} & reseq_weight_value) |
      ({32{select_reg[SEL_POOL_MIN]}} & pool_min_value) |
      ({32{select_reg[SEL_POOL_CAP]}} & pool_cap_value) |
      ({32{select_reg[SEL_INT_STATUS]}} & {{(32 - INT_W) {1'b0}}, int_status}) |
      ({32{select_reg[SEL_INT_ENABLE]}} & {{(32 - INT_W) {1'b0}}, int_enable}) |
      ({32{select_reg[SEL_ECC_CORR_COUNT]}} & ecc_corr_count_value) |
      ({32{select_reg[SEL_ECC_UNCORR_COUNT]}} & ecc_uncorr_count_value) |
      ({32{select_reg[SEL_ERRLOG0]}} & errlog0_value) |
      ({32{select_reg[SEL_ERRLOG1]}} & errlog1_value) |
      ({32{select_reg[SEL_DROP_COUNT]}} & drop_count_value) |
      ({32{select_reg[SEL_MALFORMED_COUNT]}} & malformed_count_value) |
      ({32{select_reg[SEL_LENERR_COUNT]}} & lenerr_count_value) |
      ({32{select_reg[SEL_FLOW_SEL]}} & flow_sel_value) |
      ({32{select_reg[SEL_FLOW_STATUS]}} & flow_status_value) |
      ({32{select_reg[SEL_FLOW_PKTS]}} & flow_pkts_value) |
      ({32{select_reg[SEL_FLOW_BYTES_LO]}} & flow_bytes_lo_value) |
      ({32{select_reg[SEL_FLOW_BYTES_HI]}} & flow_bytes_hi_value) |
      ({32{select_reg[SEL_MCAST_GROUP]}} & mcast_group_value) |
      ({32{select_reg[SEL_LANE_UP] || select_reg[SEL_LANE_DOWN] || select_reg[SEL_LINK_COUNT]}} &
       link_value);

  // Response
  assign s_apb_prdata = (complete && read_reg) ? read_data : 32'd0;
  assign s_apb_pready = ready;
  assign s_apb_pslverr = complete && error_reg;

endmodule
