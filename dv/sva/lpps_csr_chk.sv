// Checker for lpps_csr
`include "lpps_defs.vh"

module lpps_csr_chk #(
    parameter int NUM_PORTS   = 16,
    parameter int NUM_PLANES  = 4,
    parameter int NUM_CLASSES = 4,
    parameter int DIE_BUILD   = 0
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  s_apb_presetn,
    input logic                                  s_apb_psel,
    input logic                                  s_apb_penable,
    input logic                                  s_apb_pwrite,
    input logic [                          11:0] s_apb_paddr,
    input logic [                          31:0] s_apb_pwdata,
    input logic [                          31:0] s_apb_prdata,
    input logic                                  s_apb_pready,
    input logic                                  s_apb_pslverr,
    input logic [                NUM_PLANES-1:0] cfg_plane_enable,
    input logic [   NUM_CLASSES*`LPPS_CNT_W-1:0] cfg_pool_min,
    input logic [   NUM_CLASSES*`LPPS_CNT_W-1:0] cfg_pool_cap,
    input logic [NUM_CLASSES*`LPPS_WEIGHT_W-1:0] cfg_isch_weight,
    input logic [NUM_CLASSES*`LPPS_WEIGHT_W-1:0] cfg_reseq_weight,
    input logic [               NUM_CLASSES-1:0] cfg_lossless,
    input logic [ NUM_CLASSES*`LPPS_ALPHA_W-1:0] cfg_alpha,
    input logic [   NUM_CLASSES*`LPPS_CNT_W-1:0] cfg_headroom,
    input logic [`LPPS_NUM_GROUPS*NUM_PORTS-1:0] cfg_mcast_group,
    input logic [              `LPPS_PORT_W-1:0] m_stat_input,
    input logic [             `LPPS_CLASS_W-1:0] m_stat_class,
    input logic [               NUM_PORTS*2-1:0] s_ibuf_ecc_corr,
    input logic [               NUM_PORTS*2-1:0] s_ibuf_ecc_uncorr,
    input logic [               NUM_PORTS*2-1:0] s_ebuf_ecc_corr,
    input logic [               NUM_PORTS*2-1:0] s_ebuf_ecc_uncorr,
    input logic [                 NUM_PORTS-1:0] s_ibuf_ecc_log_valid,
    input logic [                 NUM_PORTS-1:0] s_ebuf_ecc_log_valid,
    input logic [                 NUM_PORTS-1:0] s_eseq_ecc_corr,
    input logic [                 NUM_PORTS-1:0] s_eseq_ecc_uncorr,
    input logic [                 NUM_PORTS-1:0] s_eseq_ecc_log_valid,
    input logic [                 NUM_PORTS-1:0] s_drop_valid,
    input logic [   NUM_PORTS*`LPPS_CLASS_W-1:0] s_drop_class,
    input logic [                 NUM_PORTS-1:0] s_malformed_valid,
    input logic [                 NUM_PORTS-1:0] s_lenerr_valid,
    input logic                                  irq,
    input logic [                           7:0] int_status_reg,
    input logic [                           7:0] int_enable_reg,
    input logic [  NUM_PORTS*NUM_CLASSES*32-1:0] drop_count,
    input logic [              NUM_PORTS*32-1:0] malformed_count,
    input logic [              NUM_PORTS*32-1:0] lenerr_count,
    input logic [                          31:0] ecc_corr_count_reg,
    input logic [                          31:0] ecc_uncorr_count_reg,
    input logic                                  errlog_valid_reg,
    input logic [                          63:0] errlog_value,
    input logic [                NUM_PLANES-1:0] drained,
    input logic [                          31:0] flow_status_value,
    input logic [                NUM_PLANES-1:0] plane_enable,
    input logic [                NUM_PLANES-1:0] s_plane_avail,
    input logic [                NUM_PLANES-1:0] s_plane_down,
    input logic [      NUM_PLANES*NUM_PORTS-1:0] s_link_down,
    input logic [      NUM_PLANES*NUM_PORTS-1:0] s_link_ecc_corr,
    input logic [      NUM_PLANES*NUM_PORTS-1:0] s_link_ecc_uncorr,
    input logic [      NUM_PLANES*NUM_PORTS-1:0] s_link_ecc_fatal
);

  localparam int NP = NUM_PORTS;
  localparam int NC = NUM_CLASSES;
  localparam int COUNTERS = NP * NC + 2 * NP;
  localparam int PW = `LPPS_PORT_W;
  localparam bit [11:0] DROP_BASE = (PW > 4) ? 12'h600 : 12'h100;

  logic access;
  logic good_write;
  logic [COUNTERS-1:0] cleared;
  logic [COUNTERS*32-1:0] counters;
  logic [COUNTERS-1:0] counter_event;

  assign access = s_apb_psel && s_apb_penable;
  assign good_write = access && s_apb_pready && s_apb_pwrite && !s_apb_pslverr;
  assign counters = {lenerr_count, malformed_count, drop_count};

  // Counter written by the access of this cycle, from the address alone
  always_comb begin
    cleared = '0;
    if (good_write && s_apb_paddr[1:0] == 2'b00) begin
      if (s_apb_paddr[11:PW+4] == DROP_BASE[11:PW+4] && int'(s_apb_paddr[PW+3:4]) < NP) begin
        cleared[int'(s_apb_paddr[PW+3:4])*NC+int'(s_apb_paddr[3:2])] = 1'b1;
      end
      if (s_apb_paddr[11:8] == 4'h2 && int'(s_apb_paddr[PW+1:2]) < NP) begin
        if (s_apb_paddr[7:PW+2] == 0) cleared[NP*NC+int'(s_apb_paddr[PW+1:2])] = 1'b1;
        if (s_apb_paddr[7:PW+2] == 1) cleared[NP*NC+NP+int'(s_apb_paddr[PW+1:2])] = 1'b1;
      end
    end
    for (int port = 0; port < NP; port++) begin
      for (int class_index = 0; class_index < NC; class_index++) begin
        counter_event[port*NC+class_index] = s_drop_valid[port] &&
            int'(s_drop_class[port*`LPPS_CLASS_W+:`LPPS_CLASS_W]) == class_index;
      end
      counter_event[NP*NC+port] = s_malformed_valid[port];
      counter_event[NP*NC+NP+port] = s_lenerr_valid[port];
    end
  end

  // Each counter moves by one event, saturates, and falls only when cleared
  logic [COUNTERS-1:0] counter_ok;
  logic [COUNTERS*32-1:0] counters_before;
  logic [COUNTERS-1:0] cleared_before;
  logic [COUNTERS-1:0] event_before;
  logic armed;

  always_ff @(posedge clk) begin
    counters_before <= counters;
    cleared_before <= cleared;
    event_before <= counter_event;
    armed <= rst_n;
  end

  always_comb begin
    for (int index = 0; index < COUNTERS; index++) begin
      automatic logic [31:0] previous = counters_before[index*32+:32];
      automatic logic [31:0] current = counters[index*32+:32];
      automatic logic [31:0] expected;
      if (cleared_before[index]) begin
        expected = {31'd0, event_before[index]};
      end else if (event_before[index] && previous != '1) begin
        expected = previous + 1;
      end else begin
        expected = previous;
      end
      counter_ok[index] = (current == expected);
    end
  end

  a_counters :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> &counter_ok)
  else $error("lpps_csr: counter update wrong (%b)", ~counter_ok);

  // Memory error counters add every strobe of a cycle, one cycle after the
  // strobes because the reports are registered on their way in. Replay
  // buffer errors of the port die count two cycles after their strobes.
  logic [31:0] ecc_corr_before;
  logic [31:0] ecc_uncorr_before;
  int          corr_events_staged;
  int          uncorr_events_staged;
  int          corr_events_before;
  int          uncorr_events_before;
  logic        corr_cleared_before;
  logic        uncorr_cleared_before;
  logic        log_staged;
  logic        log_staged_before;
  logic        errlog_valid_before;
  logic        errlog_cleared_before;
  logic [63:0] errlog_value_before;
  int          link_corr_staged      [3];
  int          link_uncorr_staged    [3];

  always_ff @(posedge clk) begin
    link_corr_staged[0] <= (rst_n && DIE_BUILD != 0) ? $countones(s_link_ecc_corr) : 0;
    link_uncorr_staged[0] <= (rst_n && DIE_BUILD != 0) ? $countones(
        {s_link_ecc_uncorr, s_link_ecc_fatal}
    ) : 0;
    link_corr_staged[1] <= rst_n ? link_corr_staged[0] : 0;
    link_uncorr_staged[1] <= rst_n ? link_uncorr_staged[0] : 0;
    link_corr_staged[2] <= link_corr_staged[1];
    link_uncorr_staged[2] <= link_uncorr_staged[1];
    corr_events_staged <= rst_n ? $countones(
        {s_ibuf_ecc_corr, s_ebuf_ecc_corr, s_eseq_ecc_corr}
    ) : 0;
    uncorr_events_staged <= rst_n ? $countones(
        {s_ibuf_ecc_uncorr, s_ebuf_ecc_uncorr, s_eseq_ecc_uncorr}
    ) : 0;
    log_staged <= rst_n && |{s_ibuf_ecc_log_valid, s_ebuf_ecc_log_valid, s_eseq_ecc_log_valid};
    ecc_corr_before <= ecc_corr_count_reg;
    ecc_uncorr_before <= ecc_uncorr_count_reg;
    corr_events_before <= corr_events_staged;
    uncorr_events_before <= uncorr_events_staged;
    corr_cleared_before <= good_write && s_apb_paddr == 12'h070;
    uncorr_cleared_before <= good_write && s_apb_paddr == 12'h074;
    log_staged_before <= log_staged;
    errlog_valid_before <= errlog_valid_reg;
    errlog_cleared_before <= good_write && s_apb_paddr == 12'h080;
    errlog_value_before <= errlog_value;
  end

  function automatic logic [31:0] add_saturated(logic [31:0] count, int events);
    longint sum = longint'(count) + longint'(events);
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sum);
  endfunction

  logic ecc_counts_ok;

  always_comb begin
    automatic int corr = corr_events_before + link_corr_staged[2];
    automatic int uncorr = uncorr_events_before + link_uncorr_staged[2];
    ecc_counts_ok = (ecc_corr_count_reg ==
                     (corr_cleared_before ? 32'(corr) : add_saturated(ecc_corr_before, corr))) &&
        (ecc_uncorr_count_reg ==
         (uncorr_cleared_before ? 32'(uncorr) : add_saturated(ecc_uncorr_before, uncorr)));
  end

  a_ecc_counters :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> ecc_counts_ok)
  else $error("lpps_csr: memory error counters do not add up the strobes");

  // The error log holds its first error until a clearing write
  a_errlog_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && errlog_valid_before && !errlog_cleared_before |-> errlog_value == errlog_value_before)
  else $error("lpps_csr: error log changed without a clearing write");

  a_errlog_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && !errlog_valid_before && log_staged_before |-> errlog_valid_reg)
  else $error("lpps_csr: empty error log missed an error");

  // Drain and flow fetch
  a_drained_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) (drained & cfg_plane_enable) == '0)
  else $error("lpps_csr: enabled plane reads drained (%b, %b)", drained, cfg_plane_enable);

  a_fetch_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_status_value[0] [* 8] |=> !flow_status_value[0])
  else $error("lpps_csr: flow fetch busy for more than 8 cycles");

  // APB response: ready from the second cycle after reset
  // These follow the APB reset, which leads the unit reset by a cycle in the
  // core.
  logic presetn_before;
  logic rst_n_before;

  always_ff @(posedge clk) presetn_before <= s_apb_presetn;
  always_ff @(posedge clk) rst_n_before <= rst_n;

  a_pready_reset :
  assert property (@(posedge clk) !s_apb_presetn |-> s_apb_pready === 1'b0)
  else $error("lpps_csr: pready high in reset");

  a_pready_after_reset :
  assert property (@(posedge clk) s_apb_presetn && !presetn_before |-> s_apb_pready === 1'b0)
  else $error("lpps_csr: pready high in the first cycle after reset");

  a_pready :
  assert property (@(posedge clk) s_apb_presetn && presetn_before |-> s_apb_pready === 1'b1)
  else $error("lpps_csr: pready low out of reset");

  // The first reset cycle is left out: the response there is still that of
  // before the reset, and pready masks it
  a_reset_response :
  assert property (@(posedge clk) !s_apb_pready && !(!s_apb_presetn && presetn_before) |->
      s_apb_prdata == '0 && !s_apb_pslverr)
  else $error("lpps_csr: response without pready");

  a_irq_reset :
  assert property (@(posedge clk) !rst_n || !rst_n_before |-> !irq)
  else $error("lpps_csr: irq high in reset or in the first cycle after it");

  a_idle_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      !access |-> s_apb_prdata == '0 && !s_apb_pslverr)
  else $error("lpps_csr: response outside an access phase");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_apb_prdata,
        s_apb_pslverr,
        irq,
        cfg_plane_enable,
        cfg_pool_min,
        cfg_pool_cap,
        cfg_isch_weight,
        cfg_reseq_weight,
        cfg_lossless,
        cfg_alpha,
        cfg_headroom,
        cfg_mcast_group,
        m_stat_input,
        m_stat_class
      }
  ))
  else $error("lpps_csr: output is X");

  // APB protocol of the host
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel)
  else $error("lpps_csr: penable without psel");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable)
  else $error("lpps_csr: setup phase not followed by an access phase");

  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_penable |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && (!s_apb_pwrite || $stable(
      s_apb_pwdata
  )))
  else $error("lpps_csr: address or data changed in the access phase");

  a_wait_held :
  assert property (@(posedge clk) disable iff (!rst_n) access && !s_apb_pready |=> s_apb_psel &&
      s_apb_penable && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && (!s_apb_pwrite || $stable(
      s_apb_pwdata
  )))
  else $error("lpps_csr: access phase given up or changed in a wait state");

  // Interrupt
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status_reg & int_enable_reg))
  else $error("lpps_csr: irq %b with status %b enable %b", irq, int_status_reg, int_enable_reg);

  a_status_cleared_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) armed && (($past(
      int_status_reg
  ) & ~int_status_reg) != '0) |-> $past(
      good_write && s_apb_paddr == 12'h060
  ))
  else $error("lpps_csr: interrupt status fell without a clearing write");

  // Configuration moves only on a write that was accepted. On the port die
  // the plane enables also follow the lanes.
  a_config_written :
  assert property (@(posedge clk) disable iff (!rst_n) armed && !$stable(
      {plane_enable, cfg_pool_min, cfg_pool_cap, cfg_isch_weight, cfg_reseq_weight,
                     cfg_lossless, cfg_alpha, cfg_headroom, cfg_mcast_group, m_stat_input,
                     m_stat_class}
  ) |-> $past(
      good_write
  ))
  else $error("lpps_csr: configuration changed without a write");

  a_enable_within_plane_en :
  assert property (@(posedge clk) disable iff (!rst_n) (cfg_plane_enable & ~plane_enable) == '0)
  else $error("lpps_csr: plane enabled against PLANE_EN (%b, %b)", cfg_plane_enable, plane_enable);

  // Checks of one build sit in a generate branch of their own. Gated by a
  // DIE_BUILD term in the antecedent instead, they could never match in the
  // other build, which slang reports.
  if (DIE_BUILD == 0) begin : g_top_build
    a_enable_is_plane_en :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_plane_enable == plane_enable)
    else $error("lpps_csr: plane enables differ from PLANE_EN outside the die build");

    a_link_bits_top :
    assert property (@(posedge clk) disable iff (!rst_n)
        int_status_reg[7:6] == 2'b00 && int_enable_reg[7:6] == 2'b00)
    else $error("lpps_csr: link interrupt bits set outside the die build");

  end else begin : g_die_build
    // The effective enable needs PLANE_EN and every lane of the plane up, and
    // stays clear after a down until the lanes were seen down
    logic [NUM_PLANES-1:0] waiting;
    logic [NUM_PLANES-1:0] in_use;
    logic [NUM_PLANES-1:0] enable_before;
    logic [NUM_PLANES-1:0] fatal_due     [3];
    logic                  link_down_due [3];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting <= '0;
        in_use <= '0;
        enable_before <= '0;
        fatal_due <= '{default: '0};
        link_down_due <= '{default: 1'b0};
      end else begin
        waiting <= s_plane_down | (waiting & s_plane_avail);
        in_use <= (cfg_plane_enable & ~enable_before) | (in_use & ~drained);
        enable_before <= cfg_plane_enable;
        fatal_due[0] <= s_plane_down & ((cfg_plane_enable & ~enable_before) | (in_use & ~drained));
        fatal_due[1] <= fatal_due[0];
        fatal_due[2] <= fatal_due[1];
        link_down_due[0] <= |s_link_down;
        link_down_due[1] <= link_down_due[0];
        link_down_due[2] <= link_down_due[1];
      end
    end

    a_enable_needs_lanes :
    assert property (@(posedge clk) disable iff (!rst_n) armed |-> (cfg_plane_enable & ~$past(
        s_plane_avail & ~s_plane_down
    )) == '0)
    else $error("lpps_csr: plane enabled without its lanes up");

    a_enable_after_down :
    assert property (@(posedge clk) disable iff (!rst_n) armed |-> (cfg_plane_enable & $past(
        waiting
    )) == '0)
    else $error("lpps_csr: plane enabled again before its lanes went down and up");

    a_enable_clear_from_reset :
    assert property (@(posedge clk) rst_n && !rst_n_before |-> cfg_plane_enable == '0)
    else $error("lpps_csr: plane enabled in the first cycle after reset");

    a_fatal_on_down_in_use :
    assert property (@(posedge clk) disable iff (!rst_n) fatal_due[2] != '0 |-> int_status_reg[4])
    else $error("lpps_csr: down of a plane in use did not set FATAL");

    a_link_down_status :
    assert property (@(posedge clk) disable iff (!rst_n) link_down_due[2] |-> int_status_reg[6])
    else $error("lpps_csr: lane down did not set LINK_DOWN");
  end

endmodule

bind lpps_csr lpps_csr_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_PLANES (NUM_PLANES),
    .NUM_CLASSES(NUM_CLASSES),
    .DIE_BUILD  (DIE_BUILD)
) u_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_presetn(s_apb_presetn),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .cfg_plane_enable(cfg_plane_enable),
    .cfg_pool_min(cfg_pool_min),
    .cfg_pool_cap(cfg_pool_cap),
    .cfg_isch_weight(cfg_isch_weight),
    .cfg_reseq_weight(cfg_reseq_weight),
    .cfg_lossless(cfg_lossless),
    .cfg_alpha(cfg_alpha),
    .cfg_headroom(cfg_headroom),
    .cfg_mcast_group(cfg_mcast_group),
    .m_stat_input(m_stat_input),
    .m_stat_class(m_stat_class),
    .s_ibuf_ecc_corr(s_ibuf_ecc_corr),
    .s_ibuf_ecc_uncorr(s_ibuf_ecc_uncorr),
    .s_ebuf_ecc_corr(s_ebuf_ecc_corr),
    .s_ebuf_ecc_uncorr(s_ebuf_ecc_uncorr),
    .s_ibuf_ecc_log_valid(s_ibuf_ecc_log_valid),
    .s_ebuf_ecc_log_valid(s_ebuf_ecc_log_valid),
    .s_eseq_ecc_corr(s_eseq_ecc_corr),
    .s_eseq_ecc_uncorr(s_eseq_ecc_uncorr),
    .s_eseq_ecc_log_valid(s_eseq_ecc_log_valid),
    .s_drop_valid(s_drop_valid),
    .s_drop_class(s_drop_class),
    .s_malformed_valid(s_malformed_valid),
    .s_lenerr_valid(s_lenerr_valid),
    .irq(irq),
    .int_status_reg(int_status),
    .int_enable_reg(int_enable),
    .drop_count(u_counters.drop_count),
    .malformed_count(u_counters.malformed_count),
    .lenerr_count(u_counters.lenerr_count),
    .ecc_corr_count_reg(ecc_corr_count_value),
    .ecc_uncorr_count_reg(ecc_uncorr_count_value),
    .errlog_valid_reg(errlog0_value[0]),
    .errlog_value({errlog1_value, errlog0_value}),
    .drained(drained),
    .flow_status_value(flow_status_value),
    .plane_enable(plane_enable),
    .s_plane_avail(s_plane_avail),
    .s_plane_down(s_plane_down),
    .s_link_down(s_link_down),
    .s_link_ecc_corr(s_link_ecc_corr),
    .s_link_ecc_uncorr(s_link_ecc_uncorr),
    .s_link_ecc_fatal(s_link_ecc_fatal)
);
