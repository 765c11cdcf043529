// Classes of the top-level testbench
`include "lpps_defs.vh"

package lpps_tb_pkg;

  localparam int NUM_PORTS = `LPPS_NUM_PORTS;
  localparam int NUM_PLANES = `LPPS_NUM_PLANES;
  localparam int NUM_CLASSES = `LPPS_NUM_CLASSES;
  localparam int NUM_GROUPS = `LPPS_NUM_GROUPS;
  localparam int IBUF_CELLS = `LPPS_IBUF_CELLS;
  localparam int EBUF_CELLS = `LPPS_EBUF_CELLS;
  localparam int LMAX = `LPPS_LMAX;
  localparam int SEQ_MOD = 4096;
  localparam int CELL_W = `LPPS_CELL_W;
  localparam int KEEP_W = `LPPS_KEEP_W;
  localparam int HDR_W = `LPPS_HDR_W;
  localparam int TUSER_IN_W = `LPPS_TUSER_IN_W;
  localparam int TUSER_OUT_W = `LPPS_TUSER_OUT_W;
  localparam int PORT_W = `LPPS_PORT_W;
  localparam int BEATS_PER_CELL = `LPPS_BEATS_PER_CELL;

  // Field masks and positions that change with the build
  localparam longint PORT_MASK = (longint'(1) << NUM_PORTS) - 1;
  localparam int PLANES_ALL = (1 << NUM_PLANES) - 1;
  localparam int TUI_RESERVED_LO = `LPPS_TUI_MCAST + 1 + `LPPS_GROUP_W;
  localparam int TUO_ERR_BIT = `LPPS_TUO_ERR;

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
`ifdef LPPS_TB_DIE
  localparam bit DIE_BUILD = 1;
`else
  localparam bit DIE_BUILD = 0;
`endif
`ifdef LPPS_NO_FLOWSTATS
  localparam bit HAS_FLOWSTATS = 0;
`else
  localparam bit HAS_FLOWSTATS = 1;
`endif

  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [KEEP_W-1:0] keep_t;

  // Packets of a class that may still start after its m_xoff rises
  localparam int XOFF_LATE_STARTS = 7;

  // Cells the egress may have read into its output buffer ahead of tready
  localparam int EGRESS_READ_AHEAD = 5;

  `include "lpps_tb_packet.svh"
  `include "lpps_tb_scoreboard.svh"
  `include "lpps_tb_source.svh"
  `include "lpps_tb_sink.svh"
  `include "lpps_tb_model.svh"
  `include "lpps_tb_env.svh"
  `include "lpps_tb_macro.svh"

endpackage
