// CSR testbench
`include "lpps_defs.vh"

module lpps_csr_tb;

  import lpps_csr_tb_pkg::*;

  localparam int NP = `LPPS_NUM_PORTS;
  localparam int NK = `LPPS_NUM_PLANES;
  localparam int NC = `LPPS_NUM_CLASSES;
  localparam int NG = `LPPS_NUM_GROUPS;
  localparam int LMAX = `LPPS_LMAX;
  localparam int EBUF_CELLS = `LPPS_EBUF_CELLS;
  localparam int IBUF_CELLS = `LPPS_IBUF_CELLS;
  localparam int PKTS_W = `LPPS_STAT_PKTS_W;
  localparam int BYTES_W = `LPPS_STAT_BYTES_W;
  localparam int KIND_W = `LPPS_ERR_KIND_W;
  localparam int ERR_ADDR_W = `LPPS_ERR_ADDR_W;
  localparam int SYN_W = `LPPS_ERR_SYN_W;
  localparam int TABLE_W = `LPPS_ERR_TABLE_W;
  localparam int WATCHDOG_CYCLES = 200000;
`ifdef LPPS_NO_MCAST
  localparam bit HAS_MCAST = 0;
`else
  localparam bit HAS_MCAST = 1;
`endif
`ifdef LPPS_NO_DRAIN
  localparam bit HAS_DRAIN = 0;
`else
  localparam bit HAS_DRAIN = 1;
`endif
`ifdef LPPS_NO_FLOWSTATS
  localparam bit HAS_FLOWSTATS = 0;
`else
  localparam bit HAS_FLOWSTATS = 1;
`endif
`ifdef LPPS_CSR_TB_DIE_BUILD
  localparam bit DIE = 1;
`else
  localparam bit DIE = 0;
`endif

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         s_apb_psel;
  logic                         s_apb_penable;
  logic                         s_apb_pwrite;
  logic [                 11:0] s_apb_paddr;
  logic [                 31:0] s_apb_pwdata;
  logic [                  3:0] s_apb_pstrb;
  logic [                  2:0] s_apb_pprot;
  logic [                 31:0] s_apb_prdata;
  logic                         s_apb_pready;
  logic                         s_apb_pslverr;
  logic [               NK-1:0] cfg_plane_enable;
  logic [   NC*`LPPS_CNT_W-1:0] cfg_pool_min;
  logic [   NC*`LPPS_CNT_W-1:0] cfg_pool_cap;
  logic [NC*`LPPS_WEIGHT_W-1:0] cfg_isch_weight;
  logic [NC*`LPPS_WEIGHT_W-1:0] cfg_reseq_weight;
  logic [               NC-1:0] cfg_lossless;
  logic [ NC*`LPPS_ALPHA_W-1:0] cfg_alpha;
  logic [   NC*`LPPS_CNT_W-1:0] cfg_headroom;
  logic [            NG*NP-1:0] cfg_mcast_group;
  logic [     `LPPS_PORT_W-1:0] m_stat_input;
  logic [    `LPPS_CLASS_W-1:0] m_stat_class;
  logic [        NP*PKTS_W-1:0] s_stat_pkts;
  logic [       NP*BYTES_W-1:0] s_stat_bytes;
  logic [            NP*NK-1:0] s_disp_busy;
  logic [            NP*NK-1:0] s_ibuf_busy;
  logic [            NP*NK-1:0] s_reasm_busy;
  logic [             NP*2-1:0] s_ibuf_ecc_corr;
  logic [             NP*2-1:0] s_ibuf_ecc_uncorr;
  logic [               NP-1:0] s_ibuf_ecc_log_valid;
  logic [        NP*KIND_W-1:0] s_ibuf_ecc_log_kind;
  logic [    NP*ERR_ADDR_W-1:0] s_ibuf_ecc_log_addr;
  logic [         NP*SYN_W-1:0] s_ibuf_ecc_log_syndrome;
  logic [             NP*2-1:0] s_ebuf_ecc_corr;
  logic [             NP*2-1:0] s_ebuf_ecc_uncorr;
  logic [               NP-1:0] s_ebuf_ecc_log_valid;
  logic [        NP*KIND_W-1:0] s_ebuf_ecc_log_kind;
  logic [    NP*ERR_ADDR_W-1:0] s_ebuf_ecc_log_addr;
  logic [         NP*SYN_W-1:0] s_ebuf_ecc_log_syndrome;
  logic [       NP*TABLE_W-1:0] s_ibuf_ecc_log_table;
  logic [       NP*TABLE_W-1:0] s_ebuf_ecc_log_table;
  logic [               NP-1:0] s_eseq_ecc_corr;
  logic [               NP-1:0] s_eseq_ecc_uncorr;
  logic [               NP-1:0] s_eseq_ecc_log_valid;
  logic [    NP*ERR_ADDR_W-1:0] s_eseq_ecc_log_addr;
  logic [         NP*SYN_W-1:0] s_eseq_ecc_log_syndrome;
  logic [               NK-1:0] s_plane_empty;
  logic [               NP-1:0] s_drop_valid;
  logic [ NP*`LPPS_CLASS_W-1:0] s_drop_class;
  logic [               NP-1:0] s_malformed_valid;
  logic [               NP-1:0] s_lenerr_valid;
  logic [               NK-1:0] s_plane_avail;
  logic [               NK-1:0] s_plane_down;
  logic [            NK*NP-1:0] s_lane_up;
  logic [            NK*NP-1:0] s_link_down;
  logic [            NK*NP-1:0] s_link_crc_err;
  logic [            NK*NP-1:0] s_link_nak;
  logic [            NK*NP-1:0] s_link_replay;
  logic [            NK*NP-1:0] s_link_ecc_corr;
  logic [            NK*NP-1:0] s_link_ecc_uncorr;
  logic [            NK*NP-1:0] s_link_ecc_fatal;
  logic                         irq;

  always #5 clk = !clk;

  lpps_csr #(
      .NUM_PORTS  (NP),
      .NUM_PLANES (NK),
      .NUM_CLASSES(NC),
      .EBUF_CELLS (EBUF_CELLS),
      .LMAX       (LMAX),
      .DIE_BUILD  (DIE)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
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
      .m_stat_input           (m_stat_input),
      .m_stat_class           (m_stat_class),
      .s_stat_pkts            (s_stat_pkts),
      .s_stat_bytes           (s_stat_bytes),
      .s_disp_busy            (s_disp_busy),
      .s_ibuf_busy            (s_ibuf_busy),
      .s_reasm_busy           (s_reasm_busy),
      .s_ibuf_ecc_corr        (s_ibuf_ecc_corr),
      .s_ibuf_ecc_uncorr      (s_ibuf_ecc_uncorr),
      .s_ibuf_ecc_log_valid   (s_ibuf_ecc_log_valid),
      .s_ibuf_ecc_log_kind    (s_ibuf_ecc_log_kind),
      .s_ibuf_ecc_log_addr    (s_ibuf_ecc_log_addr),
      .s_ibuf_ecc_log_syndrome(s_ibuf_ecc_log_syndrome),
      .s_ebuf_ecc_corr        (s_ebuf_ecc_corr),
      .s_ebuf_ecc_uncorr      (s_ebuf_ecc_uncorr),
      .s_ebuf_ecc_log_valid   (s_ebuf_ecc_log_valid),
      .s_ebuf_ecc_log_kind    (s_ebuf_ecc_log_kind),
      .s_ebuf_ecc_log_addr    (s_ebuf_ecc_log_addr),
      .s_ebuf_ecc_log_syndrome(s_ebuf_ecc_log_syndrome),
      .s_ibuf_ecc_log_table   (s_ibuf_ecc_log_table),
      .s_ebuf_ecc_log_table   (s_ebuf_ecc_log_table),
      .s_eseq_ecc_corr        (s_eseq_ecc_corr),
      .s_eseq_ecc_uncorr      (s_eseq_ecc_uncorr),
      .s_eseq_ecc_log_valid   (s_eseq_ecc_log_valid),
      .s_eseq_ecc_log_addr    (s_eseq_ecc_log_addr),
      .s_eseq_ecc_log_syndrome(s_eseq_ecc_log_syndrome),
      .s_plane_empty          (s_plane_empty),
      .s_drop_valid           (s_drop_valid),
      .s_drop_class           (s_drop_class),
      .s_malformed_valid      (s_malformed_valid),
      .s_lenerr_valid         (s_lenerr_valid),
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
      .irq                    (irq)
  );

  // APB transfers, with the other inputs of their access phase
  class apb_op extends csr_cycle;
    bit write;
    bit [11:0] address;
    bit [31:0] data;
    bit [3:0] strobe;
    bit [31:0] read_data;
    bit error;
    bit done;
    int done_after_reset;
    int done_cycle;

    function new();
      super.new(NP);
    endfunction
  endclass

  typedef enum {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS
  } apb_phase_e;

  string               test_name;
  int                  cycle;
  int                  errors;
  csr_model            model;
  apb_op               apb_queue           [ $];
  apb_op               apb_current;
  apb_phase_e          apb_phase;
  int                  gap_max;
  int                  gap_left;
  int                  reset_left;
  int                  cycles_out_of_reset;
  bit                  apb_wait;
  int                  event_percent;
  int                  ecc_percent;
  int                  busy_percent;
  apb_op               event_next;

  // Busy flags held on top of every cycle's inputs, and planes held not empty
  bit         [   3:0] hold_disp_busy      [NP];
  bit         [   3:0] hold_ibuf_busy      [NP];
  bit         [   3:0] hold_reasm_busy     [NP];
  bit         [   3:0] hold_not_empty;

  // Stand-in for the resequencers: per-flow counters of every output, and
  // the registered counters of the selected flow
  bit         [  31:0] flow_pkts_of        [NP] [16][4];
  bit         [  47:0] flow_bytes_of       [NP] [16][4];
  bit         [  31:0] stat_pkts_now       [];
  bit         [  47:0] stat_bytes_now      [];
  bit         [  31:0] stat_pkts_next      [];
  bit         [  47:0] stat_bytes_next     [];
  int                  stat_percent;

  // Stand-in for the lanes of the port die. Lanes of a plane that should be
  // up come up one per cycle in random order, s_plane_avail follows their AND
  // one cycle later as it leaves a register at the port side, and a down
  // takes every lane of the plane down in the cycle after its strobes.
  bit         [NP-1:0] lanes_up            [NK];
  bit         [NK-1:0] avail_now;
  bit         [NK-1:0] lanes_wanted;
  bit         [NP-1:0] down_request        [NK];
  bit         [NK-1:0] down_requested;
  bit         [NK-1:0] down_now;
  int                  link_percent;
  int                  bring_up_percent;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic apb_op no_events();
    apb_op op = new();
    return op;
  endfunction

  function automatic apb_op random_events(int percent);
    apb_op op = new();
    op.randomize_inputs(percent, ecc_percent, busy_percent);
    if (DIE) op.randomize_link(link_percent, ecc_percent);
    return op;
  endfunction

  // Lane inputs of this cycle from the stand-in, with the strobes of a
  // requested down. Outside the die build the lanes are tied up as in
  // lpps_top and strobe nothing.
  function automatic void drive_lanes(apb_op op);
    for (int plane = 0; plane < NK; plane++) begin
      if (!DIE) begin
        op.plane_avail[plane] = 1;
        op.lane_up[plane] = '1;
        op.plane_down[plane] = 0;
        op.link_down[plane] = 0;
        op.link_crc[plane] = 0;
        op.link_nak[plane] = 0;
        op.link_replay[plane] = 0;
        op.link_corr[plane] = 0;
        op.link_uncorr[plane] = 0;
        op.link_fatal[plane] = 0;
        continue;
      end
      op.plane_avail[plane] = avail_now[plane];
      op.lane_up[plane] = 16'(lanes_up[plane]);
      op.plane_down[plane] = down_now[plane] && (lanes_up[plane] != 0);
      op.link_down[plane] = down_now[plane] ? 16'(down_request[plane] & lanes_up[plane]) : 16'd0;
      op.link_crc[plane] &= 16'(lanes_up[plane]);
      op.link_nak[plane] &= 16'(lanes_up[plane]);
      op.link_replay[plane] &= 16'(lanes_up[plane]);
    end
    for (int plane = 0; plane < NK; plane++) begin
      s_plane_avail[plane] = op.plane_avail[plane];
      s_plane_down[plane]  = op.plane_down[plane];
      for (int port = 0; port < NP; port++) begin
        s_lane_up[plane*NP+port] = op.lane_up[plane][port];
        s_link_down[plane*NP+port] = op.link_down[plane][port];
        s_link_crc_err[plane*NP+port] = op.link_crc[plane][port];
        s_link_nak[plane*NP+port] = op.link_nak[plane][port];
        s_link_replay[plane*NP+port] = op.link_replay[plane][port];
        s_link_ecc_corr[plane*NP+port] = op.link_corr[plane][port];
        s_link_ecc_uncorr[plane*NP+port] = op.link_uncorr[plane][port];
        s_link_ecc_fatal[plane*NP+port] = op.link_fatal[plane][port];
      end
    end
  endfunction

  // Lanes at the clock edge: a down strobed this cycle takes the plane's
  // lanes down, and wanted lanes come up. A reset of the die takes every
  // lane down.
  function automatic void advance_lanes(bit in_reset);
    for (int plane = 0; plane < NK; plane++) begin
      avail_now[plane] = !in_reset && (&lanes_up[plane]);
      if (in_reset || down_now[plane]) begin
        lanes_up[plane] = '0;
      end else if (lanes_wanted[plane] && !(&lanes_up[plane]) && $urandom_range(
              99
          ) < bring_up_percent) begin
        int down_lanes[$];
        for (int port = 0; port < NP; port++) begin
          if (!lanes_up[plane][port]) down_lanes.push_back(port);
        end
        lanes_up[plane][down_lanes[$urandom_range(down_lanes.size()-1)]] = 1;
      end
      down_now[plane] = !in_reset && down_requested[plane];
      down_requested[plane] = 0;
    end
  endfunction

  function automatic void drive_events(apb_op op);
    for (int port = 0; port < NP; port++) begin
      for (int plane = 0; plane < NK; plane++) begin
        op.disp_busy[port][plane] |= hold_disp_busy[port][plane];
        op.ibuf_busy[port][plane] |= hold_ibuf_busy[port][plane];
        op.reasm_busy[port][plane] |= hold_reasm_busy[port][plane];
      end
    end
    op.plane_empty &= ~hold_not_empty;
    s_drop_valid = op.drop_valid[NP-1:0];
    s_malformed_valid = op.malformed[NP-1:0];
    s_lenerr_valid = op.lenerr[NP-1:0];
    s_plane_empty = op.plane_empty[NK-1:0];
    for (int port = 0; port < NP; port++) begin
      s_drop_class[port*`LPPS_CLASS_W+:`LPPS_CLASS_W] = op.drop_class[port];
      s_ibuf_ecc_corr[port*2+:2] = op.ibuf_corr[port];
      s_ibuf_ecc_uncorr[port*2+:2] = op.ibuf_uncorr[port];
      s_ebuf_ecc_corr[port*2+:2] = op.ebuf_corr[port];
      s_ebuf_ecc_uncorr[port*2+:2] = op.ebuf_uncorr[port];
      s_ibuf_ecc_log_valid[port] = op.ibuf_log_valid[port];
      s_ebuf_ecc_log_valid[port] = op.ebuf_log_valid[port];
      s_ibuf_ecc_log_kind[port*KIND_W+:KIND_W] = op.ibuf_log_kind[port];
      s_ebuf_ecc_log_kind[port*KIND_W+:KIND_W] = op.ebuf_log_kind[port];
      s_ibuf_ecc_log_addr[port*ERR_ADDR_W+:ERR_ADDR_W] = op.ibuf_log_addr[port];
      s_ebuf_ecc_log_addr[port*ERR_ADDR_W+:ERR_ADDR_W] = op.ebuf_log_addr[port];
      s_ibuf_ecc_log_syndrome[port*SYN_W+:SYN_W] = op.ibuf_log_syndrome[port];
      s_ebuf_ecc_log_syndrome[port*SYN_W+:SYN_W] = op.ebuf_log_syndrome[port];
      s_ibuf_ecc_log_table[port*TABLE_W+:TABLE_W] = op.ibuf_log_table[port];
      s_ebuf_ecc_log_table[port*TABLE_W+:TABLE_W] = op.ebuf_log_table[port];
      s_eseq_ecc_corr[port] = op.eseq_corr[port];
      s_eseq_ecc_uncorr[port] = op.eseq_uncorr[port];
      s_eseq_ecc_log_valid[port] = op.eseq_log_valid[port];
      s_eseq_ecc_log_addr[port*ERR_ADDR_W+:ERR_ADDR_W] = op.eseq_log_addr[port];
      s_eseq_ecc_log_syndrome[port*SYN_W+:SYN_W] = op.eseq_log_syndrome[port];
      for (int plane = 0; plane < NK; plane++) begin
        s_disp_busy[port*NK+plane]  = op.disp_busy[port][plane];
        s_ibuf_busy[port*NK+plane]  = op.ibuf_busy[port][plane];
        s_reasm_busy[port*NK+plane] = op.reasm_busy[port][plane];
      end
      s_stat_pkts[port*PKTS_W+:PKTS_W] = stat_pkts_next[port];
      s_stat_bytes[port*BYTES_W+:BYTES_W] = stat_bytes_next[port];
      stat_pkts_now[port] = stat_pkts_next[port];
      stat_bytes_now[port] = stat_bytes_next[port];
    end
  endfunction

  // The resequencers show the counters of this cycle's select in the next
  // cycle, and count packets at the end of the cycle
  function automatic void advance_flow_counters();
    int input_index = int'(m_stat_input);
    int class_index = int'(m_stat_class);
    for (int port = 0; port < NP; port++) begin
      stat_pkts_next[port] = (input_index < NP) ? flow_pkts_of[port][input_index][class_index] : 0;
      stat_bytes_next[port] = (input_index < NP) ? flow_bytes_of[port][input_index][class_index] :
          0;
    end
    if ($urandom_range(99) < stat_percent) begin
      int port = $urandom_range(NP - 1);
      int source = (stat_percent > 50) ? input_index % NP : $urandom_range(NP - 1);
      int c = (stat_percent > 50) ? class_index : $urandom_range(3);
      flow_pkts_of[port][source][c]++;
      flow_bytes_of[port][source][c] += 48'($urandom_range(9216, 1));
    end
  endfunction

  // Configuration outputs against the model
  task automatic check_config();
    bit [NK-1:0] enable_expected = DIE ? model.effective_enable[NK-1:0] :
        (HAS_DRAIN ? model.plane_enable[NK-1:0] : '1);
    if (cfg_plane_enable !== enable_expected) begin
      fail($sformatf("cfg_plane_enable %b, expected %b", cfg_plane_enable, enable_expected));
    end
    for (int c = 0; c < NC; c++) begin
      if (cfg_lossless[c] !== model.lossless[c] ||
          cfg_alpha[c*`LPPS_ALPHA_W+:`LPPS_ALPHA_W] !== model.alpha[c] ||
          cfg_headroom[c*`LPPS_CNT_W+:`LPPS_CNT_W] !== model.headroom[c] ||
          cfg_isch_weight[c*`LPPS_WEIGHT_W+:`LPPS_WEIGHT_W] !== model.isch_weight[c] ||
          cfg_reseq_weight[c*`LPPS_WEIGHT_W+:`LPPS_WEIGHT_W] !== model.reseq_weight[c] ||
          cfg_pool_min[c*`LPPS_CNT_W+:`LPPS_CNT_W] !== model.pool_min[c] ||
          cfg_pool_cap[c*`LPPS_CNT_W+:`LPPS_CNT_W] !== model.pool_cap[c]) begin
        fail($sformatf("class %0d configuration outputs differ from the model", c));
      end
    end
    for (int g = 0; g < NG; g++) begin
      if (cfg_mcast_group[g*NP+:NP] !== model.mcast_group[g][NP-1:0]) begin
        fail($sformatf(
             "cfg_mcast_group[%0d] %h, expected %h",
             g,
             cfg_mcast_group[g*NP+:NP],
             model.mcast_group[g][NP-1:0]
             ));
      end
    end
    if (m_stat_input !== model.flow_sel[PW-1:0] || m_stat_class !== model.flow_sel[2*PW+:2]) begin
      fail(
          $sformatf(
          "flow select input %0d class %0d, FLOW_SEL %h", m_stat_input, m_stat_class, model.flow_sel
          ));
    end
    if (irq !== model.irq()) begin
      fail($sformatf("irq %b, status %h enable %h", irq, model.int_status, model.int_enable));
    end
  endtask

  // One clock: drive the cycle, check the response against the model, and
  // move the model past the clock edge that ends the cycle. The slave is
  // ready from the second cycle with rst_n high, and an access phase waits
  // until then.
  task automatic step();
    apb_op events_now;
    bit ready_expected;
    bit completes;
    bit first_reset_cycle;

    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end

    // Inputs of this cycle
    first_reset_cycle = rst_n && (reset_left != 0);
    rst_n = (reset_left == 0);
    if (reset_left > 0) reset_left--;
    cycles_out_of_reset = rst_n ? cycles_out_of_reset + 1 : 0;
    ready_expected = (cycles_out_of_reset >= 2);
    if (apb_phase == PHASE_SETUP) begin
      apb_phase = PHASE_ACCESS;
    end else if (!(apb_phase == PHASE_ACCESS && apb_wait)) begin
      apb_phase   = PHASE_IDLE;
      apb_current = null;
      if (gap_left > 0) begin
        gap_left--;
      end else if (apb_queue.size() > 0) begin
        apb_current = apb_queue.pop_front();
        apb_phase = PHASE_SETUP;
        gap_left = $urandom_range(gap_max);
      end
    end
    completes = (apb_phase == PHASE_ACCESS) && ready_expected;
    apb_wait = (apb_phase == PHASE_ACCESS) && !ready_expected;
    s_apb_psel    = (apb_phase != PHASE_IDLE);
    s_apb_penable = (apb_phase == PHASE_ACCESS);
    s_apb_pprot   = 3'($urandom());
    if (apb_current != null) begin
      s_apb_pwrite = apb_current.write;
      s_apb_paddr  = apb_current.address;
      s_apb_pwdata = apb_current.write ? apb_current.data : 32'($urandom());
      s_apb_pstrb  = apb_current.write ? apb_current.strobe : 4'd0;
    end else begin
      s_apb_pwrite = 1'($urandom());
      s_apb_paddr  = 12'($urandom());
      s_apb_pwdata = 32'($urandom());
      s_apb_pstrb  = 4'($urandom());
    end
    if (completes) begin
      events_now = apb_current;
    end else if (event_next != null) begin
      events_now = event_next;
    end else begin
      events_now = random_events(event_percent);
    end
    event_next = null;
    drive_events(events_now);
    drive_lanes(events_now);
    #1;

    // Response of this cycle
    if (s_apb_pready !== ready_expected) begin
      fail($sformatf("pready %b, expected %b", s_apb_pready, ready_expected));
    end
    if (!completes && !first_reset_cycle && (s_apb_prdata !== '0 || s_apb_pslverr !== 1'b0)) begin
      fail("response outside a completing access phase");
    end
    if ((!rst_n || cycles_out_of_reset == 1) && irq !== 1'b0) begin
      fail("irq high in reset or in the first cycle after it");
    end
    if (!rst_n) begin
      model.reset();
      advance_flow_counters();
      advance_lanes(1);
      return;
    end
    check_config();
    model.start_cycle();
    if (completes) begin
      bit [31:0] expected_data = '0;
      bit expected_error;
      if (apb_current.write) begin
        expected_error = model.write(apb_current.address, apb_current.data, apb_current.strobe);
      end else begin
        expected_error = model.read(apb_current.address, expected_data);
      end
      if (s_apb_pslverr !== expected_error || s_apb_prdata !== expected_data) begin
        fail($sformatf(
             "%s %h: prdata %h pslverr %b, expected %h %b",
             apb_current.write ? "write" : "read",
             apb_current.address,
             s_apb_prdata,
             s_apb_pslverr,
             expected_data,
             expected_error
             ));
      end
      apb_current.read_data = s_apb_prdata;
      apb_current.error = s_apb_pslverr;
      apb_current.done = 1;
      apb_current.done_after_reset = cycles_out_of_reset;
      apb_current.done_cycle = cycle;
    end
    model.events(events_now, stat_pkts_now, stat_bytes_now);
    advance_flow_counters();
    advance_lanes(0);
  endtask

  // Transfers that wait for their access phase
  task automatic transfer(apb_op op);
    op.done = 0;
    apb_queue.push_back(op);
    while (!op.done) step();
  endtask

  task automatic apb_read(bit [11:0] address, output bit [31:0] data, output bit error);
    apb_op op = random_events(event_percent);
    op.write   = 0;
    op.address = address;
    transfer(op);
    data  = op.read_data;
    error = op.error;
  endtask

  task automatic apb_write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe, output bit error);
    apb_op op = random_events(event_percent);
    op.write = 1;
    op.address = address;
    op.data = data;
    op.strobe = strobe;
    transfer(op);
    error = op.error;
  endtask

  task automatic expect_read(bit [11:0] address, bit [31:0] expected, string what);
    bit [31:0] data;
    bit error;
    apb_read(address, data, error);
    if (error || data !== expected) begin
      fail($sformatf(
           "%s at %h reads %h (error %b), expected %h", what, address, data, error, expected));
    end
  endtask

  task automatic expect_write_error(bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                                    bit expected, string what);
    bit error;
    bit [31:0] current;
    bit [31:0] previous = model.value(address);
    apb_write(address, data, strobe, error);
    if (error !== expected) begin
      fail($sformatf(
           "%s: write %h to %h strobe %b gave pslverr %b", what, data, address, strobe, error));
    end
    if (expected && model.read(address, current) == 0) begin
      expect_read(address, previous, {what, ", value after a refused write"});
    end
  endtask

  // Every address of the map in this build
  function automatic void map_addresses(ref bit [11:0] addresses[$]);
    addresses = '{
        ID,
        BUILD,
        LIMITS,
        PLANE_EN,
        PLANE_STATUS,
        INT_STATUS,
        INT_ENABLE,
        ECC_CORR_COUNT,
        ECC_UNCORR_COUNT,
        ERRLOG0,
        ERRLOG1
    };
    for (int c = 0; c < 4; c++) begin
      addresses.push_back(CLASS_CFG + 12'(4 * c));
      addresses.push_back(ISCH_WEIGHT + 12'(4 * c));
      addresses.push_back(RESEQ_WEIGHT + 12'(4 * c));
      addresses.push_back(POOL_MIN + 12'(4 * c));
      addresses.push_back(POOL_CAP + 12'(4 * c));
    end
    for (int port = 0; port < NP; port++) begin
      for (int c = 0; c < 4; c++) addresses.push_back(DROP_COUNT + 12'(4 * (4 * port + c)));
      addresses.push_back(MALFORMED_COUNT + 12'(4 * port));
      addresses.push_back(LENERR_COUNT + 12'(4 * port));
    end
    if (HAS_FLOWSTATS) begin
      addresses.push_back(FLOW_SEL);
      addresses.push_back(FLOW_STATUS);
      addresses.push_back(FLOW_PKTS);
      addresses.push_back(FLOW_BYTES_LO);
      addresses.push_back(FLOW_BYTES_HI);
    end
    if (HAS_MCAST) begin
      for (int g = 0; g < NG; g++) addresses.push_back(MCAST_GROUP + 12'(4 * g));
    end
    if (DIE) begin
      for (int plane = 0; plane < NK; plane++) begin
        addresses.push_back(LANE_UP + 12'(4 * plane));
        addresses.push_back(LANE_DOWN + 12'(4 * plane));
        addresses.push_back(CRC_ERR_COUNT + 12'(4 * plane));
        addresses.push_back(NAK_COUNT + 12'(4 * plane));
        addresses.push_back(REPLAY_COUNT + 12'(4 * plane));
        addresses.push_back(DOWN_COUNT + 12'(4 * plane));
      end
    end
  endfunction

  `include "lpps_csr_tb_tests.svh"
  `include "lpps_csr_tb_die_tests.svh"

  initial begin
    model = new(NP, LMAX, IBUF_CELLS, EBUF_CELLS, HAS_MCAST, HAS_DRAIN, HAS_FLOWSTATS, DIE);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    $display("lpps_csr_tb: test %s, %0d ports, %s", test_name, NP, DIE ? "port die" : "lpps_top");
    apb_phase = PHASE_IDLE;
    apb_wait = 0;
    cycles_out_of_reset = 0;
    gap_max = 1;
    event_percent = 0;
    ecc_percent = 0;
    busy_percent = 0;
    stat_percent = 30;
    link_percent = 0;
    bring_up_percent = 100;
    lanes_wanted = '1;
    down_requested = 0;
    down_now = 0;
    avail_now = 0;
    foreach (lanes_up[plane]) begin
      lanes_up[plane] = 0;
      down_request[plane] = 0;
    end
    hold_not_empty = 0;
    foreach (hold_disp_busy[port]) begin
      hold_disp_busy[port]  = 0;
      hold_ibuf_busy[port]  = 0;
      hold_reasm_busy[port] = 0;
    end
    stat_pkts_now   = new[NP];
    stat_bytes_now  = new[NP];
    stat_pkts_next  = new[NP];
    stat_bytes_next = new[NP];
    foreach (flow_pkts_of[port, source, c]) begin
      flow_pkts_of[port][source][c]  = $urandom();
      flow_bytes_of[port][source][c] = {16'($urandom()), 32'($urandom())};
    end
    foreach (stat_pkts_next[port]) begin
      stat_pkts_next[port]  = 0;
      stat_bytes_next[port] = 0;
    end
    s_apb_psel = 0;
    s_apb_penable = 0;
    drive_events(no_events());
    drive_lanes(no_events());
    reset_left = 3;
    repeat (5) step();
    if (DIE) begin
      bit error;
      repeat (NP + 8) step();
      apb_write(INT_STATUS, 32'hFF, 4'h1, error);
    end

    case (test_name)
      "reset_values": test_reset_values();
      "read_write": test_read_write();
      "w1c": test_w1c();
      "rc": test_rc();
      "errors": test_errors();
      "same_cycle": test_same_cycle();
      "first_cycle": test_first_cycle();
      "reset_access": test_reset_access();
      "pools": test_pools();
      "eseq_errors": test_eseq_errors();
      "ecc_counters": test_ecc_counters();
      "error_log": test_error_log();
      "interrupts": test_interrupts();
      "drain": test_drain();
      "flow_stats": test_flow_stats();
      "mcast_groups": test_mcast_groups();
      "random": test_random();
      "die_enable": test_die_enable();
      "die_fatal": test_die_fatal();
      "die_lanes": test_die_lanes();
      "die_counters": test_die_counters();
      "die_ecc": test_die_ecc();
      "die_reset": test_die_reset();
      "die_random": test_die_random();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (4) step();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
