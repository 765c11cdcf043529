// APB4 register block of the plane die
//
// Lane status, lane event counters, crosspoint and replay buffer error
// counters and the die's interrupt. As in the core's block we decode in the
// setup phase into registers and complete in the access phase, with PREADY
// low in reset and in the cycle after it. A counter adds every event of a
// cycle, so the error counters add the number of lanes or outputs that
// reported in that cycle.
`include "lpps_defs.vh"

module lpps_plane_csr #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter PLANE_INDEX = 0,
    parameter XP_CELLS    = `LPPS_XP_CELLS_DIE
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

    input wire [NUM_PORTS-1:0] s_lane_up,
    input wire [NUM_PORTS-1:0] s_tx_phy_up,
    input wire [NUM_PORTS-1:0] s_lane_down,
    input wire [NUM_PORTS-1:0] s_tx_limit,
    input wire [NUM_PORTS-1:0] s_crc_err,
    input wire [NUM_PORTS-1:0] s_nak_sent,
    input wire [NUM_PORTS-1:0] s_replay,
    input wire                 s_plane_empty,
    input wire                 s_flushing,

    input wire [NUM_PORTS-1:0] s_xp_ecc_corr,
    input wire [NUM_PORTS-1:0] s_xp_ecc_uncorr,
    input wire [NUM_PORTS-1:0] s_xp_ecc_fatal,
    input wire [NUM_PORTS-1:0] s_replay_ecc_corr,
    input wire [NUM_PORTS-1:0] s_replay_ecc_uncorr,
    input wire [NUM_PORTS-1:0] s_replay_ecc_fatal,

    output wire irq
);

  localparam NP = NUM_PORTS;
  localparam EVENT_W = $clog2(NUM_PORTS + 1);

  // Counters: four per lane, then six error counters
  localparam LANE_COUNTERS = 4 * NP;
  localparam COUNTERS = LANE_COUNTERS + 6;
  localparam COUNTER_W = 32;

  // Registers
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_BUILD = 12'h004;
  localparam [11:0] ADDR_STATUS = 12'h010;
  localparam [11:0] ADDR_LANE_UP = 12'h014;
  localparam [11:0] ADDR_LANE_DOWN = 12'h018;
  localparam [11:0] ADDR_INT_STATUS = 12'h020;
  localparam [11:0] ADDR_INT_ENABLE = 12'h024;
  localparam [11:0] ADDR_ECC_BASE = 12'h040;
  localparam [11:0] ADDR_LANE_BASE = 12'h100;
  localparam [31:0] ID_VALUE = 32'h4C50_5044;
  localparam integer PORTS_INT = NUM_PORTS;
  localparam integer PLANE_INT = PLANE_INDEX;
  localparam integer CELLS_INT = XP_CELLS;
  localparam [7:0] BUILD_PORTS = PORTS_INT[7:0];
  localparam [3:0] BUILD_PLANE = PLANE_INT[3:0];
  localparam [7:0] BUILD_CELLS = CELLS_INT[7:0];
  localparam [5:0] LANES = PORTS_INT[5:0];
  localparam [31:0] BUILD_VALUE = {8'd1, 4'd0, BUILD_CELLS, BUILD_PLANE, BUILD_PORTS};

  // Interrupt bits
  localparam INT_W = 5;
  localparam INT_LANE_DOWN = 0;
  localparam INT_LANES_UP = 1;
  localparam INT_ECC_CORR = 2;
  localparam INT_ECC_UNCORR = 3;
  localparam INT_FATAL = 4;
  localparam [INT_W-1:0] INT_ENABLE_RESET = 5'b11001;

  // Access decode kinds
  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_CONST = 3'd0;
  localparam [KIND_W-1:0] KIND_STATUS = 3'd1;
  localparam [KIND_W-1:0] KIND_LANE_DOWN = 3'd2;
  localparam [KIND_W-1:0] KIND_INT_STATUS = 3'd3;
  localparam [KIND_W-1:0] KIND_INT_ENABLE = 3'd4;
  localparam [KIND_W-1:0] KIND_COUNTER = 3'd5;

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

  // Setup phase decode
  reg                    in_map;
  reg                    writable;
  reg     [  KIND_W-1:0] kind;
  reg     [COUNTERS-1:0] counter_select;
  reg     [        31:0] const_value;
  integer                select;
  integer                lane_number;
  wire    [         9:0] word;
  wire                   lane_block;
  wire    [         1:0] lane_kind;
  wire    [         5:0] lane_index;

  // Protection attributes are ignored, every register is open to every access
  wire                   unused_pprot;

  assign unused_pprot = ^s_apb_pprot;

  assign word         = s_apb_paddr[11:2];
  assign lane_block   = (s_apb_paddr[11:8] == ADDR_LANE_BASE[11:8]);
  assign lane_kind    = s_apb_paddr[7:6];
  assign lane_index   = {2'b00, s_apb_paddr[5:2]};

  always @(*) begin
    in_map         = 1'b0;
    writable       = 1'b0;
    kind           = KIND_CONST;
    counter_select = {COUNTERS{1'b0}};
    const_value    = 32'd0;
    if (s_apb_paddr[1:0] == 2'b00) begin
      if (lane_block) begin
        in_map   = (lane_index < LANES);
        writable = 1'b1;
        kind     = KIND_COUNTER;
        for (select = 0; select < 4; select = select + 1) begin
          for (lane_number = 0; lane_number < NP; lane_number = lane_number + 1) begin
            counter_select[select*NP+lane_number] = (lane_kind == select[1:0]) &&
                (lane_index == lane_number[5:0]);
          end
        end
      end else if (s_apb_paddr[11:5] == ADDR_ECC_BASE[11:5] && s_apb_paddr[4:2] < 3'd6) begin
        in_map   = 1'b1;
        writable = 1'b1;
        kind     = KIND_COUNTER;
        for (select = 0; select < 6; select = select + 1) begin
          counter_select[LANE_COUNTERS+select] = (s_apb_paddr[4:2] == select[2:0]);
        end
      end else begin
        case (word)
          ADDR_ID[11:2]: begin
            in_map      = 1'b1;
            const_value = ID_VALUE;
          end
          ADDR_BUILD[11:2]: begin
            in_map      = 1'b1;
            const_value = BUILD_VALUE;
          end
          ADDR_STATUS[11:2]: begin
            in_map = 1'b1;
            kind   = KIND_STATUS;
          end
          ADDR_LANE_UP[11:2]: begin
            in_map = 1'b1;
            kind   = KIND_STATUS;
          end
          ADDR_LANE_DOWN[11:2]: begin
            in_map   = 1'b1;
            writable = 1'b1;
            kind     = KIND_LANE_DOWN;
          end
          ADDR_INT_STATUS[11:2]: begin
            in_map   = 1'b1;
            writable = 1'b1;
            kind     = KIND_INT_STATUS;
          end
          ADDR_INT_ENABLE[11:2]: begin
            in_map   = 1'b1;
            writable = 1'b1;
            kind     = KIND_INT_ENABLE;
          end
          default: begin
            in_map = 1'b0;
          end
        endcase
      end
    end
  end

  // Decode held for the access phase
  wire                decode_load;
  reg                 pending_reg;
  reg                 read_reg;
  reg                 error_reg;
  reg                 write_ok_reg;
  reg  [  KIND_W-1:0] kind_reg;
  reg  [COUNTERS-1:0] select_reg;
  reg                 lane_up_read_reg;
  reg  [        31:0] const_reg;
  reg  [        31:0] data_reg;
  reg  [         3:0] strobe_reg;

  assign decode_load = s_apb_psel && (!s_apb_penable || !ready);

  always @(posedge clk) begin
    if (!s_apb_presetn) begin
      pending_reg  <= 1'b0;
      read_reg     <= 1'b0;
      error_reg    <= 1'b0;
      write_ok_reg <= 1'b0;
    end else begin
      pending_reg <= decode_load;
      if (decode_load) begin
        read_reg     <= !s_apb_pwrite;
        error_reg    <= !in_map || (s_apb_pwrite && !writable);
        write_ok_reg <= s_apb_pwrite && in_map && writable;
      end
    end
  end

  always @(posedge clk) begin
    if (decode_load) begin
      kind_reg    <= kind;
      select_reg  <= counter_select;
      lane_up_read_reg <= (word == ADDR_LANE_UP[11:2]);
      const_reg   <= const_value;
      data_reg    <= s_apb_pwdata;
      strobe_reg  <= s_apb_pstrb;
    end
  end

  // Access phase. A pending decode marks it without looking at the bus; in
  // the first reset cycle it can complete a write, but every register is in
  // reset then.
  wire        complete;
  wire        write_enable;
  wire [31:0] write_mask;

  assign complete = pending_reg && ready_reg;
  assign write_enable = complete && write_ok_reg;
  assign write_mask = {
    {8{strobe_reg[3]}}, {8{strobe_reg[2]}}, {8{strobe_reg[1]}}, {8{strobe_reg[0]}}
  };

  // Writable fields use only some bits of the write data
  wire unused_write_bits;

  assign unused_write_bits = ^{data_reg, write_mask};

  // Lane status. The status inputs are registered first, because the plane
  // empty bit comes late and no input may reach PRDATA in the same cycle.
  reg  [NP-1:0] lane_up_reg;
  reg  [NP-1:0] tx_up_reg;
  reg           empty_reg;
  reg           flushing_reg;
  reg  [NP-1:0] lane_down_reg;
  reg  [NP-1:0] limit_reg;
  reg           all_up_reg;
  wire          all_up;
  wire          down_write;

  assign all_up     = &lane_up_reg;
  assign down_write = write_enable && (kind_reg == KIND_LANE_DOWN);

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_up_reg   <= {NP{1'b0}};
      tx_up_reg     <= {NP{1'b0}};
      empty_reg     <= 1'b0;
      flushing_reg  <= 1'b0;
      lane_down_reg <= {NP{1'b0}};
      limit_reg     <= {NP{1'b0}};
      all_up_reg    <= 1'b0;
    end else begin
      lane_up_reg <= s_lane_up;
      tx_up_reg <= s_lane_up & s_tx_phy_up;
      empty_reg <= s_plane_empty;
      flushing_reg <= s_flushing;
      all_up_reg <= all_up;
      lane_down_reg <= (lane_down_reg & ~(down_write ? (data_reg[NP-1:0] & write_mask[NP-1:0]) :
          {NP{1'b0}})) | s_lane_down;
      limit_reg <= (limit_reg & ~(down_write ? (data_reg[16+:NP] & write_mask[16+:NP]) :
          {NP{1'b0}})) | s_tx_limit;
    end
  end

  // Event counts of this cycle
  function [EVENT_W-1:0] ones;
    input [NP-1:0] events;
    integer index;
    begin
      ones = {EVENT_W{1'b0}};
      for (index = 0; index < NP; index = index + 1) begin
        ones = ones + {{(EVENT_W - 1) {1'b0}}, events[index]};
      end
    end
  endfunction

  wire [COUNTERS*EVENT_W-1:0] increment;
  genvar lane;
  generate
    for (lane = 0; lane < NP; lane = lane + 1) begin : g_lane_events
      assign increment[(0*NP+lane)*EVENT_W+:EVENT_W] = {{(EVENT_W - 1) {1'b0}}, s_crc_err[lane]};
      assign increment[(1*NP+lane)*EVENT_W+:EVENT_W] = {{(EVENT_W - 1) {1'b0}}, s_nak_sent[lane]};
      assign increment[(2*NP+lane)*EVENT_W+:EVENT_W] = {{(EVENT_W - 1) {1'b0}}, s_replay[lane]};
      assign increment[(3*NP+lane)*EVENT_W+:EVENT_W] = {{(EVENT_W - 1) {1'b0}}, s_lane_down[lane]};
    end
  endgenerate

  assign increment[(LANE_COUNTERS+0)*EVENT_W+:EVENT_W] = ones(s_xp_ecc_corr);
  assign increment[(LANE_COUNTERS+1)*EVENT_W+:EVENT_W] = ones(s_xp_ecc_uncorr);
  assign increment[(LANE_COUNTERS+2)*EVENT_W+:EVENT_W] = ones(s_xp_ecc_fatal);
  assign increment[(LANE_COUNTERS+3)*EVENT_W+:EVENT_W] = ones(s_replay_ecc_corr);
  assign increment[(LANE_COUNTERS+4)*EVENT_W+:EVENT_W] = ones(s_replay_ecc_uncorr);
  assign increment[(LANE_COUNTERS+5)*EVENT_W+:EVENT_W] = ones(s_replay_ecc_fatal);

  // Counters
  wire [COUNTERS*COUNTER_W-1:0] counter_value;

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      lpps_sat_counter #(
          .WIDTH  (COUNTER_W),
          .EVENT_W(EVENT_W)
      ) u_counter (
          .clk     (clk),
          .rst_n   (rst_n),
          .s_events(increment[counter*EVENT_W+:EVENT_W]),
          .s_clear (write_enable && select_reg[counter]),
          .m_count (counter_value[counter*COUNTER_W+:COUNTER_W])
      );
    end
  endgenerate

  // Interrupt
  reg  [INT_W-1:0] int_status_reg;
  reg  [INT_W-1:0] int_enable_reg;
  reg              irq_reg;
  wire [INT_W-1:0] int_event;
  wire [INT_W-1:0] int_clear;

  assign int_event[INT_LANE_DOWN] = |s_lane_down;
  assign int_event[INT_LANES_UP] = all_up && !all_up_reg;
  assign int_event[INT_ECC_CORR] = |{s_xp_ecc_corr, s_replay_ecc_corr};
  assign int_event[INT_ECC_UNCORR] = |{s_xp_ecc_uncorr, s_replay_ecc_uncorr};
  assign int_event[INT_FATAL] = |{s_xp_ecc_fatal, s_replay_ecc_fatal};

  assign int_clear = (write_enable && kind_reg == KIND_INT_STATUS) ?
      (data_reg[INT_W-1:0] & write_mask[INT_W-1:0]) : {INT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      int_status_reg <= {INT_W{1'b0}};
      int_enable_reg <= INT_ENABLE_RESET;
      irq_reg        <= 1'b0;
    end else begin
      int_status_reg <= (int_status_reg & ~int_clear) | int_event;
      if (write_enable && kind_reg == KIND_INT_ENABLE) begin
        int_enable_reg <= (int_enable_reg & ~write_mask[INT_W-1:0]) |
            (data_reg[INT_W-1:0] & write_mask[INT_W-1:0]);
      end
      irq_reg <= |(int_status_reg & int_enable_reg);
    end
  end

  assign irq = irq_reg;

  // Read data. The counters go through an AND-OR over the registered one-hot
  // select, because a decode of the counter index there missed 600 MHz.
  reg     [31:0] counter_read;
  reg     [31:0] register_read;
  integer        index;

  always @(*) begin
    counter_read = 32'd0;
    for (index = 0; index < COUNTERS; index = index + 1) begin
      counter_read = counter_read |
          (counter_value[index*COUNTER_W+:COUNTER_W] & {COUNTER_W{select_reg[index]}});
    end
  end

  always @(*) begin
    register_read = 32'd0;
    case (kind_reg)
      KIND_CONST: register_read = const_reg;
      KIND_STATUS: begin
        if (lane_up_read_reg) begin
          register_read[NP-1:0] = lane_up_reg;
          register_read[16+:NP] = tx_up_reg;
        end else begin
          register_read[2:0] = {all_up, flushing_reg, empty_reg};
        end
      end
      KIND_LANE_DOWN: begin
        register_read[NP-1:0] = lane_down_reg;
        register_read[16+:NP] = limit_reg;
      end
      KIND_INT_STATUS: register_read[INT_W-1:0] = int_status_reg;
      KIND_INT_ENABLE: register_read[INT_W-1:0] = int_enable_reg;
      default: register_read = 32'd0;
    endcase
  end

  assign s_apb_prdata  = (complete && read_reg && !error_reg) ?
      (counter_read | register_read) : 32'd0;
  assign s_apb_pready = ready;
  assign s_apb_pslverr = complete && error_reg;

endmodule
