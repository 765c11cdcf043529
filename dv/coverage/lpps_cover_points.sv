// Test plan cover points, bound into the units for coverage runs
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

  c_disp_offset_at_lmax :
  cover property (@(posedge clk) disable iff (!rst_n) upd_valid && at_lmax);

  c_disp_lmax_copy_to_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      upd_valid && 32'(upd_len) == LMAX && chosen_zero);

  c_disp_single_behind_lmax :
  cover property (@(posedge clk) disable iff (!rst_n)
      take && bypass && req_len == 8'd1 && 32'(upd_len) == LMAX);

  c_disp_same_group_four_cycles :
  cover property (@(posedge clk) disable iff (!rst_n) take && bypass && same_run == 2'd3);

  c_disp_seq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) upd_valid && upd_seq == 12'hfff);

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

  c_reseq_same_flow_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick_valid && last_valid && pick_flow == last_flow);

  c_reseq_seq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) pick_valid && pick_expected == 12'hfff);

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

  c_ibuf_first_cell_uncorr :
  cover property (@(posedge clk) disable iff (!rst_n) data_valid && first && bad);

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

  c_ebuf_first_cell_uncorr :
  cover property (@(posedge clk) disable iff (!rst_n) first_delay[1] && data_valid && data_err);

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

  c_ecred_pool_at_cap : cover property (@(posedge clk) disable iff (!rst_n) at_cap);

  c_ecred_claims_full : cover property (@(posedge clk) disable iff (!rst_n) used_sum == EBUF_CELLS);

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

  c_errlog_cell_corr :
  cover property (@(posedge clk) disable iff (!rst_n) log_load && log_kind == `LPPS_ERR_CELL_CORR);
  c_errlog_cell_uncorr :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_load && log_kind == `LPPS_ERR_CELL_UNCORR);
  c_errlog_table_corr :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_load && log_kind == `LPPS_ERR_TABLE_CORR);
  c_errlog_table_uncorr :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_load && log_kind == `LPPS_ERR_TABLE_UNCORR);

  c_int_lenerr : cover property (@(posedge clk) disable iff (!rst_n) int_event[0]);
  c_int_malformed : cover property (@(posedge clk) disable iff (!rst_n) int_event[1]);
  c_int_ecc_corr : cover property (@(posedge clk) disable iff (!rst_n) int_event[2]);
  c_int_ecc_uncorr : cover property (@(posedge clk) disable iff (!rst_n) int_event[3]);
  c_int_fatal : cover property (@(posedge clk) disable iff (!rst_n) int_event[4]);
  c_int_drained : cover property (@(posedge clk) disable iff (!rst_n) int_event[5]);

endmodule

bind lpps_csr_errlog lpps_csr_errlog_cover u_errlog_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .log_load (errlog_load),
    .log_kind (error_kind_reg),
    .int_event(int_event)
);

// Register block: refused accesses, as decoded in the setup phase
module lpps_csr_cover (
    input logic clk,
    input logic rst_n,
    input logic decode,
    input logic write,
    input logic in_map,
    input logic read_only,
    input logic refused,
    input logic isch_weight,
    input logic reseq_weight,
    input logic pool
);

  c_refused_outside_map : cover property (@(posedge clk) disable iff (!rst_n) decode && !in_map);
  c_refused_read_only :
  cover property (@(posedge clk) disable iff (!rst_n) decode && write && in_map && read_only);
  c_refused_isch_weight_zero :
  cover property (@(posedge clk) disable iff (!rst_n) decode && write && refused && isch_weight);
  c_refused_reseq_weight_zero :
  cover property (@(posedge clk) disable iff (!rst_n) decode && write && refused && reseq_weight);
  c_refused_pool_size :
  cover property (@(posedge clk) disable iff (!rst_n) decode && write && refused && pool);

endmodule

bind lpps_csr lpps_csr_cover u_csr_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .decode      (decode_load),
    .write       (s_apb_pwrite),
    .in_map      (|select),
    .read_only   (read_only),
    .refused     (value_refused),
    .isch_weight (select[SEL_ISCH_WEIGHT]),
    .reseq_weight(select[SEL_RESEQ_WEIGHT]),
    .pool        (select[SEL_POOL_MIN] || select[SEL_POOL_CAP])
);

// Core: a plane disabled while a cell is half written into one of its
// crosspoints
module lpps_top_cover #(
    parameter int NUM_PORTS  = 16,
    parameter int NUM_PLANES = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [          NUM_PLANES-1:0] plane_enable,
    input logic [NUM_PLANES*NUM_PORTS-1:0] pin_valid,
    input logic [NUM_PLANES*NUM_PORTS-1:0] pin_sop
);

  logic mid_cell_disabled;

  always_comb begin
    mid_cell_disabled = 1'b0;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!plane_enable[plane] && pin_valid[plane*NUM_PORTS+port] &&
            !pin_sop[plane*NUM_PORTS+port]) begin
          mid_cell_disabled = 1'b1;
        end
      end
    end
  end

  c_drain_mid_cell : cover property (@(posedge clk) disable iff (!rst_n) mid_cell_disabled);

endmodule

bind lpps_top lpps_top_cover #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_PLANES(NUM_PLANES)
) u_top_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .plane_enable(cfg_plane_enable),
    .pin_valid   (pin_valid),
    .pin_sop     (pin_sop)
);
