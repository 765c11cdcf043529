// Top-level testbench of lpps_top; the test is chosen with +TEST=name
`include "lpps_defs.vh"

module lpps_tb;
  import lpps_tb_pkg::*;

  localparam int PLANE_W = `LPPS_PLANE_W;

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

  lpps_top dut (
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
      .irq          (irq)
  );

  // Clock of 600 MHz, with the 1 ns / 1 ps timescale of the simulator command
  initial begin
    clk = 1'b0;
    forever #0.8335 clk = ~clk;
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
  end

  // Observation points inside the core
`ifdef LPPS_NETLIST
  // Synthesis keeps the units apart with their ports but renames the nets between them, so
  // the netlist run reads the ports of the dispatchers and planes. Their escaped instance
  // names cannot be indexed, so the two macros below name the four instances of the layout
  // build.
  `define LPPS_TB_DISP(port) \
    {dut.\u_port_side.g_in[3].u_disp .port, dut.\u_port_side.g_in[2].u_disp .port, \
     dut.\u_port_side.g_in[1].u_disp .port, dut.\u_port_side.g_in[0].u_disp .port}
  `define LPPS_TB_PLANE(port) \
    {dut.\g_plane[3].u_plane .port, dut.\g_plane[2].u_plane .port, \
     dut.\g_plane[1].u_plane .port, dut.\g_plane[0].u_plane .port}

  wire [NUM_PORTS-1:0] core_disp_req_valid = `LPPS_TB_DISP(s_req_valid);
  wire [NUM_PORTS-1:0] core_disp_req_ready = `LPPS_TB_DISP(s_req_ready);
  wire [NUM_PORTS-1:0] core_disp_res_valid = `LPPS_TB_DISP(m_res_valid);
  wire [NUM_PORTS*`LPPS_PLANE_W-1:0] core_disp_res_plane = `LPPS_TB_DISP(m_res_plane);
  wire [NUM_PORTS*`LPPS_PORT_W-1:0] core_disp_res_dest = `LPPS_TB_DISP(m_res_dest);
  wire [NUM_PORTS*`LPPS_CLASS_W-1:0] core_disp_res_class = `LPPS_TB_DISP(m_res_class);
  wire [NUM_PORTS*`LPPS_SEQ_W-1:0] core_disp_res_seq = `LPPS_TB_DISP(m_res_seq);
  wire [NUM_PLANES*NUM_PORTS-1:0] core_pin_valid = `LPPS_TB_PLANE(s_valid);
  wire [NUM_PLANES*NUM_PORTS-1:0] core_pin_sop = `LPPS_TB_PLANE(s_sop);
  wire [NUM_PLANES*NUM_PORTS*HDR_W-1:0] core_pin_hdr = `LPPS_TB_PLANE(s_hdr);

  `undef LPPS_TB_DISP
  `undef LPPS_TB_PLANE

  // An elaboration check rather than an initial block, which would shift the random seeds of
  // the test's own processes and change its stimulus against the RTL run.
  if (NUM_PORTS != 4 || NUM_PLANES != 4) begin : g_netlist_size
    $fatal(1, "the netlist run reads the observation points of the layout build only");
  end

  `define LPPS_TB_CORE(name) core_``name
`else
  `define LPPS_TB_CORE(name) dut.u_port_side.name
`endif

  lpps_tb_idle u_idle ();

  lpps_env env;
  event ticked;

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

      env.tick();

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

  `undef LPPS_TB_CORE

endmodule
