// Register model for the CSR testbench
`include "lpps_defs.vh"

package lpps_csr_tb_pkg;

  localparam int PW = `LPPS_PORT_W;
  localparam int NK = `LPPS_NUM_PLANES;

  // Register addresses
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] BUILD = 12'h004;
  localparam bit [11:0] LIMITS = 12'h008;
  localparam bit [11:0] PLANE_EN = 12'h010;
  localparam bit [11:0] PLANE_STATUS = 12'h014;
  localparam bit [11:0] CLASS_CFG = 12'h020;
  localparam bit [11:0] ISCH_WEIGHT = 12'h030;
  localparam bit [11:0] RESEQ_WEIGHT = 12'h040;
  localparam bit [11:0] POOL_MIN = 12'h050;
  localparam bit [11:0] INT_STATUS = 12'h060;
  localparam bit [11:0] INT_ENABLE = 12'h064;
  localparam bit [11:0] ECC_CORR_COUNT = 12'h070;
  localparam bit [11:0] ECC_UNCORR_COUNT = 12'h074;
  localparam bit [11:0] ERRLOG0 = 12'h080;
  localparam bit [11:0] ERRLOG1 = 12'h084;
  localparam bit [11:0] POOL_CAP = 12'h090;
  localparam bit [11:0] DROP_COUNT = (PW > 4) ? 12'h600 : 12'h100;
  localparam bit [11:0] MALFORMED_COUNT = 12'h200;
  localparam bit [11:0] LENERR_COUNT = 12'h200 + 12'(4 << PW);
  localparam bit [11:0] FLOW_SEL = 12'h300;
  localparam bit [11:0] FLOW_STATUS = 12'h304;
  localparam bit [11:0] FLOW_PKTS = 12'h308;
  localparam bit [11:0] FLOW_BYTES_LO = 12'h30C;
  localparam bit [11:0] FLOW_BYTES_HI = 12'h310;
  localparam bit [11:0] MCAST_GROUP = 12'h400;

  // Link registers of the port die, one word per plane
  localparam bit [11:0] LANE_UP = 12'h500;
  localparam bit [11:0] LANE_DOWN = 12'h510;
  localparam bit [11:0] CRC_ERR_COUNT = 12'h520;
  localparam bit [11:0] NAK_COUNT = 12'h530;
  localparam bit [11:0] REPLAY_COUNT = 12'h540;
  localparam bit [11:0] DOWN_COUNT = 12'h550;

  localparam int NUM_GROUPS = `LPPS_NUM_GROUPS;

  // Error log table code of the resequencer links
  localparam bit [3:0] TABLE_PACKET_LINK = 4'd11;

  // Interrupt bits
  localparam int INT_LENERR = 0;
  localparam int INT_MALFORMED = 1;
  localparam int INT_ECC_CORR = 2;
  localparam int INT_ECC_UNCORR = 3;
  localparam int INT_FATAL = 4;
  localparam int INT_DRAINED = 5;
  localparam int INT_LINK_DOWN = 6;
  localparam int INT_LINKS_UP = 7;

  // Link counters of a plane
  localparam int LINK_CRC = 0;
  localparam int LINK_NAK = 1;
  localparam int LINK_REPLAY = 2;
  localparam int LINK_DOWN = 3;

  typedef enum {
    KIND_NONE,
    KIND_RO,
    KIND_RW,
    KIND_W1C,
    KIND_RC
  } access_kind_e;

  // Inputs of the register block in one cycle, apart from APB
  class csr_cycle;
    int num_ports;
    bit [31:0] drop_valid;
    bit [1:0] drop_class[];
    bit [31:0] malformed;
    bit [31:0] lenerr;

    // Memory error reports: [0] cell, [1] table, per buffer
    bit [1:0] ibuf_corr[];
    bit [1:0] ibuf_uncorr[];
    bit [1:0] ebuf_corr[];
    bit [1:0] ebuf_uncorr[];
    bit ibuf_log_valid[];
    bit ebuf_log_valid[];
    bit [1:0] ibuf_log_kind[];
    bit [1:0] ebuf_log_kind[];
    bit [11:0] ibuf_log_addr[];
    bit [11:0] ebuf_log_addr[];
    bit [10:0] ibuf_log_syndrome[];
    bit [10:0] ebuf_log_syndrome[];
    bit [3:0] ibuf_log_table[];
    bit [3:0] ebuf_log_table[];

    // Resequencer link table: one corrected and one uncorrectable strobe per output
    bit eseq_corr[];
    bit eseq_uncorr[];
    bit eseq_log_valid[];
    bit [11:0] eseq_log_addr[];
    bit [10:0] eseq_log_syndrome[];

    // Drain inputs, by port and plane
    bit [NK-1:0] disp_busy[];
    bit [NK-1:0] ibuf_busy[];
    bit [NK-1:0] reasm_busy[];
    bit [NK-1:0] plane_empty;

    // Lanes of the port die, by plane: lane state, strobes and replay
    // buffer errors, one bit per port
    bit [NK-1:0] plane_avail;
    bit [NK-1:0] plane_down;
    bit [31:0] lane_up[NK];
    bit [31:0] link_down[NK];
    bit [31:0] link_crc[NK];
    bit [31:0] link_nak[NK];
    bit [31:0] link_replay[NK];
    bit [31:0] link_corr[NK];
    bit [31:0] link_uncorr[NK];
    bit [31:0] link_fatal[NK];

    // Filled in by the model: a down of a plane in use, and a plane whose
    // lanes all came up
    bit fatal_down;
    bit links_up;

    function new(int num_ports);
      this.num_ports = num_ports;
      drop_class = new[num_ports];
      ibuf_corr = new[num_ports];
      ibuf_uncorr = new[num_ports];
      ebuf_corr = new[num_ports];
      ebuf_uncorr = new[num_ports];
      ibuf_log_valid = new[num_ports];
      ebuf_log_valid = new[num_ports];
      ibuf_log_kind = new[num_ports];
      ebuf_log_kind = new[num_ports];
      ibuf_log_addr = new[num_ports];
      ebuf_log_addr = new[num_ports];
      ibuf_log_syndrome = new[num_ports];
      ebuf_log_syndrome = new[num_ports];
      ibuf_log_table = new[num_ports];
      ebuf_log_table = new[num_ports];
      eseq_corr = new[num_ports];
      eseq_uncorr = new[num_ports];
      eseq_log_valid = new[num_ports];
      eseq_log_addr = new[num_ports];
      eseq_log_syndrome = new[num_ports];
      disp_busy = new[num_ports];
      ibuf_busy = new[num_ports];
      reasm_busy = new[num_ports];
      clear();
    endfunction

    function void clear();
      drop_valid = 0;
      malformed = 0;
      lenerr = 0;
      plane_empty = '1;
      plane_avail = 0;
      plane_down = 0;
      fatal_down = 0;
      links_up = 0;
      for (int plane = 0; plane < NK; plane++) begin
        lane_up[plane] = 0;
        link_down[plane] = 0;
        link_crc[plane] = 0;
        link_nak[plane] = 0;
        link_replay[plane] = 0;
        link_corr[plane] = 0;
        link_uncorr[plane] = 0;
        link_fatal[plane] = 0;
      end
      for (int port = 0; port < num_ports; port++) begin
        drop_class[port] = 0;
        ibuf_corr[port] = 0;
        ibuf_uncorr[port] = 0;
        ebuf_corr[port] = 0;
        ebuf_uncorr[port] = 0;
        ibuf_log_valid[port] = 0;
        ebuf_log_valid[port] = 0;
        ibuf_log_kind[port] = 0;
        ebuf_log_kind[port] = 0;
        ibuf_log_addr[port] = 0;
        ebuf_log_addr[port] = 0;
        ibuf_log_syndrome[port] = 0;
        ebuf_log_syndrome[port] = 0;
        ibuf_log_table[port] = 0;
        ebuf_log_table[port] = 0;
        eseq_corr[port] = 0;
        eseq_uncorr[port] = 0;
        eseq_log_valid[port] = 0;
        eseq_log_addr[port] = 0;
        eseq_log_syndrome[port] = 0;
        disp_busy[port] = 0;
        ibuf_busy[port] = 0;
        reasm_busy[port] = 0;
      end
    endfunction

    // Counter events, memory errors and busy flags, each at its own rate in percent
    function void randomize_inputs(int event_percent, int ecc_percent, int busy_percent);
      for (int port = 0; port < num_ports; port++) begin
        drop_valid[port] = $urandom_range(99) < event_percent;
        drop_class[port] = 2'($urandom_range(3));
        malformed[port] = $urandom_range(99) < event_percent / 2;
        lenerr[port] = $urandom_range(99) < event_percent / 2;
        for (int kind = 0; kind < 2; kind++) begin
          ibuf_corr[port][kind]   = $urandom_range(999) < 10 * ecc_percent;
          ibuf_uncorr[port][kind] = $urandom_range(999) < 3 * ecc_percent;
          ebuf_corr[port][kind]   = $urandom_range(999) < 10 * ecc_percent;
          ebuf_uncorr[port][kind] = $urandom_range(999) < 3 * ecc_percent;
        end
        ibuf_log_valid[port] = (ibuf_corr[port] | ibuf_uncorr[port]) != 0;
        ebuf_log_valid[port] = (ebuf_corr[port] | ebuf_uncorr[port]) != 0;
        ibuf_log_kind[port] = 2'($urandom());
        ebuf_log_kind[port] = 2'($urandom());
        ibuf_log_addr[port] = 12'($urandom());
        ebuf_log_addr[port] = 12'($urandom());
        ibuf_log_syndrome[port] = 11'($urandom());
        ebuf_log_syndrome[port] = 11'($urandom());
        ibuf_log_table[port] = 4'($urandom());
        ebuf_log_table[port] = 4'($urandom());
        eseq_uncorr[port] = $urandom_range(999) < 3 * ecc_percent;
        eseq_corr[port] = !eseq_uncorr[port] && $urandom_range(999) < 10 * ecc_percent;
        eseq_log_valid[port] = eseq_corr[port] || eseq_uncorr[port];
        eseq_log_addr[port] = 12'($urandom());
        eseq_log_syndrome[port] = 11'($urandom());
        for (int plane = 0; plane < NK; plane++) begin
          disp_busy[port][plane]  = $urandom_range(999) < 10 * busy_percent / num_ports;
          ibuf_busy[port][plane]  = $urandom_range(999) < 10 * busy_percent / num_ports;
          reasm_busy[port][plane] = $urandom_range(999) < 10 * busy_percent / num_ports;
        end
      end
      for (int plane = 0; plane < NK; plane++) begin
        plane_empty[plane] = $urandom_range(99) >= busy_percent;
      end
    endfunction

    // Link strobes of every lane, each at its rate in percent
    function void randomize_link(int link_percent, int ecc_percent);
      for (int plane = 0; plane < NK; plane++) begin
        for (int port = 0; port < num_ports; port++) begin
          link_crc[plane][port] = $urandom_range(99) < link_percent;
          link_nak[plane][port] = $urandom_range(99) < link_percent;
          link_replay[plane][port] = $urandom_range(99) < link_percent;
          link_corr[plane][port] = $urandom_range(999) < 10 * ecc_percent;
          link_uncorr[plane][port] = $urandom_range(999) < 3 * ecc_percent;
          link_fatal[plane][port] = $urandom_range(999) < ecc_percent;
        end
      end
    endfunction
  endclass

  // One build of the register block, as the register table describes it
  class csr_model;
    int num_ports;
    int num_planes;
    int lmax;
    int ibuf_cells;
    int ebuf_cells;
    bit has_mcast;
    bit has_drain;
    bit has_flowstats;
    bit die_build;

    bit [NK-1:0] plane_enable;
    bit lossless[4];
    bit [2:0] alpha[4];
    bit [11:0] headroom[4];
    bit [15:0] isch_weight[4];
    bit [15:0] reseq_weight[4];
    bit [11:0] pool_min[4];
    bit [11:0] pool_cap[4];
    bit [7:0] int_status;
    bit [7:0] int_enable;
    bit [31:0] drop_count[][4];
    bit [31:0] malformed_count[];
    bit [31:0] lenerr_count[];

    // Memory errors
    bit [31:0] ecc_corr_count;
    bit [31:0] ecc_uncorr_count;
    bit log_valid;
    bit [1:0] log_kind;
    bit log_egress;
    bit [PW-1:0] log_port;
    bit [11:0] log_addr;
    bit [10:0] log_syndrome;
    bit [3:0] log_table;

    // Memory error reports are registered on their way in, so they count
    // one cycle after their strobes
    csr_cycle ecc_staged;

    // Drain: PLANE_EN as it was at the start of the cycle, and how many
    // cycles in a row up to the last one each enable has been low
    bit [NK-1:0] plane_enable_before;
    int enable_low_cycles[NK];
    bit [NK-1:0] drained;

    // Flow statistics: the select, a fetch in its two stages, the snapshot
    bit [2*PW+1:0] flow_sel;
    bit flow_written;
    bit [1:0] fetch_stage;
    bit [31:0] flow_pkts;
    bit [47:0] flow_bytes;

    bit [31:0] mcast_group[NUM_GROUPS];

    // Port die. The effective enable of each plane, planes waiting for their
    // lanes to be seen down after a down, planes in use, and the lane inputs
    // of the cycle before. Link strobes reach the registers two cycles later
    // than the memory errors of the core, from the third cycle after them.
    bit [NK-1:0] effective_enable;
    bit [NK-1:0] waiting;
    bit [NK-1:0] in_use;
    bit [NK-1:0] avail_before;
    bit [31:0] lane_up_before[NK];
    bit [31:0] lane_down[NK];
    bit [31:0] link_count[NK][4];
    csr_cycle link_staged[2];

    function new(int num_ports, int lmax, int ibuf_cells, int ebuf_cells, bit has_mcast,
                 bit has_drain, bit has_flowstats, bit die_build);
      this.num_ports = num_ports;
      this.num_planes = NK;
      this.lmax = lmax;
      this.ibuf_cells = ibuf_cells;
      this.ebuf_cells = ebuf_cells;
      this.has_mcast = has_mcast;
      this.has_drain = has_drain;
      this.has_flowstats = has_flowstats;
      this.die_build = die_build;
      drop_count = new[num_ports];
      malformed_count = new[num_ports];
      lenerr_count = new[num_ports];
      reset();
    endfunction

    function void reset();
      plane_enable = '1;
      plane_enable_before = '1;
      for (int c = 0; c < 4; c++) begin
        lossless[c] = 0;
        alpha[c] = 4;
        headroom[c] = 12'(2 * lmax);
        isch_weight[c] = 16'(lmax);
        reseq_weight[c] = 16'(lmax);
        pool_min[c] = 12'(lmax);
        pool_cap[c] = 12'(ebuf_cells - 3 * lmax);
      end
      foreach (enable_low_cycles[plane]) enable_low_cycles[plane] = 0;
      int_status = 0;
      int_enable = die_build ? 8'h7B : 8'h3B;
      effective_enable = 0;
      waiting = 0;
      in_use = 0;
      avail_before = 0;
      for (int plane = 0; plane < NK; plane++) begin
        lane_up_before[plane] = 0;
        lane_down[plane] = 0;
        for (int kind = 0; kind < 4; kind++) link_count[plane][kind] = 0;
      end
      link_staged[0] = null;
      link_staged[1] = null;
      for (int port = 0; port < num_ports; port++) begin
        for (int c = 0; c < 4; c++) drop_count[port][c] = 0;
        malformed_count[port] = 0;
        lenerr_count[port] = 0;
      end
      ecc_corr_count = 0;
      ecc_uncorr_count = 0;
      ecc_staged = null;
      clear_log();
      drained = 0;
      flow_sel = 0;
      flow_written = 0;
      fetch_stage = 0;
      flow_pkts = 0;
      flow_bytes = 0;
      foreach (mcast_group[g]) mcast_group[g] = 0;
    endfunction

    function void clear_log();
      log_valid = 0;
      log_kind = 0;
      log_egress = 0;
      log_port = 0;
      log_addr = 0;
      log_syndrome = 0;
      log_table = 0;
    endfunction

    function bit [31:0] build_value();
      return {
        8'd1,
        4'd0,
        die_build,
        has_flowstats,
        has_drain,
        has_mcast,
        4'd4,
        4'(num_planes),
        8'(num_ports)
      };
    endfunction

    function bit [31:0] limits_value();
      return {8'(lmax), 12'(ebuf_cells / 8), 12'(ibuf_cells / 8)};
    endfunction

    // What sits at an address: its kind and, for arrays, the index
    function access_kind_e decode(bit [11:0] address, output int port, output int class_index);
      port = 0;
      class_index = int'(address[3:2]);
      if (address[1:0] != 0) return KIND_NONE;
      case (address)
        ID, BUILD, LIMITS, PLANE_STATUS, ERRLOG1: return KIND_RO;
        PLANE_EN: return has_drain ? KIND_RW : KIND_RO;
        INT_STATUS: return KIND_W1C;
        INT_ENABLE: return KIND_RW;
        ECC_CORR_COUNT, ECC_UNCORR_COUNT, ERRLOG0: return KIND_RC;
        FLOW_SEL: return has_flowstats ? KIND_RW : KIND_NONE;
        FLOW_STATUS, FLOW_PKTS, FLOW_BYTES_LO, FLOW_BYTES_HI:
        return has_flowstats ? KIND_RO : KIND_NONE;
        default: ;
      endcase
      if (address[11:4] inside {8'h02, 8'h03, 8'h04, 8'h05, 8'h09}) return KIND_RW;
      if (is_drop(address)) begin
        port = int'(address[PW+3:4]);
        return (port < num_ports) ? KIND_RC : KIND_NONE;
      end
      if (address[11:8] == 4'h2 && int'(address[7:PW+2]) < 2) begin
        port = int'(address[PW+1:2]);
        return (port < num_ports) ? KIND_RC : KIND_NONE;
      end
      if (address[11:8] == 4'h4) begin
        port = int'(address[7:2]);
        return has_mcast ? KIND_RW : KIND_NONE;
      end
      if (address[11:8] == 4'h5 && die_build && int'(address[3:2]) < num_planes) begin
        case (address[7:4])
          4'h0: return KIND_RO;
          4'h1: return KIND_W1C;
          4'h2, 4'h3, 4'h4, 4'h5: return KIND_RC;
          default: ;
        endcase
      end
      return KIND_NONE;
    endfunction

    static function bit is_drop(bit [11:0] address);
      return address[11:PW+4] == DROP_COUNT[11:PW+4];
    endfunction

    function bit [31:0] value(bit [11:0] address);
      int port;
      int c;
      access_kind_e kind = decode(address, port, c);
      if (kind == KIND_NONE) return 0;
      case (address)
        ID: return 32'h4C50_5053;
        BUILD: return build_value();
        LIMITS: return limits_value();
        PLANE_EN: return 32'(plane_enable);
        PLANE_STATUS: return 32'({die_build ? effective_enable : plane_enable, drained});
        INT_STATUS: return {24'd0, int_status};
        INT_ENABLE: return {24'd0, int_enable};
        ECC_CORR_COUNT: return ecc_corr_count;
        ECC_UNCORR_COUNT: return ecc_uncorr_count;
        ERRLOG0:
        return (32'(log_addr) << 16) | (32'(log_port) << 8) |
            32'({log_egress, 1'b0, log_kind, log_valid});
        ERRLOG1: return {16'd0, log_table, 1'b0, log_syndrome};
        FLOW_SEL: return 32'(flow_sel);
        FLOW_STATUS: return {31'd0, fetch_stage != 0};
        FLOW_PKTS: return flow_pkts;
        FLOW_BYTES_LO: return flow_bytes[31:0];
        FLOW_BYTES_HI: return {16'd0, flow_bytes[47:32]};
        default: ;
      endcase
      case (address[11:4])
        8'h02:   return {4'd0, headroom[c], 12'd0, alpha[c], lossless[c]};
        8'h03:   return {16'd0, isch_weight[c]};
        8'h04:   return {16'd0, reseq_weight[c]};
        8'h05:   return {20'd0, pool_min[c]};
        8'h09:   return {20'd0, pool_cap[c]};
        default: ;
      endcase
      if (address[11:8] == 4'h5) begin
        if (address[7:4] == 4'h0) return lane_up_before[c];
        if (address[7:4] == 4'h1) return lane_down[c];
        return link_count[c][int'(address[7:4])-2];
      end
      if (is_drop(address)) return drop_count[port][c];
      if (address[11:8] == 4'h4) return mcast_group[port];
      if (address[7:PW+2] == 0) return malformed_count[port];
      return lenerr_count[port];
    endfunction

    // Access phase of a read: data and error
    function bit read(bit [11:0] address, output bit [31:0] data);
      int port;
      int c;
      data = value(address);
      return decode(address, port, c) == KIND_NONE;
    endfunction

    static function bit [31:0] merge(bit [31:0] old_value, bit [31:0] new_value, bit [3:0] strobe);
      bit [31:0] result = old_value;
      for (int lane = 0; lane < 4; lane++) begin
        if (strobe[lane]) result[lane*8+:8] = new_value[lane*8+:8];
      end
      return result;
    endfunction

    // Start of a cycle, before its access
    function void start_cycle();
      plane_enable_before = plane_enable;
    endfunction

    // Access phase of a write: the error, and the write applied when there is none
    function bit write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe);
      int port;
      int c;
      access_kind_e kind = decode(address, port, c);
      bit [31:0] merged = merge(value(address), data, strobe);
      int others = 0;
      if (kind == KIND_NONE || kind == KIND_RO) return 1;
      if (kind == KIND_RC) begin
        if (address == ECC_CORR_COUNT) ecc_corr_count = 0;
        else if (address == ECC_UNCORR_COUNT) ecc_uncorr_count = 0;
        else if (address == ERRLOG0) clear_log();
        else if (address[11:8] == 4'h5) link_count[c][int'(address[7:4])-2] = 0;
        else if (is_drop(address)) drop_count[port][c] = 0;
        else if (address[7:PW+2] == 0) malformed_count[port] = 0;
        else lenerr_count[port] = 0;
        return 0;
      end
      if (kind == KIND_W1C && address == INT_STATUS) begin
        int_status &= ~(data[7:0] &{8{strobe[0]}});
        return 0;
      end
      if (kind == KIND_W1C) begin
        lane_down[c] &= ~32'(data[15:0] &{{8{strobe[1]}}, {8{strobe[0]}}});
        return 0;
      end
      case (address)
        PLANE_EN: begin
          plane_enable = merged[NK-1:0];
          return 0;
        end
        INT_ENABLE: begin
          int_enable = merged[7:0] & (die_build ? 8'hFF : 8'h3F);
          return 0;
        end
        FLOW_SEL: begin
          flow_sel = merged[2*PW+1:0];
          flow_written = 1;
          return 0;
        end
        default: ;
      endcase
      if (address[11:8] == 4'h4) begin
        mcast_group[port] = merged & 32'((64'd1 << num_ports) - 1);
        return 0;
      end
      case (address[11:4])
        8'h02: begin
          lossless[c] = merged[0];
          alpha[c] = merged[3:1];
          headroom[c] = merged[27:16];
        end
        8'h03: begin
          if (merged[15:0] == 0) return 1;
          isch_weight[c] = merged[15:0];
        end
        8'h04: begin
          if (merged[15:0] == 0) return 1;
          reseq_weight[c] = merged[15:0];
        end
        8'h05: begin
          for (int other = 0; other < 4; other++) begin
            if (other != c) others += int'(pool_min[other]);
          end
          if (int'(merged[11:0]) < lmax || merged[11:0] > pool_cap[c] ||
              others + int'(merged[11:0]) > ebuf_cells) begin
            return 1;
          end
          pool_min[c] = merged[11:0];
        end
        default: begin
          if (merged[11:0] < pool_min[c] || int'(merged[11:0]) > ebuf_cells) return 1;
          pool_cap[c] = merged[11:0];
        end
      endcase
      return 0;
    endfunction

    static function bit [31:0] add_saturated(bit [31:0] count, int events);
      longint sum = longint'(count) + longint'(events);
      return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sum);
    endfunction

    function void apply_memory_errors(csr_cycle in);
      int corr = 0;
      int uncorr = 0;
      bit cell_uncorr = 0;
      bit table_uncorr = 0;
      for (int port = 0; port < num_ports; port++) begin
        for (int kind = 0; kind < 2; kind++) begin
          corr += int'(in.ibuf_corr[port][kind]) + int'(in.ebuf_corr[port][kind]);
          uncorr += int'(in.ibuf_uncorr[port][kind]) + int'(in.ebuf_uncorr[port][kind]);
        end
        corr += int'(in.eseq_corr[port]);
        uncorr += int'(in.eseq_uncorr[port]);
        cell_uncorr |= in.ibuf_uncorr[port][0] | in.ebuf_uncorr[port][0];
        table_uncorr |= in.ibuf_uncorr[port][1] | in.ebuf_uncorr[port][1] | in.eseq_uncorr[port];
      end
      ecc_corr_count   = add_saturated(ecc_corr_count, corr);
      ecc_uncorr_count = add_saturated(ecc_uncorr_count, uncorr);
      if (corr != 0) int_status[INT_ECC_CORR] = 1;
      if (cell_uncorr) int_status[INT_ECC_UNCORR] = 1;
      if (table_uncorr) int_status[INT_FATAL] = 1;

      // First error since the log was cleared: lowest port first, then the
      // input buffer, the output buffer and the resequencer links
      for (int port = 0; port < num_ports && !log_valid; port++) begin
        if (in.ibuf_log_valid[port]) begin
          log_valid = 1;
          log_kind = in.ibuf_log_kind[port];
          log_egress = 0;
          log_port = PW'(port);
          log_addr = in.ibuf_log_addr[port];
          log_syndrome = in.ibuf_log_syndrome[port];
          log_table = in.ibuf_log_table[port];
        end else if (in.ebuf_log_valid[port]) begin
          log_valid = 1;
          log_kind = in.ebuf_log_kind[port];
          log_egress = 1;
          log_port = PW'(port);
          log_addr = in.ebuf_log_addr[port];
          log_syndrome = in.ebuf_log_syndrome[port];
          log_table = in.ebuf_log_table[port];
        end else if (in.eseq_log_valid[port]) begin
          log_valid = 1;
          log_kind = in.eseq_uncorr[port] ? 2'd3 : 2'd2;
          log_egress = 1;
          log_port = PW'(port);
          log_addr = in.eseq_log_addr[port];
          log_syndrome = in.eseq_log_syndrome[port];
          log_table = TABLE_PACKET_LINK;
        end
      end
    endfunction

    // Link strobes and lane events of a cycle, two cycles after it
    function void apply_link_events(csr_cycle in);
      int corr = 0;
      int uncorr = 0;
      for (int plane = 0; plane < num_planes; plane++) begin
        int counts[4];
        counts[LINK_CRC] = $countones(in.link_crc[plane]);
        counts[LINK_NAK] = $countones(in.link_nak[plane]);
        counts[LINK_REPLAY] = $countones(in.link_replay[plane]);
        counts[LINK_DOWN] = $countones(in.link_down[plane]);
        for (int kind = 0; kind < 4; kind++) begin
          link_count[plane][kind] = add_saturated(link_count[plane][kind], counts[kind]);
        end
        lane_down[plane] |= in.link_down[plane];
        if (in.link_down[plane] != 0) int_status[INT_LINK_DOWN] = 1;
        corr += $countones(in.link_corr[plane]);
        uncorr += $countones(in.link_uncorr[plane]) + $countones(in.link_fatal[plane]);
        if (in.link_corr[plane] != 0) int_status[INT_ECC_CORR] = 1;
        if (in.link_uncorr[plane] != 0) int_status[INT_ECC_UNCORR] = 1;
        if (in.link_fatal[plane] != 0) int_status[INT_FATAL] = 1;
      end
      ecc_corr_count   = add_saturated(ecc_corr_count, corr);
      ecc_uncorr_count = add_saturated(ecc_uncorr_count, uncorr);
      if (in.fatal_down) int_status[INT_FATAL] = 1;
      if (in.links_up) int_status[INT_LINKS_UP] = 1;
    endfunction

    // Events at the end of the cycle, after the access. stat_pkts and
    // stat_bytes are the flow counters the resequencers present this cycle.
    function void events(csr_cycle in, bit [31:0] stat_pkts[], bit [47:0] stat_bytes[]);
      bit [NK-1:0] drained_now;

      // Packet event counters
      for (int port = 0; port < num_ports; port++) begin
        if (in.drop_valid[port] && drop_count[port][in.drop_class[port]] != '1) begin
          drop_count[port][in.drop_class[port]]++;
        end
        if (in.malformed[port]) begin
          int_status[INT_MALFORMED] = 1;
          if (malformed_count[port] != '1) malformed_count[port]++;
        end
        if (in.lenerr[port]) begin
          int_status[INT_LENERR] = 1;
          if (lenerr_count[port] != '1) lenerr_count[port]++;
        end
      end

      // Memory errors of the previous cycle, counted one by one
      if (ecc_staged != null) apply_memory_errors(ecc_staged);
      ecc_staged  = in;

      // Drain: a plane reads drained from the cycle after one in which it was
      // idle everywhere and its enable had been low for four cycles
      drained_now = 0;
      for (int plane = 0; plane < num_planes && has_drain; plane++) begin
        bit idle = in.plane_empty[plane];
        for (int port = 0; port < num_ports; port++) begin
          if (in.disp_busy[port][plane] || in.ibuf_busy[port][plane] ||
              in.reasm_busy[port][plane]) begin
            idle = 0;
          end
        end
        if (plane_enable_before[plane]) begin
          enable_low_cycles[plane] = 0;
        end else begin
          enable_low_cycles[plane]++;
        end
        drained_now[plane] = idle && enable_low_cycles[plane] >= 4 && !plane_enable[plane];
      end
      if ((drained_now & ~drained) != 0) int_status[INT_DRAINED] = 1;

      // Port die: a plane is used only while every lane pair is up, from a
      // rise of PLANE_EN or of its lanes, and is in use from that rise until
      // it reads drained. A down clears the enable until the lanes have been
      // seen down and all up again.
      if (die_build) begin
        bit [NK-1:0] ready = in.plane_avail & ~in.plane_down & ~waiting;
        bit [NK-1:0] enable_now = (has_drain ? plane_enable : '1) & ready;
        bit [NK-1:0] rise = enable_now & ~effective_enable;
        if (link_staged[1] != null) apply_link_events(link_staged[1]);
        link_staged[1] = link_staged[0];
        in.fatal_down = (in.plane_down & in_use) != 0;
        in.links_up = (in.plane_avail & ~avail_before) != 0;
        link_staged[0] = in;
        in_use = rise | (in_use & ~drained_now);
        waiting = in.plane_down | (waiting & in.plane_avail);
        effective_enable = enable_now;
        avail_before = in.plane_avail;
        for (int plane = 0; plane < NK; plane++) lane_up_before[plane] = in.lane_up[plane];
      end
      drained = drained_now;

      // Flow fetch: the select reaches the resequencers in the cycle after
      // the write and their counters come back one cycle later
      if (has_flowstats) begin
        if (fetch_stage[1]) begin
          int output_index = int'(flow_sel[2*PW-1:PW]);
          flow_pkts  = (output_index < num_ports) ? stat_pkts[output_index] : 0;
          flow_bytes = (output_index < num_ports) ? stat_bytes[output_index] : 0;
        end
        fetch_stage  = {fetch_stage[0], flow_written};
        flow_written = 0;
      end
    endfunction

    function bit irq();
      return |(int_status & int_enable);
    endfunction
  endclass

endpackage
