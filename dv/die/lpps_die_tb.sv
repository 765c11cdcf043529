// Die-level testbench: the port die, four plane dies and a PHY model per lane and direction
`include "lpps_defs.vh"

module lpps_die_tb;
  import lpps_tb_pkg::*;

  localparam int LANES = NUM_PLANES * NUM_PORTS;
  localparam int BEAT_W = `LPPS_BEAT_W;
  localparam int SIDE_W = `LPPS_LINK_SIDE_W;
  localparam int LAT_MAX = `LPPS_LINK_LAT_MAX;
  localparam real HALF_PERIOD = 0.8335;

  // Directions of a lane
  localparam int TO_PLANE = 0;
  localparam int TO_PORT = 1;

  logic clk;
  logic rst_n;

  logic [NUM_PORTS-1:0] s_axis_tvalid;
  wire [NUM_PORTS-1:0] s_axis_tready;
  logic [NUM_PORTS*CELL_W-1:0] s_axis_tdata;
  logic [NUM_PORTS*KEEP_W-1:0] s_axis_tkeep;
  logic [NUM_PORTS-1:0] s_axis_tlast;
  logic [NUM_PORTS*TUSER_IN_W-1:0] s_axis_tuser;
  wire [NUM_PORTS*NUM_CLASSES-1:0] s_pause;

  wire [NUM_PORTS-1:0] m_axis_tvalid;
  logic [NUM_PORTS-1:0] m_axis_tready;
  wire [NUM_PORTS*CELL_W-1:0] m_axis_tdata;
  wire [NUM_PORTS*KEEP_W-1:0] m_axis_tkeep;
  wire [NUM_PORTS-1:0] m_axis_tlast;
  wire [NUM_PORTS*TUSER_OUT_W-1:0] m_axis_tuser;
  logic [NUM_PORTS*NUM_CLASSES-1:0] m_xoff;

  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [11:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;

  // Lanes of the port die, lane (p, i) at index p * NUM_PORTS + i
  wire [LANES-1:0] port_tx_valid;
  wire [LANES*BEAT_W-1:0] port_tx_data;
  wire [LANES*SIDE_W-1:0] port_tx_side;
  wire [LANES-1:0] port_tx_phy_up;
  wire [LANES-1:0] port_rx_phy_up;
  wire [LANES-1:0] port_rx_valid;
  wire [LANES*BEAT_W-1:0] port_rx_data;
  wire [LANES*SIDE_W-1:0] port_rx_side;

  // Plane dies
  logic [NUM_PLANES-1:0] plane_clk;
  logic [NUM_PLANES-1:0] plane_rst_n;
  logic [NUM_PLANES-1:0] plane_psel;
  logic [NUM_PLANES-1:0] plane_penable;
  logic [NUM_PLANES-1:0] plane_pwrite;
  logic [11:0] plane_paddr[NUM_PLANES];
  logic [31:0] plane_pwdata[NUM_PLANES];
  wire [31:0] plane_prdata[NUM_PLANES];
  wire [NUM_PLANES-1:0] plane_pready;
  wire [NUM_PLANES-1:0] plane_pslverr;
  wire [NUM_PLANES-1:0] plane_irq;

  // PHY controls, set by the tests
  int phy_latency[2][LANES];
  bit phy_up[2][LANES];
  real phy_error_rate[2][LANES];
  int phy_hit_requests[2][LANES];
  int phy_hits_done[2][LANES];
  int phy_burst_length[2][LANES];
  int phy_drop_requests[2][LANES];
  int phy_drop_from[2][LANES];
  int phy_drops_done[2][LANES];
  longint phy_rx_down_from[2][LANES];
  int phy_rx_down_length[2][LANES];
  longint phy_window_from[2][LANES];
  longint phy_window_to[2][LANES];
  longint phy_rx_cycle[2][LANES];
  int phy_window_hits[2][LANES];
  longint phy_frames[2][LANES];
  longint phy_cell_frames[2][LANES];
  longint phy_flipped[2][LANES];

  // Frames sent with a poisoned CRC for a late crosspoint error, by lane
  longint poisoned_frames[2][LANES];

  // Resets of the plane dies: with the port die, or held by a test
  bit plane_follow_port = 1;
  bit plane_hold[NUM_PLANES];
  real plane_phase[NUM_PLANES];

  lpps_env env;
  event ticked;

  `include "lpps_die_host.svh"
  `include "lpps_die_setup.svh"

lpps_port_die dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .s_pause      (s_pause),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_xoff       (m_xoff),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (3'b000),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq),
      .m_tx_valid   (port_tx_valid),
      .m_tx_data    (port_tx_data),
      .m_tx_side    (port_tx_side),
      .s_tx_phy_up  (port_tx_phy_up),
      .s_rx_phy_up  (port_rx_phy_up),
      .s_rx_valid   (port_rx_valid),
      .s_rx_data    (port_rx_data),
      .s_rx_side    (port_rx_side)
  );

  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_plane
    wire [NUM_PORTS-1:0] rx_phy_up;
    wire [NUM_PORTS-1:0] rx_valid;
    wire [NUM_PORTS*BEAT_W-1:0] rx_data;
    wire [NUM_PORTS*SIDE_W-1:0] rx_side;
    wire [NUM_PORTS-1:0] tx_phy_up;
    wire [NUM_PORTS-1:0] tx_valid;
    wire [NUM_PORTS*BEAT_W-1:0] tx_data;
    wire [NUM_PORTS*SIDE_W-1:0] tx_side;

    lpps_plane_die #(
        .NUM_PORTS  (NUM_PORTS),
        .PLANE_INDEX(p)
    ) u_die (
        .clk          (plane_clk[p]),
        .rst_n        (plane_rst_n[p]),
        .s_apb_psel   (plane_psel[p]),
        .s_apb_penable(plane_penable[p]),
        .s_apb_pwrite (plane_pwrite[p]),
        .s_apb_paddr  (plane_paddr[p]),
        .s_apb_pwdata (plane_pwdata[p]),
        .s_apb_pstrb  (4'hF),
        .s_apb_pprot  (3'b000),
        .s_apb_prdata (plane_prdata[p]),
        .s_apb_pready (plane_pready[p]),
        .s_apb_pslverr(plane_pslverr[p]),
        .irq          (plane_irq[p]),
        .s_rx_phy_up  (rx_phy_up),
        .s_rx_valid   (rx_valid),
        .s_rx_data    (rx_data),
        .s_rx_side    (rx_side),
        .s_tx_phy_up  (tx_phy_up),
        .m_tx_valid   (tx_valid),
        .m_tx_data    (tx_data),
        .m_tx_side    (tx_side)
    );

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_lane
      localparam int L = p * NUM_PORTS + i;

      lpps_die_phy #(
          .BEAT_W (BEAT_W),
          .SIDE_W (SIDE_W),
          .LAT_MAX(LAT_MAX),
          .SALT   (2 * L + 1)
      ) u_to_plane (
          .tx_clk          (clk),
          .tx_valid        (port_tx_valid[L]),
          .tx_data         (port_tx_data[L*BEAT_W+:BEAT_W]),
          .tx_side         (port_tx_side[L*SIDE_W+:SIDE_W]),
          .tx_phy_up       (port_tx_phy_up[L]),
          .rx_clk          (plane_clk[p]),
          .rx_valid        (rx_valid[i]),
          .rx_data         (rx_data[i*BEAT_W+:BEAT_W]),
          .rx_side         (rx_side[i*SIDE_W+:SIDE_W]),
          .rx_phy_up       (rx_phy_up[i]),
          .latency         (phy_latency[TO_PLANE][L]),
          .up              (phy_up[TO_PLANE][L]),
          .frame_error_rate(phy_error_rate[TO_PLANE][L]),
          .hit_requests    (phy_hit_requests[TO_PLANE][L]),
          .burst_length    (phy_burst_length[TO_PLANE][L]),
          .drop_requests   (phy_drop_requests[TO_PLANE][L]),
          .drop_from       (phy_drop_from[TO_PLANE][L]),
          .rx_down_from    (phy_rx_down_from[TO_PLANE][L]),
          .rx_down_length  (phy_rx_down_length[TO_PLANE][L]),
          .window_from     (phy_window_from[TO_PLANE][L]),
          .window_to       (phy_window_to[TO_PLANE][L]),
          .rx_cycle        (phy_rx_cycle[TO_PLANE][L]),
          .window_hits     (phy_window_hits[TO_PLANE][L]),
          .hits_done       (phy_hits_done[TO_PLANE][L]),
          .drops_done      (phy_drops_done[TO_PLANE][L]),
          .frames          (phy_frames[TO_PLANE][L]),
          .cell_frames     (phy_cell_frames[TO_PLANE][L]),
          .flipped_frames  (phy_flipped[TO_PLANE][L])
      );

      lpps_die_phy #(
          .BEAT_W (BEAT_W),
          .SIDE_W (SIDE_W),
          .LAT_MAX(LAT_MAX),
          .SALT   (2 * L + 2)
      ) u_to_port (
          .tx_clk          (plane_clk[p]),
          .tx_valid        (tx_valid[i]),
          .tx_data         (tx_data[i*BEAT_W+:BEAT_W]),
          .tx_side         (tx_side[i*SIDE_W+:SIDE_W]),
          .tx_phy_up       (tx_phy_up[i]),
          .rx_clk          (clk),
          .rx_valid        (port_rx_valid[L]),
          .rx_data         (port_rx_data[L*BEAT_W+:BEAT_W]),
          .rx_side         (port_rx_side[L*SIDE_W+:SIDE_W]),
          .rx_phy_up       (port_rx_phy_up[L]),
          .latency         (phy_latency[TO_PORT][L]),
          .up              (phy_up[TO_PORT][L]),
          .frame_error_rate(phy_error_rate[TO_PORT][L]),
          .hit_requests    (phy_hit_requests[TO_PORT][L]),
          .burst_length    (phy_burst_length[TO_PORT][L]),
          .drop_requests   (phy_drop_requests[TO_PORT][L]),
          .drop_from       (phy_drop_from[TO_PORT][L]),
          .rx_down_from    (phy_rx_down_from[TO_PORT][L]),
          .rx_down_length  (phy_rx_down_length[TO_PORT][L]),
          .window_from     (phy_window_from[TO_PORT][L]),
          .window_to       (phy_window_to[TO_PORT][L]),
          .rx_cycle        (phy_rx_cycle[TO_PORT][L]),
          .window_hits     (phy_window_hits[TO_PORT][L]),
          .hits_done       (phy_hits_done[TO_PORT][L]),
          .drops_done      (phy_drops_done[TO_PORT][L]),
          .frames          (phy_frames[TO_PORT][L]),
          .cell_frames     (phy_cell_frames[TO_PORT][L]),
          .flipped_frames  (phy_flipped[TO_PORT][L])
      );
    end

    // Clock at the port die's frequency with its own phase
    initial begin
      plane_clk[p] = 1'b0;
      #(clock_phase(p));
      forever #HALF_PERIOD plane_clk[p] = ~plane_clk[p];
    end

    // A plane die in reset keeps its lanes quiet and irq low
    always @(posedge plane_clk[p]) begin
      if (plane_rst_n[p] === 1'b0 && (tx_valid !== '0 || plane_irq[p] !== 1'b0))
        $error("plane die %0d: lane valid %b or irq %b in reset", p, tx_valid, plane_irq[p]);
    end

    always @(posedge plane_clk[p]) begin
      plane_rst_n[p] <= !(plane_hold[p] || (plane_follow_port && rst_n !== 1'b1));
      plane_host[p].step(plane_rst_n[p], !(plane_hold[p] || (plane_follow_port && rst_n !== 1'b1)),
                         plane_prdata[p], plane_pready[p], plane_pslverr[p]);
      plane_psel[p] <= plane_host[p].psel;
      plane_penable[p] <= plane_host[p].penable;
      plane_pwrite[p] <= plane_host[p].pwrite;
      plane_paddr[p] <= plane_host[p].paddr;
      plane_pwdata[p] <= plane_host[p].pwdata;
    end
  end

  // Port die clock of 600 MHz, with the 1 ns / 1 ps timescale of the simulator command
  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    s_axis_tvalid = '0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = '0;
    s_axis_tuser = '0;
    m_axis_tready = '0;
    m_xoff = '0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    plane_rst_n = '0;
    plane_psel = '0;
    plane_penable = '0;
    plane_pwrite = '0;
    foreach (plane_paddr[p]) begin
      plane_paddr[p]  = '0;
      plane_pwdata[p] = '0;
    end
  end

  lpps_tb_idle u_idle ();

  // Observation points inside the port die
`ifndef LPPS_DIE_TB_CORE
  `define LPPS_DIE_TB_CORE dut.u_port_side
`endif
`ifndef LPPS_DIE_TB_ENABLE
  `define LPPS_DIE_TB_ENABLE dut.u_port_side.u_csr.cfg_plane_enable
`endif
  `define LPPS_TB_CORE(name) `LPPS_DIE_TB_CORE.name

  // The port die in reset keeps its lanes quiet
  always @(posedge clk) begin
    if (rst_n === 1'b0 && port_tx_valid !== '0)
      $error("port die: lane valid %b in reset", port_tx_valid);
  end

  // Sample at the edge, then drive the next cycle
  always @(posedge clk) begin
    if (env != null) begin
      env.rst_now = rst_n;
      env.s_tready = s_axis_tready;
      env.s_pause = s_pause;
      env.m_tvalid = m_axis_tvalid;
      env.m_tdata = m_axis_tdata;
      env.m_tkeep = m_axis_tkeep;
      env.m_tlast = m_axis_tlast;
      env.m_tuser = m_axis_tuser;
      env.prdata = s_apb_prdata;
      env.pready = s_apb_pready;
      env.pslverr = s_apb_pslverr;
      env.irq = irq;
      env.disp_req_valid = `LPPS_TB_CORE(disp_req_valid);
      env.disp_req_ready = `LPPS_TB_CORE(disp_req_ready);
      env.disp_res_valid = `LPPS_TB_CORE(disp_res_valid);
      env.disp_res_plane = `LPPS_TB_CORE(disp_res_plane);
      env.disp_res_dest = `LPPS_TB_CORE(disp_res_dest);
      env.disp_res_class = `LPPS_TB_CORE(disp_res_class);
      env.disp_res_seq = `LPPS_TB_CORE(disp_res_seq);
      env.pin_valid = `LPPS_TB_CORE(pin_valid);
      env.pin_sop = `LPPS_TB_CORE(pin_sop);
      env.pin_hdr = `LPPS_TB_CORE(pin_hdr);
      env.plane_enable = `LPPS_DIE_TB_ENABLE;

      env.tick();
      die_tick();

      rst_n <= env.rst_next;
      for (int i = 0; i < NUM_PORTS; i++) begin
        s_axis_tvalid[i] <= env.source[i].valid;
        s_axis_tdata[i*CELL_W+:CELL_W] <= env.source[i].data;
        s_axis_tkeep[i*KEEP_W+:KEEP_W] <= env.source[i].keep;
        s_axis_tlast[i] <= env.source[i].last;
        s_axis_tuser[i*TUSER_IN_W+:TUSER_IN_W] <= env.source[i].user;
      end
      m_axis_tready <= env.m_tready_next;
      m_xoff <= env.m_xoff_next;
      s_apb_psel <= env.psel;
      s_apb_penable <= env.penable;
      s_apb_pwrite <= env.pwrite;
      s_apb_paddr <= env.paddr;
      s_apb_pwdata <= env.pwdata;
      s_apb_pstrb <= env.pstrb;
      ->ticked;
    end
  end

  `include "lpps_tb_tests.svh"
  `include "lpps_tb_tests_errors.svh"
  `include "lpps_tb_tests_cover.svh"
  `include "lpps_tb_tests_egress.svh"
  `include "lpps_die_frames.svh"
  `include "lpps_die_tests.svh"
  `include "lpps_die_tests_ecc.svh"
  `include "lpps_die_tests_quiet.svh"

  `undef LPPS_TB_CORE

endmodule
