// Port side of the switch core
//
// The sixteen input and output slices, the grant regrouping and the register
// block, shared by the single-die top and the port die. The planes sit
// outside, so the plane inputs and outputs, the crosspoint credits or take
// counts and the lane state come in through the plane side. With DIE_BUILD
// set the input schedulers count crosspoint room from the take counts.
`include "lpps_defs.vh"

module lpps_port_side #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter IBUF_CELLS  = `LPPS_IBUF_CELLS,
    parameter EBUF_CELLS  = `LPPS_EBUF_CELLS,
    parameter LMAX        = `LPPS_LMAX,
    parameter DIE_BUILD   = 0
) (
    input wire clk,
    input wire rst_n,

    // Ingress ports
    input  wire [                 NUM_PORTS-1:0] s_axis_tvalid,
    output wire [                 NUM_PORTS-1:0] s_axis_tready,
    input  wire [    NUM_PORTS*`LPPS_CELL_W-1:0] s_axis_tdata,
    input  wire [    NUM_PORTS*`LPPS_KEEP_W-1:0] s_axis_tkeep,
    input  wire [                 NUM_PORTS-1:0] s_axis_tlast,
    input  wire [NUM_PORTS*`LPPS_TUSER_IN_W-1:0] s_axis_tuser,
    output wire [     NUM_PORTS*NUM_CLASSES-1:0] s_pause,

    // Egress ports
    output wire [                  NUM_PORTS-1:0] m_axis_tvalid,
    input  wire [                  NUM_PORTS-1:0] m_axis_tready,
    output wire [     NUM_PORTS*`LPPS_CELL_W-1:0] m_axis_tdata,
    output wire [     NUM_PORTS*`LPPS_KEEP_W-1:0] m_axis_tkeep,
    output wire [                  NUM_PORTS-1:0] m_axis_tlast,
    output wire [NUM_PORTS*`LPPS_TUSER_OUT_W-1:0] m_axis_tuser,
    input  wire [      NUM_PORTS*NUM_CLASSES-1:0] m_xoff,

    // Register access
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

    output wire irq,

    // Plane side, index plane*NUM_PORTS + port
    output wire [             NUM_PLANES*NUM_PORTS-1:0] m_pin_valid,
    output wire [             NUM_PLANES*NUM_PORTS-1:0] m_pin_sop,
    output wire [NUM_PLANES*NUM_PORTS*`LPPS_BEAT_W-1:0] m_pin_data,
    output wire [ NUM_PLANES*NUM_PORTS*`LPPS_HDR_W-1:0] m_pin_hdr,
    input  wire [             NUM_PLANES*NUM_PORTS-1:0] s_pout_valid,
    input  wire [             NUM_PLANES*NUM_PORTS-1:0] s_pout_sop,
    input  wire [NUM_PLANES*NUM_PORTS*`LPPS_BEAT_W-1:0] s_pout_data,
    input  wire [ NUM_PLANES*NUM_PORTS*`LPPS_HDR_W-1:0] s_pout_hdr,

    // Crosspoint state, index (plane*NUM_PORTS + input)*NUM_PORTS + output
    input  wire [NUM_PLANES*NUM_PORTS*NUM_PORTS-1:0]    s_xp_credit,
    input  wire [NUM_PLANES*NUM_PORTS*NUM_PORTS*`LPPS_XP_COUNT_W-1:0] s_xp_take,

    // Lanes and planes
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_lane_up,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_lane_room,
    input wire [          NUM_PLANES-1:0] s_plane_avail,
    input wire [          NUM_PLANES-1:0] s_plane_down,
    input wire [          NUM_PLANES-1:0] s_plane_empty,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_down,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_crc_err,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_nak,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_replay,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_ecc_corr,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_ecc_uncorr,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_ecc_fatal,

    output wire [NUM_PLANES-1:0] m_plane_hold
);

  localparam IBUF_AW = $clog2(IBUF_CELLS);
  localparam CNT_W = `LPPS_CNT_W;
  localparam NP = NUM_PORTS;
  localparam NK = NUM_PLANES;
  localparam NC = NUM_CLASSES;
  localparam COUNT_W = `LPPS_XP_COUNT_W;
  localparam XP_CELLS = DIE_BUILD ? `LPPS_XP_CELLS_DIE : `LPPS_XP_CELLS_SINGLE;
  localparam LIVE_TAKE = DIE_BUILD ? 1 : 0;
`ifdef LPPS_NO_DRAIN
  localparam HOLD_INGRESS = DIE_BUILD;
`else
  localparam HOLD_INGRESS = 0;
`endif

  // Configuration
  wire [                   NK-1:0] cfg_plane_enable;
  wire [             NC*CNT_W-1:0] cfg_pool_min;
  wire [             NC*CNT_W-1:0] cfg_pool_cap;
  wire [    NC*`LPPS_WEIGHT_W-1:0] cfg_isch_weight;
  wire [    NC*`LPPS_WEIGHT_W-1:0] cfg_reseq_weight;
  wire [                   NC-1:0] cfg_lossless;
  wire [     NC*`LPPS_ALPHA_W-1:0] cfg_alpha;
  wire [             NC*CNT_W-1:0] cfg_headroom;
  wire [  `LPPS_NUM_GROUPS*NP-1:0] cfg_mcast_group;

  // Multicast destinations
  wire [                   NP-1:0] cell_mcast;
  wire [                NP*NP-1:0] cell_dests;
  wire [                   NP-1:0] disp_req_mcast;
  wire [                NP*NP-1:0] disp_req_dests;

  // Drain status, index port*NK + plane
  wire [                NP*NK-1:0] disp_busy;
  wire [                NP*NK-1:0] ibuf_busy;
  wire [                NP*NK-1:0] reasm_busy;

  // Memory error reports, by input buffer and output buffer
  wire [                 NP*2-1:0] ibuf_ecc_corr;
  wire [                 NP*2-1:0] ibuf_ecc_uncorr;
  wire [                   NP-1:0] ibuf_ecc_log_valid;
  wire [  NP*`LPPS_ERR_KIND_W-1:0] ibuf_ecc_log_kind;
  wire [  NP*`LPPS_ERR_ADDR_W-1:0] ibuf_ecc_log_addr;
  wire [   NP*`LPPS_ERR_SYN_W-1:0] ibuf_ecc_log_syndrome;
  wire [ NP*`LPPS_ERR_TABLE_W-1:0] ibuf_ecc_log_table;
  wire [                 NP*2-1:0] ebuf_ecc_corr;
  wire [                 NP*2-1:0] ebuf_ecc_uncorr;
  wire [                   NP-1:0] ebuf_ecc_log_valid;
  wire [  NP*`LPPS_ERR_KIND_W-1:0] ebuf_ecc_log_kind;
  wire [  NP*`LPPS_ERR_ADDR_W-1:0] ebuf_ecc_log_addr;
  wire [   NP*`LPPS_ERR_SYN_W-1:0] ebuf_ecc_log_syndrome;
  wire [ NP*`LPPS_ERR_TABLE_W-1:0] ebuf_ecc_log_table;
  wire [                   NP-1:0] eseq_ecc_corr;
  wire [                   NP-1:0] eseq_ecc_uncorr;
  wire [                   NP-1:0] eseq_ecc_log_valid;
  wire [  NP*`LPPS_ERR_ADDR_W-1:0] eseq_ecc_log_addr;
  wire [   NP*`LPPS_ERR_SYN_W-1:0] eseq_ecc_log_syndrome;

  // Flow statistics
  wire [         `LPPS_PORT_W-1:0] stat_input;
  wire [        `LPPS_CLASS_W-1:0] stat_class;
  wire [ NP*`LPPS_STAT_PKTS_W-1:0] stat_pkts;
  wire [NP*`LPPS_STAT_BYTES_W-1:0] stat_bytes;

  // Ingress events
  wire [                   NP-1:0] ing_drop_valid;
  wire [     NP*`LPPS_CLASS_W-1:0] ing_drop_class;
  wire [                   NP-1:0] ing_malformed_valid;
  wire [                   NP-1:0] ing_lenerr_valid;

  // Ingress to input buffer
  wire [                   NP-1:0] cell_valid;
  wire [                   NP-1:0] cell_ready;
  wire [      NP*`LPPS_CELL_W-1:0] cell_data;
  wire [                   NP-1:0] cell_first;
  wire [                   NP-1:0] cell_last;
  wire [      NP*`LPPS_PORT_W-1:0] cell_dest;
  wire [     NP*`LPPS_CLASS_W-1:0] cell_class;
  wire [       NP*`LPPS_LEN_W-1:0] cell_len;
  wire [      NP*`LPPS_BCNT_W-1:0] cell_bcnt;
  wire [                   NP-1:0] cell_err;

  wire [                   NP-1:0] buf_ready;
  wire [                   NP-1:0] leave_valid;
  wire [      NP*`LPPS_PORT_W-1:0] leave_dest;
  wire [     NP*`LPPS_CLASS_W-1:0] leave_class;
  wire [                   NP-1:0] free_valid;

  // Dispatch
  wire [                   NP-1:0] disp_req_valid;
  wire [                   NP-1:0] disp_req_ready;
  wire [      NP*`LPPS_PORT_W-1:0] disp_req_dest;
  wire [     NP*`LPPS_CLASS_W-1:0] disp_req_class;
  wire [       NP*`LPPS_LEN_W-1:0] disp_req_len;
  wire [           NP*IBUF_AW-1:0] disp_req_tag;
  wire [                   NP-1:0] disp_res_valid;
  wire [      NP*`LPPS_PORT_W-1:0] disp_res_dest;
  wire [     NP*`LPPS_CLASS_W-1:0] disp_res_class;
  wire [     NP*`LPPS_PLANE_W-1:0] disp_res_plane;
  wire [       NP*`LPPS_SEQ_W-1:0] disp_res_seq;
  wire [           NP*IBUF_AW-1:0] disp_res_tag;

  // Egress credit requests, by input
  wire [                   NP-1:0] req_valid;
  wire [      NP*`LPPS_PORT_W-1:0] req_dest;
  wire [     NP*`LPPS_CLASS_W-1:0] req_class;
  wire [       NP*`LPPS_LEN_W-1:0] req_len;
  wire [     NP*`LPPS_PLANE_W-1:0] req_plane;

  // Egress credit grants, by output then class
  wire [                NP*NC-1:0] grant_valid;
  wire [   NP*NC*`LPPS_PORT_W-1:0] grant_input;

  // Grants regrouped by input, index output*NC + class
  wire [             NP*NP*NC-1:0] grant_to_input;

  // VOQ status and scheduler decisions, by input then plane
  wire [          NP*NK*NP*NC-1:0] voq_ready;
  wire [    NP*NK*NP*NC*CNT_W-1:0] voq_cells;
  wire [                NP*NK-1:0] sched_valid;
  wire [   NP*NK*`LPPS_PORT_W-1:0] sched_dest;
  wire [  NP*NK*`LPPS_CLASS_W-1:0] sched_class;
  wire [          NP*NK*NP*NC-1:0] voq_bank;
  wire [                NP*NK-1:0] sched_bank;

  // Input buffer plane ports, index input*NK + plane
  wire [                NP*NK-1:0] ibuf_plane_valid;
  wire [                NP*NK-1:0] ibuf_plane_sop;
  wire [   NP*NK*`LPPS_BEAT_W-1:0] ibuf_plane_data;
  wire [    NP*NK*`LPPS_HDR_W-1:0] ibuf_plane_hdr;

  // Plane inputs, index plane*NP + input
  wire [                NK*NP-1:0] pin_valid;
  wire [                NK*NP-1:0] pin_sop;
  wire [   NK*NP*`LPPS_BEAT_W-1:0] pin_data;
  wire [    NK*NP*`LPPS_HDR_W-1:0] pin_hdr;

  // Egress buffer to resequencer, by output
  wire [                   NP-1:0] done_valid;
  wire [     NP*`LPPS_PLANE_W-1:0] done_plane;
  wire [      NP*`LPPS_PORT_W-1:0] done_src;
  wire [     NP*`LPPS_CLASS_W-1:0] done_class;
  wire [       NP*`LPPS_SEQ_W-1:0] done_seq;
  wire [NP*$clog2(EBUF_CELLS)-1:0] done_head;
  wire [       NP*`LPPS_LEN_W-1:0] done_len;
  wire [      NP*`LPPS_BCNT_W-1:0] done_bcnt;
  wire [                   NP-1:0] done_err;

  wire [                   NP-1:0] rd_valid;
  wire [                 2*NP-1:0] rd_ready;
  wire [                   NP-1:0] rd_first;
  wire [NP*$clog2(EBUF_CELLS)-1:0] rd_addr;
  wire [                   NP-1:0] rd_next_bank;
  wire [                   NP-1:0] rd_data_valid;
  wire [      NP*`LPPS_CELL_W-1:0] rd_data;
  wire [                   NP-1:0] rd_data_err;
  wire [                   NP-1:0] rd_link_err;
  wire [                   NP-1:0] ebuf_stop;

  // Egress credit return, by output
  wire [                   NP-1:0] ret_valid;
  wire [     NP*`LPPS_CLASS_W-1:0] ret_class;
  wire [     NP*`LPPS_PLANE_W-1:0] ret_plane;

  // Ingress handshake, held while a plane of a build without drain is
  // not available
  wire [                   NP-1:0] ing_tvalid;
  wire [                   NP-1:0] ing_tready;
  wire                             ingress_open;

  // Unit outputs that the core ports mask with the pin
  wire [                NP*NC-1:0] ing_pause;
  wire [                   NP-1:0] eg_tvalid;
  wire                             csr_irq;

  genvar i;
  genvar j;
  genvar k;
  genvar c;

  // A build without drain cannot move traffic off a plane, so the die build
  // takes no packet until every lane of every plane is up
  assign ingress_open  = (HOLD_INGRESS == 0) || (&s_plane_avail);

  assign m_pin_valid   = pin_valid;
  assign m_pin_sop     = pin_sop;
  assign m_pin_data    = pin_data;
  assign m_pin_hdr     = pin_hdr;

  assign ing_tvalid    = s_axis_tvalid & {NP{ingress_open}};

  // Every unit leaves reset a cycle after the pin and also enters it a cycle
  // late. The ports that must be low in every cycle with rst_n low are
  // therefore masked with the pin itself. The first cycle after reset needs
  // no mask, because the units still hold their reset there.
  assign s_axis_tready = ing_tready & {NP{ingress_open & rst_n}};
  assign s_pause       = ing_pause & {(NP * NC) {rst_n}};
  assign m_axis_tvalid = eg_tvalid & {NP{rst_n}};
  assign irq           = csr_irq && rst_n;

  // Grant crossbar
  generate
    for (i = 0; i < NP; i = i + 1) begin : g_grant_in
      for (j = 0; j < NP; j = j + 1) begin : g_grant_out
        for (c = 0; c < NC; c = c + 1) begin : g_grant_class
          assign grant_to_input[i*NP*NC+j*NC+c] =
              grant_valid[j*NC+c] &&
              (grant_input[(j*NC+c)*`LPPS_PORT_W+:`LPPS_PORT_W] == i);
        end
      end
    end
  endgenerate

  // Ingress side, one slice per input
  // Every slice keeps its own copy of the slot phase so that one register
  // does not fan out across the whole core. All copies leave reset together.
  generate
    for (i = 0; i < NP; i = i + 1) begin : g_in
      wire [`LPPS_PHASE_W-1:0] slot_phase;
      wire                     phase_rst_n;
      wire                     ing_rst_n;
      wire                     ibuf_rst_n;
      wire                     disp_rst_n;

      lpps_reset_reg u_phase_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .unit_rst_n(phase_rst_n)
      );

      lpps_slot_phase u_slot_phase (
          .clk       (clk),
          .rst_n     (phase_rst_n),
          .slot_phase(slot_phase)
      );

      lpps_reset_reg u_ing_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .unit_rst_n(ing_rst_n)
      );

      lpps_ing #(
          .NUM_PORTS  (NP),
          .NUM_CLASSES(NC),
          .IBUF_CELLS (IBUF_CELLS),
          .LMAX       (LMAX),
          .PORT_INDEX (i)
      ) u_ing (
          .clk              (clk),
          .rst_n            (ing_rst_n),
          .s_axis_tvalid    (ing_tvalid[i]),
          .s_axis_tready    (ing_tready[i]),
          .s_axis_tdata     (s_axis_tdata[i*`LPPS_CELL_W+:`LPPS_CELL_W]),
          .s_axis_tkeep     (s_axis_tkeep[i*`LPPS_KEEP_W+:`LPPS_KEEP_W]),
          .s_axis_tlast     (s_axis_tlast[i]),
          .s_axis_tuser     (s_axis_tuser[i*`LPPS_TUSER_IN_W+:`LPPS_TUSER_IN_W]),
          .s_pause          (ing_pause[i*NC+:NC]),
          .m_cell_valid     (cell_valid[i]),
          .m_cell_ready     (cell_ready[i]),
          .m_cell_data      (cell_data[i*`LPPS_CELL_W+:`LPPS_CELL_W]),
          .m_cell_first     (cell_first[i]),
          .m_cell_last      (cell_last[i]),
          .m_cell_dest      (cell_dest[i*`LPPS_PORT_W+:`LPPS_PORT_W]),
          .m_cell_class     (cell_class[i*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
          .m_cell_len       (cell_len[i*`LPPS_LEN_W+:`LPPS_LEN_W]),
          .m_cell_bcnt      (cell_bcnt[i*`LPPS_BCNT_W+:`LPPS_BCNT_W]),
          .m_cell_err       (cell_err[i]),
          .m_cell_mcast     (cell_mcast[i]),
          .m_cell_dests     (cell_dests[i*NP+:NP]),
          .s_buf_ready      (buf_ready[i]),
          .s_leave_valid    (leave_valid[i]),
          .s_leave_dest     (leave_dest[i*`LPPS_PORT_W+:`LPPS_PORT_W]),
          .s_leave_class    (leave_class[i*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
          .s_free_valid     (free_valid[i]),
          .cfg_lossless     (cfg_lossless),
          .cfg_alpha        (cfg_alpha),
          .cfg_headroom     (cfg_headroom),
          .cfg_mcast_group  (cfg_mcast_group),
          .m_drop_valid     (ing_drop_valid[i]),
          .m_drop_class     (ing_drop_class[i*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
          .m_malformed_valid(ing_malformed_valid[i]),
          .m_lenerr_valid   (ing_lenerr_valid[i])
      );

      lpps_reset_reg u_ibuf_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .unit_rst_n(ibuf_rst_n)
      );

      lpps_ibuf #(
          .NUM_PORTS  (NP),
          .NUM_PLANES (NK),
          .NUM_CLASSES(NC),
          .IBUF_CELLS (IBUF_CELLS),
          .LMAX       (LMAX),
          .PORT_INDEX (i)
      ) u_ibuf (
          .clk               (clk),
          .rst_n             (ibuf_rst_n),
          .s_cell_valid      (cell_valid[i]),
          .s_cell_ready      (cell_ready[i]),
          .s_cell_data       (cell_data[i*`LPPS_CELL_W+:`LPPS_CELL_W]),
          .s_cell_first      (cell_first[i]),
          .s_cell_last       (cell_last[i]),
          .s_cell_dest       (cell_dest[i*`LPPS_PORT_W+:`LPPS_PORT_W]),
          .s_cell_class      (cell_class[i*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
          .s_cell_len        (cell_len[i*`LPPS_LEN_W+:`LPPS_LEN_W]),
          .s_cell_bcnt       (cell_bcnt[i*`LPPS_BCNT_W+:`LPPS_BCNT_W]),
          .s_cell_err        (cell_err[i]),
          .s_cell_mcast      (cell_mcast[i]),
          .s_cell_dests      (cell_dests[i*NP+:NP]),
          .m_buf_ready       (buf_ready[i]),
          .m_leave_valid     (leave_valid[i]),
          .m_leave_dest      (leave_dest[i*`LPPS_PORT_W+:`LPPS_PORT_W]),
          .m_leave_class     (leave_class[i*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
          .m_free_valid      (free_valid[i]),
          .m_disp_valid      (disp_req_valid[i]),
          .m_disp_ready      (disp_req_ready[i]),
          .m_disp_dest       (disp_req_dest[i*`LPPS_PORT_W+:`LPPS_PORT_W]),
          .m_disp_class      (disp_req_class[i*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
          .m_disp_len        (disp_req_len[i*`LPPS_LEN_W+:`LPPS_LEN_W]),
          .m_disp_tag        (disp_req_tag[i*IBUF_AW+:IBUF_AW]),
          .m_disp_mcast      (disp_req_mcast[i]),
          .m_disp_dests      (disp_req_dests[i*NP+:NP]),
          .s_disp_valid      (disp_res_valid[i]),
          .s_disp_dest       (disp_res_dest[i*`LPPS_PORT_W+:`LPPS_PORT_W]),
          .s_disp_class      (disp_res_class[i*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
          .s_disp_plane      (disp_res_plane[i*`LPPS_PLANE_W+:`LPPS_PLANE_W]),
          .s_disp_seq        (disp_res_seq[i*`LPPS_SEQ_W+:`LPPS_SEQ_W]),
          .s_disp_tag        (disp_res_tag[i*IBUF_AW+:IBUF_AW]),
          .m_req_valid       (req_valid[i]),
          .m_req_dest        (req_dest[i*`LPPS_PORT_W+:`LPPS_PORT_W]),
          .m_req_class       (req_class[i*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
          .m_req_len         (req_len[i*`LPPS_LEN_W+:`LPPS_LEN_W]),
          .m_req_plane       (req_plane[i*`LPPS_PLANE_W+:`LPPS_PLANE_W]),
          .s_grant           (grant_to_input[i*NP*NC+:NP*NC]),
          .m_voq_ready       (voq_ready[i*NK*NP*NC+:NK*NP*NC]),
          .m_voq_cells       (voq_cells[i*NK*NP*NC*CNT_W+:NK*NP*NC*CNT_W]),
          .m_voq_bank        (voq_bank[i*NK*NP*NC+:NK*NP*NC]),
          .s_sched_valid     (sched_valid[i*NK+:NK]),
          .s_sched_dest      (sched_dest[i*NK*`LPPS_PORT_W+:NK*`LPPS_PORT_W]),
          .s_sched_class     (sched_class[i*NK*`LPPS_CLASS_W+:NK*`LPPS_CLASS_W]),
          .s_sched_bank      (sched_bank[i*NK+:NK]),
          .m_plane_valid     (ibuf_plane_valid[i*NK+:NK]),
          .m_plane_sop       (ibuf_plane_sop[i*NK+:NK]),
          .m_plane_data      (ibuf_plane_data[i*NK*`LPPS_BEAT_W+:NK*`LPPS_BEAT_W]),
          .m_plane_hdr       (ibuf_plane_hdr[i*NK*`LPPS_HDR_W+:NK*`LPPS_HDR_W]),
          .m_plane_busy      (ibuf_busy[i*NK+:NK]),
          .m_ecc_corr        (ibuf_ecc_corr[i*2+:2]),
          .m_ecc_uncorr      (ibuf_ecc_uncorr[i*2+:2]),
          .m_ecc_log_valid   (ibuf_ecc_log_valid[i]),
          .m_ecc_log_kind    (ibuf_ecc_log_kind[i*`LPPS_ERR_KIND_W+:`LPPS_ERR_KIND_W]),
          .m_ecc_log_addr    (ibuf_ecc_log_addr[i*`LPPS_ERR_ADDR_W+:`LPPS_ERR_ADDR_W]),
          .m_ecc_log_syndrome(ibuf_ecc_log_syndrome[i*`LPPS_ERR_SYN_W+:`LPPS_ERR_SYN_W]),
          .m_ecc_log_table   (ibuf_ecc_log_table[i*`LPPS_ERR_TABLE_W+:`LPPS_ERR_TABLE_W])
      );

      lpps_reset_reg u_disp_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .unit_rst_n(disp_rst_n)
      );

      lpps_disp #(
          .NUM_PORTS  (NP),
          .NUM_PLANES (NK),
          .NUM_CLASSES(NC),
          .LMAX       (LMAX),
          .TAG_W      (IBUF_AW)
      ) u_disp (
          .clk             (clk),
          .rst_n           (disp_rst_n),
          .cfg_plane_enable(cfg_plane_enable),
          .s_req_valid     (disp_req_valid[i]),
          .s_req_ready     (disp_req_ready[i]),
          .s_req_dest      (disp_req_dest[i*`LPPS_PORT_W+:`LPPS_PORT_W]),
          .s_req_class     (disp_req_class[i*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
          .s_req_len       (disp_req_len[i*`LPPS_LEN_W+:`LPPS_LEN_W]),
          .s_req_tag       (disp_req_tag[i*IBUF_AW+:IBUF_AW]),
          .s_req_mcast     (disp_req_mcast[i]),
          .s_req_dests     (disp_req_dests[i*NP+:NP]),
          .m_res_valid     (disp_res_valid[i]),
          .m_res_dest      (disp_res_dest[i*`LPPS_PORT_W+:`LPPS_PORT_W]),
          .m_res_class     (disp_res_class[i*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
          .m_res_plane     (disp_res_plane[i*`LPPS_PLANE_W+:`LPPS_PLANE_W]),
          .m_res_seq       (disp_res_seq[i*`LPPS_SEQ_W+:`LPPS_SEQ_W]),
          .m_res_tag       (disp_res_tag[i*IBUF_AW+:IBUF_AW]),
          .m_plane_busy    (disp_busy[i*NK+:NK])
      );

      for (k = 0; k < NK; k = k + 1) begin : g_sched
        wire isch_rst_n;

        lpps_reset_reg u_isch_reset (
            .clk       (clk),
            .rst_n     (rst_n),
            .unit_rst_n(isch_rst_n)
        );

        lpps_isch #(
            .NUM_PORTS  (NP),
            .NUM_CLASSES(NC),
            .PLANE_INDEX(k),
            .XP_CELLS   (XP_CELLS),
            .LIVE_TAKE  (LIVE_TAKE)
        ) u_isch (
            .clk          (clk),
            .rst_n        (isch_rst_n),
            .slot_phase   (slot_phase),
            .cfg_weight   (cfg_isch_weight),
            .s_voq_ready  (voq_ready[(i*NK+k)*NP*NC+:NP*NC]),
            .s_voq_cells  (voq_cells[(i*NK+k)*NP*NC*CNT_W+:NP*NC*CNT_W]),
            .s_voq_bank   (voq_bank[(i*NK+k)*NP*NC+:NP*NC]),
            .s_credit     (s_xp_credit[(k*NP+i)*NP+:NP]),
            .s_lane_up    (s_lane_up[k*NP+i]),
            .s_lane_room  (s_lane_room[k*NP+i]),
            .s_take       (s_xp_take[(k*NP+i)*NP*COUNT_W+:NP*COUNT_W]),
            .m_sched_valid(sched_valid[i*NK+k]),
            .m_sched_dest (sched_dest[(i*NK+k)*`LPPS_PORT_W+:`LPPS_PORT_W]),
            .m_sched_class(sched_class[(i*NK+k)*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
            .m_sched_bank (sched_bank[i*NK+k])
        );

        // Plane input bus, regrouped by plane
        assign pin_valid[k*NP+i] = ibuf_plane_valid[i*NK+k];
        assign pin_sop[k*NP+i] = ibuf_plane_sop[i*NK+k];
        assign pin_data[(k*NP+i)*`LPPS_BEAT_W+:`LPPS_BEAT_W] =
            ibuf_plane_data[(i*NK+k)*`LPPS_BEAT_W+:`LPPS_BEAT_W];
        assign pin_hdr[(k*NP+i)*`LPPS_HDR_W+:`LPPS_HDR_W] =
            ibuf_plane_hdr[(i*NK+k)*`LPPS_HDR_W+:`LPPS_HDR_W];
      end
    end
  endgenerate

  // Egress side, one slice per output
  generate
    for (j = 0; j < NP; j = j + 1) begin : g_out
      wire [`LPPS_PHASE_W-1:0] slot_phase;
      wire                     phase_rst_n;
      wire                     ecred_rst_n;
      wire                     reasm_rst_n;
      wire                     reseq_rst_n;

      lpps_reset_reg u_phase_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .unit_rst_n(phase_rst_n)
      );

      lpps_slot_phase u_slot_phase (
          .clk       (clk),
          .rst_n     (phase_rst_n),
          .slot_phase(slot_phase)
      );

      wire [             NK-1:0] eg_valid;
      wire [             NK-1:0] eg_sop;
      wire [NK*`LPPS_BEAT_W-1:0] eg_data;
      wire [ NK*`LPPS_HDR_W-1:0] eg_hdr;
      wire [             NP-1:0] eg_req_valid;

      for (k = 0; k < NK; k = k + 1) begin : g_eg_plane
        assign eg_valid[k] = s_pout_valid[k*NP+j];
        assign eg_sop[k] = s_pout_sop[k*NP+j];
        assign eg_data[k*`LPPS_BEAT_W+:`LPPS_BEAT_W] =
            s_pout_data[(k*NP+j)*`LPPS_BEAT_W+:`LPPS_BEAT_W];
        assign eg_hdr[k*`LPPS_HDR_W+:`LPPS_HDR_W] = s_pout_hdr[(k*NP+j)*`LPPS_HDR_W+:`LPPS_HDR_W];
      end

      for (i = 0; i < NP; i = i + 1) begin : g_eg_req
        assign eg_req_valid[i] = req_valid[i] && (req_dest[i*`LPPS_PORT_W+:`LPPS_PORT_W] == j);
      end

      lpps_reset_reg u_ecred_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .unit_rst_n(ecred_rst_n)
      );

      lpps_ecred #(
          .NUM_PORTS  (NP),
          .NUM_PLANES (NK),
          .NUM_CLASSES(NC),
          .EBUF_CELLS (EBUF_CELLS),
          .LMAX       (LMAX)
      ) u_ecred (
          .clk          (clk),
          .rst_n        (ecred_rst_n),
          .cfg_pool_min (cfg_pool_min),
          .cfg_pool_cap (cfg_pool_cap),
          .cfg_weight   (cfg_reseq_weight),
          .s_req_valid  (eg_req_valid),
          .s_req_class  (req_class),
          .s_req_len    (req_len),
          .s_req_plane  (req_plane),
          .m_grant_valid(grant_valid[j*NC+:NC]),
          .m_grant_input(grant_input[j*NC*`LPPS_PORT_W+:NC*`LPPS_PORT_W]),
          .s_ret_valid  (ret_valid[j]),
          .s_ret_class  (ret_class[j*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
          .s_ret_plane  (ret_plane[j*`LPPS_PLANE_W+:`LPPS_PLANE_W])
      );

      lpps_reset_reg u_reasm_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .unit_rst_n(reasm_rst_n)
      );

      lpps_reasm #(
          .NUM_PORTS  (NP),
          .NUM_PLANES (NK),
          .NUM_CLASSES(NC),
          .EBUF_CELLS (EBUF_CELLS),
          .PORT_INDEX (j)
      ) u_reasm (
          .clk               (clk),
          .rst_n             (reasm_rst_n),
          .slot_phase        (slot_phase),
          .s_valid           (eg_valid),
          .s_sop             (eg_sop),
          .s_data            (eg_data),
          .s_hdr             (eg_hdr),
          .m_done_valid      (done_valid[j]),
          .m_done_plane      (done_plane[j*`LPPS_PLANE_W+:`LPPS_PLANE_W]),
          .m_done_src        (done_src[j*`LPPS_PORT_W+:`LPPS_PORT_W]),
          .m_done_class      (done_class[j*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
          .m_done_seq        (done_seq[j*`LPPS_SEQ_W+:`LPPS_SEQ_W]),
          .m_done_head       (done_head[j*$clog2(EBUF_CELLS)+:$clog2(EBUF_CELLS)]),
          .m_done_len        (done_len[j*`LPPS_LEN_W+:`LPPS_LEN_W]),
          .m_done_bcnt       (done_bcnt[j*`LPPS_BCNT_W+:`LPPS_BCNT_W]),
          .m_done_err        (done_err[j]),
          .s_rd_valid        (rd_valid[j]),
          .s_rd_ready        (rd_ready[2*j+:2]),
          .s_rd_first        (rd_first[j]),
          .s_rd_addr         (rd_addr[j*$clog2(EBUF_CELLS)+:$clog2(EBUF_CELLS)]),
          .m_rd_next_bank    (rd_next_bank[j]),
          .m_rd_data_valid   (rd_data_valid[j]),
          .m_rd_data         (rd_data[j*`LPPS_CELL_W+:`LPPS_CELL_W]),
          .m_rd_data_err     (rd_data_err[j]),
          .m_rd_link_err     (rd_link_err[j]),
          .m_stop            (ebuf_stop[j]),
          .m_plane_busy      (reasm_busy[j*NK+:NK]),
          .m_ecc_corr        (ebuf_ecc_corr[j*2+:2]),
          .m_ecc_uncorr      (ebuf_ecc_uncorr[j*2+:2]),
          .m_ecc_log_valid   (ebuf_ecc_log_valid[j]),
          .m_ecc_log_kind    (ebuf_ecc_log_kind[j*`LPPS_ERR_KIND_W+:`LPPS_ERR_KIND_W]),
          .m_ecc_log_addr    (ebuf_ecc_log_addr[j*`LPPS_ERR_ADDR_W+:`LPPS_ERR_ADDR_W]),
          .m_ecc_log_syndrome(ebuf_ecc_log_syndrome[j*`LPPS_ERR_SYN_W+:`LPPS_ERR_SYN_W]),
          .m_ecc_log_table   (ebuf_ecc_log_table[j*`LPPS_ERR_TABLE_W+:`LPPS_ERR_TABLE_W])
      );

      lpps_reset_reg u_reseq_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .unit_rst_n(reseq_rst_n)
      );

      lpps_reseq #(
          .NUM_PORTS  (NP),
          .NUM_PLANES (NK),
          .NUM_CLASSES(NC),
          .EBUF_CELLS (EBUF_CELLS),
          .PORT_INDEX (j)
      ) u_reseq (
          .clk               (clk),
          .rst_n             (reseq_rst_n),
          .cfg_weight        (cfg_reseq_weight),
          .s_done_valid      (done_valid[j]),
          .s_done_plane      (done_plane[j*`LPPS_PLANE_W+:`LPPS_PLANE_W]),
          .s_done_src        (done_src[j*`LPPS_PORT_W+:`LPPS_PORT_W]),
          .s_done_class      (done_class[j*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
          .s_done_seq        (done_seq[j*`LPPS_SEQ_W+:`LPPS_SEQ_W]),
          .s_done_head       (done_head[j*$clog2(EBUF_CELLS)+:$clog2(EBUF_CELLS)]),
          .s_done_len        (done_len[j*`LPPS_LEN_W+:`LPPS_LEN_W]),
          .s_done_bcnt       (done_bcnt[j*`LPPS_BCNT_W+:`LPPS_BCNT_W]),
          .s_done_err        (done_err[j]),
          .m_rd_valid        (rd_valid[j]),
          .m_rd_ready        (rd_ready[2*j+:2]),
          .m_rd_first        (rd_first[j]),
          .m_rd_addr         (rd_addr[j*$clog2(EBUF_CELLS)+:$clog2(EBUF_CELLS)]),
          .s_rd_next_bank    (rd_next_bank[j]),
          .s_rd_data_valid   (rd_data_valid[j]),
          .s_rd_data         (rd_data[j*`LPPS_CELL_W+:`LPPS_CELL_W]),
          .s_rd_data_err     (rd_data_err[j]),
          .s_rd_link_err     (rd_link_err[j]),
          .s_stop            (ebuf_stop[j]),
          .m_axis_tvalid     (eg_tvalid[j]),
          .m_axis_tready     (m_axis_tready[j]),
          .m_axis_tdata      (m_axis_tdata[j*`LPPS_CELL_W+:`LPPS_CELL_W]),
          .m_axis_tkeep      (m_axis_tkeep[j*`LPPS_KEEP_W+:`LPPS_KEEP_W]),
          .m_axis_tlast      (m_axis_tlast[j]),
          .m_axis_tuser      (m_axis_tuser[j*`LPPS_TUSER_OUT_W+:`LPPS_TUSER_OUT_W]),
          .s_xoff            (m_xoff[j*NC+:NC]),
          .m_ret_valid       (ret_valid[j]),
          .m_ret_class       (ret_class[j*`LPPS_CLASS_W+:`LPPS_CLASS_W]),
          .m_ret_plane       (ret_plane[j*`LPPS_PLANE_W+:`LPPS_PLANE_W]),
          .s_stat_input      (stat_input),
          .s_stat_class      (stat_class),
          .m_stat_pkts       (stat_pkts[j*`LPPS_STAT_PKTS_W+:`LPPS_STAT_PKTS_W]),
          .m_stat_bytes      (stat_bytes[j*`LPPS_STAT_BYTES_W+:`LPPS_STAT_BYTES_W]),
          .m_ecc_corr        (eseq_ecc_corr[j]),
          .m_ecc_uncorr      (eseq_ecc_uncorr[j]),
          .m_ecc_log_valid   (eseq_ecc_log_valid[j]),
          .m_ecc_log_addr    (eseq_ecc_log_addr[j*`LPPS_ERR_ADDR_W+:`LPPS_ERR_ADDR_W]),
          .m_ecc_log_syndrome(eseq_ecc_log_syndrome[j*`LPPS_ERR_SYN_W+:`LPPS_ERR_SYN_W])
      );
    end
  endgenerate

  // Registers
  wire csr_rst_n;

  lpps_reset_reg u_csr_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(csr_rst_n)
  );

  lpps_csr #(
      .NUM_PORTS  (NP),
      .NUM_PLANES (NK),
      .NUM_CLASSES(NC),
      .IBUF_CELLS (IBUF_CELLS),
      .EBUF_CELLS (EBUF_CELLS),
      .LMAX       (LMAX),
      .DIE_BUILD  (DIE_BUILD)
  ) u_csr (
      .clk                    (clk),
      .rst_n                  (csr_rst_n),
      .s_apb_presetn          (rst_n),
      .s_apb_psel             (s_apb_psel),
      .s_apb_penable          (s_apb_penable),
      .s_apb_pwrite           (s_apb_pwrite),
      .s_apb_paddr            (s_apb_paddr),
      .s_apb_pwdata           (s_apb_pwdata),
      .s_apb_pstrb            (s_apb_pstrb),
      .s_apb_pprot            (s_apb_pprot),
      .s_apb_prdata           (s_apb_prdata),
      .s_apb_pready           (s_apb_pready),
      .s_apb_pslverr          (s_apb_pslverr),
      .cfg_plane_enable       (cfg_plane_enable),
      .cfg_pool_min           (cfg_pool_min),
      .cfg_pool_cap           (cfg_pool_cap),
      .cfg_isch_weight        (cfg_isch_weight),
      .cfg_reseq_weight       (cfg_reseq_weight),
      .cfg_lossless           (cfg_lossless),
      .cfg_alpha              (cfg_alpha),
      .cfg_headroom           (cfg_headroom),
      .cfg_mcast_group        (cfg_mcast_group),
      .m_stat_input           (stat_input),
      .m_stat_class           (stat_class),
      .s_stat_pkts            (stat_pkts),
      .s_stat_bytes           (stat_bytes),
      .s_disp_busy            (disp_busy),
      .s_ibuf_busy            (ibuf_busy),
      .s_reasm_busy           (reasm_busy),
      .s_ibuf_ecc_corr        (ibuf_ecc_corr),
      .s_ibuf_ecc_uncorr      (ibuf_ecc_uncorr),
      .s_ibuf_ecc_log_valid   (ibuf_ecc_log_valid),
      .s_ibuf_ecc_log_kind    (ibuf_ecc_log_kind),
      .s_ibuf_ecc_log_addr    (ibuf_ecc_log_addr),
      .s_ibuf_ecc_log_syndrome(ibuf_ecc_log_syndrome),
      .s_ibuf_ecc_log_table   (ibuf_ecc_log_table),
      .s_ebuf_ecc_corr        (ebuf_ecc_corr),
      .s_ebuf_ecc_uncorr      (ebuf_ecc_uncorr),
      .s_ebuf_ecc_log_valid   (ebuf_ecc_log_valid),
      .s_ebuf_ecc_log_kind    (ebuf_ecc_log_kind),
      .s_ebuf_ecc_log_addr    (ebuf_ecc_log_addr),
      .s_ebuf_ecc_log_syndrome(ebuf_ecc_log_syndrome),
      .s_ebuf_ecc_log_table   (ebuf_ecc_log_table),
      .s_eseq_ecc_corr        (eseq_ecc_corr),
      .s_eseq_ecc_uncorr      (eseq_ecc_uncorr),
      .s_eseq_ecc_log_valid   (eseq_ecc_log_valid),
      .s_eseq_ecc_log_addr    (eseq_ecc_log_addr),
      .s_eseq_ecc_log_syndrome(eseq_ecc_log_syndrome),
      .s_plane_empty          (s_plane_empty),
      .s_drop_valid           (ing_drop_valid),
      .s_drop_class           (ing_drop_class),
      .s_malformed_valid      (ing_malformed_valid),
      .s_lenerr_valid         (ing_lenerr_valid),
      .s_plane_avail          (s_plane_avail),
      .s_plane_down           (s_plane_down),
      .s_lane_up              (s_lane_up),
      .s_link_down            (s_link_down),
      .s_link_crc_err         (s_link_crc_err),
      .s_link_nak             (s_link_nak),
      .s_link_replay          (s_link_replay),
      .s_link_ecc_corr        (s_link_ecc_corr),
      .s_link_ecc_uncorr      (s_link_ecc_uncorr),
      .s_link_ecc_fatal       (s_link_ecc_fatal),
      .irq                    (csr_irq),
      .m_plane_hold           (m_plane_hold)
  );

endmodule
