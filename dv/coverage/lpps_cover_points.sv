// Test plan cover points, bound into the units for coverage runs
//
// Each cover point is a coverpoint with a single bin, named after the point.
// We use covergroups and not cover properties because the error tests call
// $assertoff on the core before the error they wait for, and that turns cover
// properties off as well. The groups are sampled with arguments, because a
// group with a clocking event reads the signals of the first instance of its
// module only in our Verilator version.
`include "lpps_defs.vh"

// Dispatcher: offsets at the bound, same-group copies, sequence wrap
module lpps_disp_cover #(
    parameter int LMAX       = 144,
    parameter int NUM_PLANES = 4,
    parameter int OFFSET_W   = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           take,
    input logic                           bypass,
    input logic [                    7:0] req_len,
    input logic                           upd_valid,
    input logic [           OFFSET_W-1:0] upd_len,
    input logic [                   11:0] upd_seq,
    input logic [NUM_PLANES*OFFSET_W-1:0] offset_next,
    input logic [         NUM_PLANES-1:0] chosen
);

  logic       at_lmax;
  logic       chosen_zero;
  logic [1:0] same_run;

  always_comb begin
    at_lmax     = 1'b0;
    chosen_zero = 1'b0;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (32'(offset_next[plane*OFFSET_W+:OFFSET_W]) == LMAX) at_lmax = 1'b1;
      if (chosen[plane] && offset_next[plane*OFFSET_W+:OFFSET_W] == '0) chosen_zero = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !(take && bypass)) same_run <= '0;
    else if (same_run != 2'd3) same_run <= same_run + 2'd1;
  end

  // Events of this cycle
  logic disp_offset_at_lmax_event;
  logic disp_lmax_copy_to_zero_event;
  logic disp_single_behind_lmax_event;
  logic disp_same_group_four_cycles_event;
  logic disp_seq_wrap_event;

  assign disp_offset_at_lmax_event = rst_n && upd_valid && at_lmax;
  assign disp_lmax_copy_to_zero_event = rst_n && upd_valid && 32'(upd_len) == LMAX && chosen_zero;
  assign disp_single_behind_lmax_event = rst_n && take && bypass && req_len == 8'd1 &&
      32'(upd_len) == LMAX;
  assign disp_same_group_four_cycles_event = rst_n && take && bypass && same_run == 2'd3;
  assign disp_seq_wrap_event = rst_n && upd_valid && upd_seq == 12'hfff;

  covergroup cg_disp with function sample (
      bit disp_offset_at_lmax,
      bit disp_lmax_copy_to_zero,
      bit disp_single_behind_lmax,
      bit disp_same_group_four_cycles,
      bit disp_seq_wrap
  );
    c_disp_offset_at_lmax: coverpoint disp_offset_at_lmax {bins hit = {1};}
    c_disp_lmax_copy_to_zero: coverpoint disp_lmax_copy_to_zero {bins hit = {1};}
    c_disp_single_behind_lmax: coverpoint disp_single_behind_lmax {bins hit = {1};}
    c_disp_same_group_four_cycles: coverpoint disp_same_group_four_cycles {bins hit = {1};}
    c_disp_seq_wrap: coverpoint disp_seq_wrap {bins hit = {1};}
  endgroup

  cg_disp points = new();

  always @(posedge clk) begin
    points.sample(disp_offset_at_lmax_event, disp_lmax_copy_to_zero_event,
                  disp_single_behind_lmax_event, disp_same_group_four_cycles_event,
                  disp_seq_wrap_event);
  end

endmodule

bind lpps_disp lpps_disp_cover #(
    .LMAX      (LMAX),
    .NUM_PLANES(NUM_PLANES),
    .OFFSET_W  (OFFSET_W)
) u_disp_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .take       (take),
    .bypass     (bypass),
    .req_len    (s_req_len),
    .upd_valid  (upd_valid_reg),
    .upd_len    (upd_len_reg),
    .upd_seq    (upd_seq_reg),
    .offset_next(offset_next),
    .chosen     (chosen)
);

// Resequencer lists: same flow picked back to back, sequence wrap at egress
module lpps_reseq_lists_cover #(
    parameter int NUM_FLOWS = 64
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 pick_valid,
    input logic [NUM_FLOWS-1:0] pick_flow,
    input logic [         11:0] pick_expected
);

  logic [NUM_FLOWS-1:0] last_flow;
  logic                 last_valid;

  always_ff @(posedge clk) begin
    last_valid <= rst_n && pick_valid;
    last_flow  <= pick_flow;
  end

  // Events of this cycle
  logic reseq_same_flow_back_to_back_event;
  logic reseq_seq_wrap_event;

  assign reseq_same_flow_back_to_back_event = rst_n && pick_valid && last_valid &&
      pick_flow == last_flow;
  assign reseq_seq_wrap_event = rst_n && pick_valid && pick_expected == 12'hfff;

  covergroup cg_reseq_lists with function sample (
      bit reseq_same_flow_back_to_back, bit reseq_seq_wrap
  );
    c_reseq_same_flow_back_to_back: coverpoint reseq_same_flow_back_to_back {bins hit = {1};}
    c_reseq_seq_wrap: coverpoint reseq_seq_wrap {bins hit = {1};}
  endgroup

  cg_reseq_lists points = new();

  always @(posedge clk) begin
    points.sample(reseq_same_flow_back_to_back_event, reseq_seq_wrap_event);
  end

endmodule

bind lpps_reseq_lists lpps_reseq_lists_cover #(
    .NUM_FLOWS(NUM_FLOWS)
) u_lists_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .pick_valid   (s_pick_valid),
    .pick_flow    (s_pick_flow),
    .pick_expected(flow_expected[pick_flow_index*`LPPS_SEQ_W+:`LPPS_SEQ_W])
);

// Input store: uncorrectable error in the first cell of a packet
module lpps_ibuf_read_cover (
    input logic clk,
    input logic rst_n,
    input logic data_valid,
    input logic first,
    input logic bad
);

  // Events of this cycle
  logic ibuf_first_cell_uncorr_event;

  assign ibuf_first_cell_uncorr_event = rst_n && data_valid && first && bad;

  covergroup cg_ibuf_read with function sample (bit ibuf_first_cell_uncorr);
    c_ibuf_first_cell_uncorr: coverpoint ibuf_first_cell_uncorr {bins hit = {1};}
  endgroup

  cg_ibuf_read points = new();

  always @(posedge clk) begin
    points.sample(ibuf_first_cell_uncorr_event);
  end

endmodule

bind lpps_ibuf_read lpps_ibuf_read_cover u_read_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .data_valid(data_valid_reg),
    .first     (data_hdr_reg[`LPPS_HDR_FIRST]),
    .bad       (s_data_bad)
);

// Egress store: uncorrectable error in the first cell of a packet, read two
// cycles before its data returns
module lpps_reseq_out_cover (
    input logic clk,
    input logic rst_n,
    input logic first_take,
    input logic data_valid,
    input logic data_err
);

  logic [1:0] first_delay;

  always_ff @(posedge clk) begin
    if (!rst_n) first_delay <= '0;
    else first_delay <= {first_delay[0], first_take};
  end

  // Events of this cycle
  logic ebuf_first_cell_uncorr_event;

  assign ebuf_first_cell_uncorr_event = rst_n && first_delay[1] && data_valid && data_err;

  covergroup cg_reseq_out with function sample (bit ebuf_first_cell_uncorr);
    c_ebuf_first_cell_uncorr: coverpoint ebuf_first_cell_uncorr {bins hit = {1};}
  endgroup

  cg_reseq_out points = new();

  always @(posedge clk) begin
    points.sample(ebuf_first_cell_uncorr_event);
  end

endmodule

bind lpps_reseq_out lpps_reseq_out_cover u_out_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .first_take(read_take && first_read),
    .data_valid(s_rd_data_valid),
    .data_err  (s_rd_data_err)
);

// Egress credits: a pool at its cap, every egress cell claimed
module lpps_ecred_cover #(
    parameter int NUM_CLASSES = 4,
    parameter int EBUF_CELLS  = 2048,
    parameter int USE_W       = 12,
    parameter int CNT_W       = 12
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [NUM_CLASSES*USE_W-1:0] used,
    input logic [NUM_CLASSES*CNT_W-1:0] cap
);

  logic at_cap;
  int   used_sum;

  always_comb begin
    at_cap   = 1'b0;
    used_sum = 0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      used_sum += int'(used[class_index*USE_W+:USE_W]);
      if (int'(used[class_index*USE_W+:USE_W]) == int'(cap[class_index*CNT_W+:CNT_W])) begin
        at_cap = 1'b1;
      end
    end
  end

  // Events of this cycle
  logic ecred_pool_at_cap_event;
  logic ecred_claims_full_event;

  assign ecred_pool_at_cap_event = rst_n && at_cap;
  assign ecred_claims_full_event = rst_n && used_sum == EBUF_CELLS;

  covergroup cg_ecred with function sample (bit ecred_pool_at_cap, bit ecred_claims_full);
    c_ecred_pool_at_cap: coverpoint ecred_pool_at_cap {bins hit = {1};}
    c_ecred_claims_full: coverpoint ecred_claims_full {bins hit = {1};}
  endgroup

  cg_ecred points = new();

  always @(posedge clk) begin
    points.sample(ecred_pool_at_cap_event, ecred_claims_full_event);
  end

endmodule

bind lpps_ecred_store lpps_ecred_cover #(
    .NUM_CLASSES(NUM_CLASSES),
    .EBUF_CELLS (EBUF_CELLS),
    .USE_W      (USE_W),
    .CNT_W      (`LPPS_CNT_W)
) u_ecred_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .used (used_reg),
    .cap  (cfg_pool_cap)
);

// Register block: error log kinds and interrupt events
module lpps_csr_errlog_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       log_load,
    input logic [1:0] log_kind,
    input logic [5:0] int_event
);

  logic loading;
  assign loading = rst_n && log_load;

  // Events of this cycle
  logic errlog_cell_corr_event;
  logic errlog_cell_uncorr_event;
  logic errlog_table_corr_event;
  logic errlog_table_uncorr_event;
  logic int_lenerr_event;
  logic int_malformed_event;
  logic int_ecc_corr_event;
  logic int_ecc_uncorr_event;
  logic int_fatal_event;
  logic int_drained_event;

  assign errlog_cell_corr_event = loading && log_kind == `LPPS_ERR_CELL_CORR;
  assign errlog_cell_uncorr_event = loading && log_kind == `LPPS_ERR_CELL_UNCORR;
  assign errlog_table_corr_event = loading && log_kind == `LPPS_ERR_TABLE_CORR;
  assign errlog_table_uncorr_event = loading && log_kind == `LPPS_ERR_TABLE_UNCORR;
  assign int_lenerr_event = rst_n && int_event[0];
  assign int_malformed_event = rst_n && int_event[1];
  assign int_ecc_corr_event = rst_n && int_event[2];
  assign int_ecc_uncorr_event = rst_n && int_event[3];
  assign int_fatal_event = rst_n && int_event[4];
  assign int_drained_event = rst_n && int_event[5];

  covergroup cg_csr_errlog with function sample (
      bit errlog_cell_corr,
      bit errlog_cell_uncorr,
      bit errlog_table_corr,
      bit errlog_table_uncorr,
      bit int_lenerr,
      bit int_malformed,
      bit int_ecc_corr,
      bit int_ecc_uncorr,
      bit int_fatal,
      bit int_drained
  );
    c_errlog_cell_corr: coverpoint errlog_cell_corr {bins hit = {1};}
    c_errlog_cell_uncorr: coverpoint errlog_cell_uncorr {bins hit = {1};}
    c_errlog_table_corr: coverpoint errlog_table_corr {bins hit = {1};}
    c_errlog_table_uncorr: coverpoint errlog_table_uncorr {bins hit = {1};}
    c_int_lenerr: coverpoint int_lenerr {bins hit = {1};}
    c_int_malformed: coverpoint int_malformed {bins hit = {1};}
    c_int_ecc_corr: coverpoint int_ecc_corr {bins hit = {1};}
    c_int_ecc_uncorr: coverpoint int_ecc_uncorr {bins hit = {1};}
    c_int_fatal: coverpoint int_fatal {bins hit = {1};}
    c_int_drained: coverpoint int_drained {bins hit = {1};}
  endgroup

  cg_csr_errlog points = new();

  always @(posedge clk) begin
    points.sample(errlog_cell_corr_event, errlog_cell_uncorr_event, errlog_table_corr_event,
                  errlog_table_uncorr_event, int_lenerr_event, int_malformed_event,
                  int_ecc_corr_event, int_ecc_uncorr_event, int_fatal_event, int_drained_event);
  end

endmodule

bind lpps_csr_errlog lpps_csr_errlog_cover u_errlog_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .log_load (errlog_load),
    .log_kind (error_kind_reg),
    .int_event(int_event)
);

// Register block: refused accesses, as decoded in the setup phase. The pool
// reasons are worked out here from the register values and the write data.
module lpps_csr_cover #(
    parameter int NUM_CLASSES = 4,
    parameter int LMAX        = 144,
    parameter int EBUF_CELLS  = 2048,
    parameter int CNT_W       = 12
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         decode,
    input logic                         write,
    input logic                         in_map,
    input logic                         read_only,
    input logic                         refused,
    input logic                         isch_weight,
    input logic                         reseq_weight,
    input logic                         pool_min,
    input logic                         pool_cap,
    input logic [                  1:0] class_index,
    input logic [            CNT_W-1:0] data,
    input logic [                  1:0] strobe,
    input logic [NUM_CLASSES*CNT_W-1:0] min_values,
    input logic [NUM_CLASSES*CNT_W-1:0] cap_values
);

  int current_min;
  int current_cap;
  int new_value;
  int other_mins;

  logic [CNT_W-1:0] mask;
  assign mask = {{(CNT_W - 8) {strobe[1]}}, {8{strobe[0]}}};

  always_comb begin
    current_min = int'(min_values[class_index*CNT_W+:CNT_W]);
    current_cap = int'(cap_values[class_index*CNT_W+:CNT_W]);
    new_value   = pool_min ? current_min : current_cap;
    new_value   = int'((CNT_W'(new_value) & ~mask) | (data & mask));
    other_mins  = 0;
    for (int other = 0; other < NUM_CLASSES; other++) begin
      if (other != int'(class_index)) other_mins += int'(min_values[other*CNT_W+:CNT_W]);
    end
  end

  logic decoding;
  logic refused_write;
  assign decoding      = rst_n && decode;
  assign refused_write = decoding && write && refused;

  // Events of this cycle
  logic refused_write_outside_map_event;
  logic refused_read_outside_map_event;
  logic refused_read_only_event;
  logic refused_isch_weight_zero_event;
  logic refused_reseq_weight_zero_event;
  logic refused_pool_min_below_lmax_event;
  logic refused_pool_min_above_cap_event;
  logic refused_pool_min_sum_event;
  logic refused_pool_cap_below_min_event;
  logic refused_pool_cap_above_ebuf_event;

  assign refused_write_outside_map_event = decoding && write && !in_map;
  assign refused_read_outside_map_event = decoding && !write && !in_map;
  assign refused_read_only_event = decoding && write && in_map && read_only;
  assign refused_isch_weight_zero_event = refused_write && isch_weight;
  assign refused_reseq_weight_zero_event = refused_write && reseq_weight;
  assign refused_pool_min_below_lmax_event = refused_write && pool_min && new_value < LMAX;
  assign refused_pool_min_above_cap_event = refused_write && pool_min && new_value > current_cap;
  assign refused_pool_min_sum_event = refused_write && pool_min &&
      other_mins + new_value > EBUF_CELLS;
  assign refused_pool_cap_below_min_event = refused_write && pool_cap && new_value < current_min;
  assign refused_pool_cap_above_ebuf_event = refused_write && pool_cap && new_value > EBUF_CELLS;

  covergroup cg_csr with function sample (
      bit refused_write_outside_map,
      bit refused_read_outside_map,
      bit refused_read_only,
      bit refused_isch_weight_zero,
      bit refused_reseq_weight_zero,
      bit refused_pool_min_below_lmax,
      bit refused_pool_min_above_cap,
      bit refused_pool_min_sum,
      bit refused_pool_cap_below_min,
      bit refused_pool_cap_above_ebuf
  );
    c_refused_write_outside_map: coverpoint refused_write_outside_map {bins hit = {1};}
    c_refused_read_outside_map: coverpoint refused_read_outside_map {bins hit = {1};}
    c_refused_read_only: coverpoint refused_read_only {bins hit = {1};}
    c_refused_isch_weight_zero: coverpoint refused_isch_weight_zero {bins hit = {1};}
    c_refused_reseq_weight_zero: coverpoint refused_reseq_weight_zero {bins hit = {1};}
    c_refused_pool_min_below_lmax: coverpoint refused_pool_min_below_lmax {bins hit = {1};}
    c_refused_pool_min_above_cap: coverpoint refused_pool_min_above_cap {bins hit = {1};}
    c_refused_pool_min_sum: coverpoint refused_pool_min_sum {bins hit = {1};}
    c_refused_pool_cap_below_min: coverpoint refused_pool_cap_below_min {bins hit = {1};}
    c_refused_pool_cap_above_ebuf: coverpoint refused_pool_cap_above_ebuf {bins hit = {1};}
  endgroup

  cg_csr points = new();

  always @(posedge clk) begin
    points.sample(refused_write_outside_map_event, refused_read_outside_map_event,
                  refused_read_only_event, refused_isch_weight_zero_event,
                  refused_reseq_weight_zero_event, refused_pool_min_below_lmax_event,
                  refused_pool_min_above_cap_event, refused_pool_min_sum_event,
                  refused_pool_cap_below_min_event, refused_pool_cap_above_ebuf_event);
  end

endmodule

bind lpps_csr lpps_csr_cover #(
    .NUM_CLASSES(NUM_CLASSES),
    .LMAX       (LMAX),
    .EBUF_CELLS (EBUF_CELLS),
    .CNT_W      (`LPPS_CNT_W)
) u_csr_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .decode      (decode_load),
    .write       (s_apb_pwrite),
    .in_map      (|select),
    .read_only   (read_only),
    .refused     (value_refused),
    .isch_weight (select[SEL_ISCH_WEIGHT]),
    .reseq_weight(select[SEL_RESEQ_WEIGHT]),
    .pool_min    (select[SEL_POOL_MIN]),
    .pool_cap    (select[SEL_POOL_CAP]),
    .class_index (class_field),
    .data        (s_apb_pwdata[`LPPS_CNT_W-1:0]),
    .strobe      (s_apb_pstrb[1:0]),
    .min_values  (cfg_pool_min),
    .cap_values  (cfg_pool_cap)
);

// Core: a plane disabled while a cell is half written into one of its
// crosspoints, or while a packet copy is part way into it
module lpps_top_cover #(
    parameter int NUM_PORTS  = 16,
    parameter int NUM_PLANES = 4,
    parameter int HDR_W      = 39
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                NUM_PLANES-1:0] plane_enable,
    input logic [      NUM_PLANES*NUM_PORTS-1:0] pin_valid,
    input logic [      NUM_PLANES*NUM_PORTS-1:0] pin_sop,
    input logic [NUM_PLANES*NUM_PORTS*HDR_W-1:0] pin_hdr
);

  localparam int PAIRS = NUM_PLANES * NUM_PORTS;

  logic [PAIRS-1:0] in_packet;
  logic             mid_cell_disabled;
  logic             mid_packet_disabled;

  // A copy is part way in from its first cell until its last cell starts
  always_ff @(posedge clk) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (!rst_n) begin
        in_packet[pair] <= 1'b0;
      end else if (pin_valid[pair] && pin_sop[pair]) begin
        in_packet[pair] <= !pin_hdr[pair*HDR_W+`LPPS_HDR_LAST];
      end
    end
  end

  always_comb begin
    mid_cell_disabled   = 1'b0;
    mid_packet_disabled = 1'b0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (!plane_enable[pair/NUM_PORTS]) begin
        if (pin_valid[pair] && !pin_sop[pair]) mid_cell_disabled = 1'b1;
        if (in_packet[pair]) mid_packet_disabled = 1'b1;
      end
    end
  end

  // Events of this cycle
  logic drain_mid_cell_event;
  logic drain_mid_packet_event;

  assign drain_mid_cell_event   = rst_n && mid_cell_disabled;
  assign drain_mid_packet_event = rst_n && mid_packet_disabled;

  covergroup cg_top with function sample (bit drain_mid_cell, bit drain_mid_packet);
    c_drain_mid_cell: coverpoint drain_mid_cell {bins hit = {1};}
    c_drain_mid_packet: coverpoint drain_mid_packet {bins hit = {1};}
  endgroup

  cg_top points = new();

  always @(posedge clk) begin
    points.sample(drain_mid_cell_event, drain_mid_packet_event);
  end

endmodule

bind lpps_top lpps_top_cover #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_PLANES(NUM_PLANES),
    .HDR_W     (`LPPS_HDR_W)
) u_top_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .plane_enable(u_port_side.cfg_plane_enable),
    .pin_valid   (pin_valid),
    .pin_sop     (pin_sop),
    .pin_hdr     (pin_hdr)
);

// Port die lanes of one plane: link events and the plane coming up
module lpps_port_die_plane_cover #(
    parameter int NUM_PORTS = 16
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_PORTS-1:0] lane_up,
    input logic [NUM_PORTS-1:0] link_down,
    input logic [NUM_PORTS-1:0] crc_err,
    input logic [NUM_PORTS-1:0] nak,
    input logic [NUM_PORTS-1:0] replay,
    input logic                 plane_avail,
    input logic                 plane_empty
);

  logic [NUM_PORTS-1:0] lane_up_last;
  logic                 avail_last;
  logic                 empty_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_up_last <= '0;
      avail_last   <= 1'b0;
      empty_last   <= 1'b0;
    end else begin
      lane_up_last <= lane_up;
      avail_last   <= plane_avail;
      empty_last   <= plane_empty;
    end
  end

  // Events of this cycle
  logic link_down_while_up_event;
  logic link_crc_error_event;
  logic link_nak_sent_event;
  logic link_replay_event;
  logic link_plane_up_event;
  logic link_plane_drained_event;

  assign link_down_while_up_event = rst_n && |(link_down & lane_up_last);
  assign link_crc_error_event     = rst_n && |crc_err;
  assign link_nak_sent_event      = rst_n && |nak;
  assign link_replay_event        = rst_n && |replay;
  assign link_plane_up_event      = rst_n && plane_avail && !avail_last;
  assign link_plane_drained_event = rst_n && plane_avail && plane_empty && !empty_last;

  covergroup cg_port_die_plane with function sample (
      bit link_down_while_up,
      bit link_crc_error,
      bit link_nak_sent,
      bit link_replay,
      bit link_plane_up,
      bit link_plane_drained
  );
    c_link_down_while_up: coverpoint link_down_while_up {bins hit = {1};}
    c_link_crc_error: coverpoint link_crc_error {bins hit = {1};}
    c_link_nak_sent: coverpoint link_nak_sent {bins hit = {1};}
    c_link_replay: coverpoint link_replay {bins hit = {1};}
    c_link_plane_up: coverpoint link_plane_up {bins hit = {1};}
    c_link_plane_drained: coverpoint link_plane_drained {bins hit = {1};}
  endgroup

  cg_port_die_plane points = new();

  always @(posedge clk) begin
    points.sample(link_down_while_up_event, link_crc_error_event, link_nak_sent_event,
                  link_replay_event, link_plane_up_event, link_plane_drained_event);
  end

endmodule

bind lpps_port_die_plane lpps_port_die_plane_cover #(
    .NUM_PORTS(NUM_PORTS)
) u_plane_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .lane_up    (m_lane_up),
    .link_down  (m_link_down),
    .crc_err    (m_link_crc_err),
    .nak        (m_link_nak),
    .replay     (m_link_replay),
    .plane_avail(m_plane_avail),
    .plane_empty(m_plane_empty)
);

// Link registers of the port die: the effective enable back after a down,
// and a plane going down while in use
module lpps_csr_link_cover #(
    parameter int NUM_PLANES = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_PLANES-1:0] plane_down,
    input logic [NUM_PLANES-1:0] plane_enable,
    input logic [NUM_PLANES-1:0] in_use
);

  logic [NUM_PLANES-1:0] enable_last;
  logic [NUM_PLANES-1:0] had_down;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_last <= '0;
      had_down    <= '0;
    end else begin
      enable_last <= plane_enable;
      had_down    <= had_down | plane_down;
    end
  end

  logic link_enable_after_down_event;
  logic link_fatal_down_event;

  assign link_enable_after_down_event = rst_n && |(plane_enable & ~enable_last & had_down);
  assign link_fatal_down_event        = rst_n && |(plane_down & in_use);

  covergroup cg_csr_link with function sample (bit link_enable_after_down, bit link_fatal_down);
    c_link_enable_after_down: coverpoint link_enable_after_down {bins hit = {1};}
    c_link_fatal_down: coverpoint link_fatal_down {bins hit = {1};}
  endgroup

  cg_csr_link points = new();

  always @(posedge clk) begin
    points.sample(link_enable_after_down_event, link_fatal_down_event);
  end

endmodule

bind lpps_csr_link lpps_csr_link_cover #(
    .NUM_PLANES(NUM_PLANES)
) u_link_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .plane_down  (s_plane_down),
    .plane_enable(enable_reg),
    .in_use      (in_use_reg)
);

// Dispatcher at eight planes: every plane ties for the lead in a group that
// has dispatched before, and a disabled plane keeps the zero offset while
// every enabled offset is above it
module lpps_disp_planes_cover #(
    parameter int NUM_PLANES = 8,
    parameter int OFFSET_W   = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           upd_valid,
    input logic [         NUM_PLANES-1:0] upd_enable,
    input logic [         NUM_PLANES-1:0] fresh,
    input logic [NUM_PLANES*OFFSET_W-1:0] offsets,
    input logic [                   11:0] upd_seq
);

  logic all_equal;
  logic zero_disabled;
  logic enabled_above_zero;

  always_comb begin
    all_equal          = 1'b1;
    zero_disabled      = 1'b0;
    enabled_above_zero = |upd_enable;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (offsets[plane*OFFSET_W+:OFFSET_W] != offsets[0+:OFFSET_W]) all_equal = 1'b0;
      if (!upd_enable[plane] && offsets[plane*OFFSET_W+:OFFSET_W] == '0) zero_disabled = 1'b1;
      if (upd_enable[plane] && offsets[plane*OFFSET_W+:OFFSET_W] == '0) enabled_above_zero = 1'b0;
    end
  end

  // Events of this cycle
  logic disp_eight_plane_tie_event;
  logic disp_zero_plane_disabled_event;

  // A group's first copy is a tie straight from reset, so it does not count
  assign disp_eight_plane_tie_event = rst_n && upd_valid && &fresh && all_equal && upd_seq != '0;
  assign disp_zero_plane_disabled_event = rst_n && upd_valid && zero_disabled && enabled_above_zero;

  covergroup cg_disp_planes with function sample (
      bit disp_eight_plane_tie, bit disp_zero_plane_disabled
  );
    c_disp_eight_plane_tie: coverpoint disp_eight_plane_tie {bins hit = {1};}
    c_disp_zero_plane_disabled: coverpoint disp_zero_plane_disabled {bins hit = {1};}
  endgroup

  cg_disp_planes points = new();

  always @(posedge clk) begin
    points.sample(disp_eight_plane_tie_event, disp_zero_plane_disabled_event);
  end

endmodule

// Completed lists at eight planes: a packet appended to the context whose
// last entry is popped in the same cycle (design review WB-1)
module lpps_reseq_append_cover (
    input logic clk,
    input logic rst_n,
    input logic append,
    input logic last_pop
);

  // Events of this cycle
  logic reseq_append_meets_last_pop_event;

  assign reseq_append_meets_last_pop_event = rst_n && append && last_pop;

  covergroup cg_reseq_append with function sample (bit reseq_append_meets_last_pop);
    c_reseq_append_meets_last_pop: coverpoint reseq_append_meets_last_pop {bins hit = {1};}
  endgroup

  cg_reseq_append points = new();

  always @(posedge clk) begin
    points.sample(reseq_append_meets_last_pop_event);
  end

endmodule

// The three points above are bound in the eight-plane family only, where its
// design review rows apply
`ifdef LPPS_32
bind lpps_disp lpps_disp_planes_cover #(
    .NUM_PLANES(NUM_PLANES),
    .OFFSET_W  (OFFSET_W)
) u_disp_planes_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .upd_valid (upd_valid_reg),
    .upd_enable(upd_enable_reg),
    .fresh     (fresh),
    .offsets   (upd_offset_reg),
    .upd_seq   (upd_seq_reg)
);

bind lpps_reseq_lists lpps_reseq_append_cover u_append_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .append  (s_done_valid),
    .last_pop(pop_hot[done_context] && !ctx_more[done_context])
);
`endif
