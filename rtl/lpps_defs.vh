// Lifford-PPS shared definitions
`ifndef LPPS_DEFS_VH
`define LPPS_DEFS_VH

// Build size. LPPS_32 selects the 32-port, eight-plane family and
// LPPS_LAYOUT the 4-port layout build of either family.
`ifdef LPPS_LAYOUT
`define LPPS_NUM_PORTS 4
`define LPPS_IBUF_CELLS 256
`define LPPS_EBUF_CELLS 256
`define LPPS_LMAX 48
`elsif LPPS_32
`define LPPS_NUM_PORTS 32
`define LPPS_IBUF_CELLS 2048
`define LPPS_EBUF_CELLS 2048
`define LPPS_LMAX 144
`else
`define LPPS_NUM_PORTS 16
`define LPPS_IBUF_CELLS 2048
`define LPPS_EBUF_CELLS 2048
`define LPPS_LMAX 144
`endif

`ifdef LPPS_32
`define LPPS_NUM_PLANES 8
`else
`define LPPS_NUM_PLANES 4
`endif
`define LPPS_NUM_CLASSES 4
`define LPPS_NUM_GROUPS 64

// Build switches: LPPS_NO_MCAST, LPPS_NO_DRAIN, LPPS_NO_FLOWSTATS.
// Each removes its feature when defined.

// Widths. A plane port carries a cell in BEATS_PER_CELL beats of BEAT_W
// bits, one cell per slot of BEATS_PER_CELL cycles.
`define LPPS_CELL_W 512
`define LPPS_KEEP_W 64
`define LPPS_CLASS_W 2
`define LPPS_GROUP_W 6
`define LPPS_LEN_W 8
`define LPPS_BCNT_W 6
`define LPPS_SEQ_W 12
`define LPPS_SEQ_HALF 2048
`define LPPS_REQ_FIFO_DEPTH 4

`ifdef LPPS_32
`define LPPS_BEAT_W 64
`define LPPS_BEATS_PER_CELL 8
`define LPPS_PORT_W 5
`define LPPS_PLANE_W 3
`define LPPS_PHASE_W 3
`else
`define LPPS_BEAT_W 128
`define LPPS_BEATS_PER_CELL 4
`define LPPS_PORT_W 4
`define LPPS_PLANE_W 2
`define LPPS_PHASE_W 2
`endif

// Ingress TUSER, first beat
`define LPPS_TUSER_IN_W 24
`ifdef LPPS_32
`define LPPS_TUI_DEST 4:0
`define LPPS_TUI_CLASS 6:5
`define LPPS_TUI_LEN 14:7
`define LPPS_TUI_MCAST 15
`define LPPS_TUI_GROUP 21:16
`else
`define LPPS_TUI_DEST 3:0
`define LPPS_TUI_CLASS 5:4
`define LPPS_TUI_LEN 13:6
`define LPPS_TUI_MCAST 14
`define LPPS_TUI_GROUP 20:15
`endif

// Egress TUSER, every beat; error on the TLAST beat only
`define LPPS_TUSER_OUT_W 8
`ifdef LPPS_32
`define LPPS_TUO_SRC 4:0
`define LPPS_TUO_CLASS 6:5
`define LPPS_TUO_ERR 7
`else
`define LPPS_TUO_SRC 3:0
`define LPPS_TUO_CLASS 5:4
`define LPPS_TUO_ERR 6
`endif

// Cell header, carried beside beat 0 of every cell on a plane port
`ifdef LPPS_32
`define LPPS_HDR_W 41
`define LPPS_HDR_DEST 4:0
`define LPPS_HDR_SRC 9:5
`define LPPS_HDR_CLASS 11:10
`define LPPS_HDR_SEQ 23:12
`define LPPS_HDR_FIRST 24
`define LPPS_HDR_LAST 25
`define LPPS_HDR_LEN 33:26
`define LPPS_HDR_BCNT 39:34
`define LPPS_HDR_ERR 40
`else
`define LPPS_HDR_W 39
`define LPPS_HDR_DEST 3:0
`define LPPS_HDR_SRC 7:4
`define LPPS_HDR_CLASS 9:8
`define LPPS_HDR_SEQ 21:10
`define LPPS_HDR_FIRST 22
`define LPPS_HDR_LAST 23
`define LPPS_HDR_LEN 31:24
`define LPPS_HDR_BCNT 37:32
`define LPPS_HDR_ERR 38
`endif

// SECDED check bits
`define LPPS_CELL_ECC_W 11
`define LPPS_CELL_CODE_W 523

// Configuration fields
`define LPPS_WEIGHT_W 16
`define LPPS_ALPHA_W 3
`define LPPS_CNT_W 12

// Memory error reports
`define LPPS_ERR_KIND_W 2
`define LPPS_ERR_CELL_CORR 2'd0
`define LPPS_ERR_CELL_UNCORR 2'd1
`define LPPS_ERR_TABLE_CORR 2'd2
`define LPPS_ERR_TABLE_UNCORR 2'd3
`define LPPS_ERR_ADDR_W 12
`define LPPS_ERR_SYN_W 11

// Side tables named in the error log, 0 for a cell store
`define LPPS_ERR_TABLE_W 4
`define LPPS_TABLE_NONE 4'd0
`define LPPS_TABLE_CELL_LINK 4'd1
`define LPPS_TABLE_READ_COUNT 4'd2
`define LPPS_TABLE_FREE_RING 4'd3
`define LPPS_TABLE_FLOW_LINK 4'd4
`define LPPS_TABLE_VOQ_LINK 4'd5
`define LPPS_TABLE_OFFER 4'd6
`define LPPS_TABLE_CONTEXT 4'd8
`define LPPS_TABLE_EGRESS_LINK 4'd9
`define LPPS_TABLE_EGRESS_FREE 4'd10
`define LPPS_TABLE_PACKET_LINK 4'd11

// Flow statistics
`define LPPS_STAT_PKTS_W 32
`define LPPS_STAT_BYTES_W 48

// Die build: die-to-die link
`define LPPS_LINK_LAT_MAX 8
`define LPPS_LINK_SIDE_W 40
`define LPPS_LINK_FLITS 4
`define LPPS_LINK_FRAME_SIDE_W 160
`define LPPS_LINK_SEQ_W 8
`define LPPS_LINK_DEPTH 16
`define LPPS_LINK_TIMER 64
`define LPPS_LINK_REPLAY_LIMIT 4

// Link frame sideband, flit f carries bits [f*40 +: 40]
`define LPPS_LF_TYPE 1:0
`define LPPS_LF_SEEN 2
`define LPPS_LF_ACK 10:3
`define LPPS_LF_NAK 11
`define LPPS_LF_EMPTY 12
`define LPPS_LF_SEQ 21:14
`define LPPS_LF_HDR 60:22
`define LPPS_LF_TAKE 124:61
`define LPPS_LF_CRC 159:128

`define LPPS_LINK_TYPE_W 2
`define LPPS_LINK_IDLE 2'd0
`define LPPS_LINK_CELL 2'd1
`define LPPS_LINK_INIT 2'd2

// Lane state, kept by the receiver of each lane pair
`define LPPS_LANE_STATE_W 2
`define LPPS_LANE_DOWN 2'd0
`define LPPS_LANE_SEEN 2'd1
`define LPPS_LANE_UP 2'd2

// Crosspoint depth and the take counts that travel on the link
`define LPPS_XP_CELLS_SINGLE 2
`define LPPS_XP_CELLS_DIE 11
`define LPPS_XP_COUNT_W 4
`define LPPS_LINK_TAKE_W 64

`endif
