// Register model for the CSR testbench
`include "lpps_defs.vh"

package lpps_csr_tb_pkg;

  // Register addresses
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] BUILD = 12'h004;
  localparam bit [11:0] LIMITS = 12'h008;
  localparam bit [11:0] PLANE_EN = 12'h010;
  localparam bit [11:0] PLANE_STATUS = 12'h014;
  localparam bit [11:0] CLASS_CFG = 12'h020;
  localparam bit [11:0] ISCH_WEIGHT = 12'h030;
  localparam bit [11:0] RESEQ_WEIGHT = 12'h040;
  localparam bit [11:0] POOL_SIZE = 12'h050;
  localparam bit [11:0] INT_STATUS = 12'h060;
  localparam bit [11:0] INT_ENABLE = 12'h064;
  localparam bit [11:0] DROP_COUNT = 12'h100;
  localparam bit [11:0] MALFORMED_COUNT = 12'h200;
  localparam bit [11:0] LENERR_COUNT = 12'h240;

  // Interrupt bits
  localparam int INT_LENERR = 0;
  localparam int INT_MALFORMED = 1;

  typedef enum {
    KIND_NONE,
    KIND_RO,
    KIND_RW,
    KIND_W1C,
    KIND_RC
  } access_kind_e;

  // One build of the register block, as the register table describes it
  class csr_model;
    int num_ports;
    int lmax;
    int ibuf_cells;
    int ebuf_cells;
    bit has_mcast;
    bit has_drain;
    bit has_flowstats;

    bit [3:0] plane_enable;
    bit lossless[4];
    bit [2:0] alpha[4];
    bit [11:0] headroom[4];
    bit [15:0] isch_weight[4];
    bit [15:0] reseq_weight[4];
    bit [11:0] pool_size[4];
    bit [5:0] int_status;
    bit [5:0] int_enable;
    bit [31:0] drop_count[][4];
    bit [31:0] malformed_count[];
    bit [31:0] lenerr_count[];

    function new(int num_ports, int lmax, int ibuf_cells, int ebuf_cells, bit has_mcast,
                 bit has_drain, bit has_flowstats);
      this.num_ports = num_ports;
      this.lmax = lmax;
      this.ibuf_cells = ibuf_cells;
      this.ebuf_cells = ebuf_cells;
      this.has_mcast = has_mcast;
      this.has_drain = has_drain;
      this.has_flowstats = has_flowstats;
      drop_count = new[num_ports];
      malformed_count = new[num_ports];
      lenerr_count = new[num_ports];
      reset();
    endfunction

    function void reset();
      plane_enable = 4'hF;
      for (int c = 0; c < 4; c++) begin
        lossless[c] = 0;
        alpha[c] = 4;
        headroom[c] = 12'(2 * lmax);
        isch_weight[c] = 16'(lmax);
        reseq_weight[c] = 16'(lmax);
        pool_size[c] = 12'(ebuf_cells / 4);
      end
      int_status = 0;
      int_enable = 6'h3B;
      for (int port = 0; port < num_ports; port++) begin
        for (int c = 0; c < 4; c++) drop_count[port][c] = 0;
        malformed_count[port] = 0;
        lenerr_count[port] = 0;
      end
    endfunction

    function bit [31:0] build_value();
      return {8'd1, 5'd0, has_flowstats, has_drain, has_mcast, 4'd4, 4'd4, 8'(num_ports)};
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
        ID, BUILD, LIMITS, PLANE_STATUS: return KIND_RO;
        PLANE_EN: return has_drain ? KIND_RW : KIND_RO;
        INT_STATUS: return KIND_W1C;
        INT_ENABLE: return KIND_RW;
        default: ;
      endcase
      if (address[11:4] inside {8'h02, 8'h03, 8'h04, 8'h05}) return KIND_RW;
      if (address[11:8] == 4'h1) begin
        port = int'(address[7:4]);
        return (port < num_ports) ? KIND_RC : KIND_NONE;
      end
      if (address[11:7] == 5'b00100) begin
        port = int'(address[5:2]);
        return (port < num_ports) ? KIND_RC : KIND_NONE;
      end
      return KIND_NONE;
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
        PLANE_EN: return {28'd0, plane_enable};
        PLANE_STATUS: return {24'd0, plane_enable, 4'd0};
        INT_STATUS: return {26'd0, int_status};
        INT_ENABLE: return {26'd0, int_enable};
        default: ;
      endcase
      case (address[11:4])
        8'h02: return {4'd0, headroom[c], 12'd0, alpha[c], lossless[c]};
        8'h03: return {16'd0, isch_weight[c]};
        8'h04: return {16'd0, reseq_weight[c]};
        8'h05: return {20'd0, pool_size[c]};
        default: ;
      endcase
      if (address[11:8] == 4'h1) return drop_count[port][c];
      if (address[11:6] == 6'h08) return malformed_count[port];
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

    // Access phase of a write: the error, and the write applied when there is none
    function bit write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe);
      int port;
      int c;
      access_kind_e kind = decode(address, port, c);
      bit [31:0] merged = merge(value(address), data, strobe);
      int others = 0;
      if (kind == KIND_NONE || kind == KIND_RO) return 1;
      if (kind == KIND_RC) begin
        if (address[11:8] == 4'h1) drop_count[port][c] = 0;
        else if (address[11:6] == 6'h08) malformed_count[port] = 0;
        else lenerr_count[port] = 0;
        return 0;
      end
      if (kind == KIND_W1C) begin
        int_status &= ~(data[5:0] & {6{strobe[0]}});
        return 0;
      end
      case (address)
        PLANE_EN: begin
          plane_enable = merged[3:0];
          return 0;
        end
        INT_ENABLE: begin
          int_enable = merged[5:0];
          return 0;
        end
        default: ;
      endcase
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
        default: begin
          for (int other = 0; other < 4; other++) begin
            if (other != c) others += int'(pool_size[other]);
          end
          if (int'(merged[11:0]) < lmax || others + int'(merged[11:0]) > ebuf_cells) return 1;
          pool_size[c] = merged[11:0];
        end
      endcase
      return 0;
    endfunction

    // Events at the end of the cycle, after the access
    function void events(bit [31:0] drop_valid, bit [1:0] drop_class[], bit [31:0] malformed,
                         bit [31:0] lenerr);
      for (int port = 0; port < num_ports; port++) begin
        if (drop_valid[port] && drop_count[port][drop_class[port]] != '1) begin
          drop_count[port][drop_class[port]]++;
        end
        if (malformed[port]) begin
          int_status[INT_MALFORMED] = 1;
          if (malformed_count[port] != '1) malformed_count[port]++;
        end
        if (lenerr[port]) begin
          int_status[INT_LENERR] = 1;
          if (lenerr_count[port] != '1) lenerr_count[port]++;
        end
      end
    endfunction

    function bit irq();
      return |(int_status & int_enable);
    endfunction
  endclass

endpackage
