// Formal harness for the dispatcher bound
`include "lpps_defs.vh"

module lpps_disp_formal #(
    parameter int LMAX       = 7,
    parameter int NUM_PLANES = 3
) (
    input logic                    clk,
    input logic [  NUM_PLANES-1:0] cfg_plane_enable,
    input logic                    req_valid,
    input logic [`LPPS_PORT_W-1:0] req_dest,
    input logic [             1:0] req_class,
    input logic [             7:0] req_len,
    input logic [             1:0] req_tag,
    input logic [             2:0] watch_pick
);

  localparam int NUM_PORTS = 2;
  localparam int PORT_W = `LPPS_PORT_W;
  localparam int PLANE_W = `LPPS_PLANE_W;
  localparam int NUM_CLASSES = 4;
  localparam int NUM_GROUPS = NUM_PORTS * NUM_CLASSES;
  localparam int OFFSET_W = $clog2(LMAX + 1);
  localparam int COUNT_W = 8;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [OFFSET_W-1:0] offset_t;

  // Reset for the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  logic                  req_ready;
  logic                  res_valid;
  logic [    PORT_W-1:0] res_dest;
  logic [           1:0] res_class;
  logic [   PLANE_W-1:0] res_plane;
  logic [          11:0] res_seq;
  logic [           1:0] res_tag;
  logic [NUM_PLANES-1:0] plane_busy;

  lpps_disp #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_PLANES (NUM_PLANES),
      .NUM_CLASSES(NUM_CLASSES),
      .LMAX       (LMAX),
      .TAG_W      (2)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_plane_enable(cfg_plane_enable),
      .s_req_valid     (req_valid),
      .s_req_ready     (req_ready),
      .s_req_dest      (req_dest),
      .s_req_class     (req_class),
      .s_req_len       (req_len),
      .s_req_tag       (req_tag),
      .s_req_mcast     (1'b0),
      .s_req_dests     ({NUM_PORTS{1'b0}}),
      .m_res_valid     (res_valid),
      .m_res_dest      (res_dest),
      .m_res_class     (res_class),
      .m_res_plane     (res_plane),
      .m_res_seq       (res_seq),
      .m_res_tag       (res_tag),
      .m_plane_busy    (plane_busy)
  );

  // Legal requests
  always_comb begin
    if (rst_n && req_valid) begin
      assume (req_len >= 1 && 32'(req_len) <= LMAX);
      assume (32'(req_dest) < NUM_PORTS);
    end
  end

  // One group is watched, chosen freely in the reset cycle
  logic [2:0] watch;

  always_ff @(posedge clk) begin
    if (!rst_n) watch <= watch_pick;
  end

  // Update stage of the watched group
  logic                     upd_watch;
  logic    [NUM_PLANES-1:0] enable;
  logic    [NUM_PLANES-1:0] rejoin;
  logic    [NUM_PLANES-1:0] fresh;
  logic    [   PLANE_W-1:0] chosen;
  offset_t                  len;
  offset_t                  old_offset[NUM_PLANES];
  offset_t                  new_offset[NUM_PLANES];

  assign upd_watch = rst_n && dut.upd_valid_reg && (dut.upd_group == watch);
  assign enable    = dut.upd_enable_reg;
  assign rejoin    = dut.upd_enable_reg & dut.upd_stale_reg;
  assign fresh     = dut.upd_enable_reg & ~dut.upd_stale_reg;
  assign chosen    = dut.chosen_index;
  assign len       = dut.upd_len_reg;

  always_comb begin
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      old_offset[plane] = dut.upd_offset_reg[plane*OFFSET_W+:OFFSET_W];
      new_offset[plane] = dut.offset_next[plane*OFFSET_W+:OFFSET_W];
    end
  end

  // Reference update from the dispatch rule. A rejoining plane counts with
  // the largest offset of the fresh planes, or 0 when there is none.
  int fresh_max;
  int effective[NUM_PLANES];
  int best;
  int expect_plane;
  int expect_offset[NUM_PLANES];

  always_comb begin
    fresh_max = 0;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (fresh[plane] && int'(old_offset[plane]) > fresh_max) fresh_max = int'(old_offset[plane]);
    end

    best = -1;
    expect_plane = 0;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      effective[plane] = rejoin[plane] ? fresh_max : int'(old_offset[plane]);
      if (enable[plane] && effective[plane] > best) begin
        best = effective[plane];
        expect_plane = plane;
      end
    end

    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (!enable[plane]) begin
        expect_offset[plane] = int'(old_offset[plane]);
      end else if (best >= int'(len)) begin
        expect_offset[plane] = (plane == expect_plane) ? best - int'(len) : effective[plane];
      end else begin
        expect_offset[plane] = (plane == expect_plane) ? 0 : effective[plane] + int'(len) - best;
      end
    end
  end

  // Cells sent per plane since reset, watched group only, modulo 2^COUNT_W.
  // The differences stay far below the modulus, so equality here is exact.
  count_t sent[NUM_PLANES];
  count_t total[NUM_PLANES];
  count_t level;
  logic have_anchor;

  always_comb begin
    have_anchor = 1'b0;
    level = '0;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      total[plane] = sent[plane] + ((chosen == PLANE_W'(plane)) ? COUNT_W'(len) : '0);
    end
    for (int plane = NUM_PLANES - 1; plane >= 0; plane--) begin
      if (fresh[plane]) begin
        have_anchor = 1'b1;
        level = total[plane] + COUNT_W'(new_offset[plane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int plane = 0; plane < NUM_PLANES; plane++) sent[plane] <= '0;
    end else if (upd_watch) begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        sent[plane] <= rejoin[plane] ? level - COUNT_W'(new_offset[plane]) : total[plane];
      end
    end
  end

  // Checks of one update
  always_comb begin
    if (upd_watch) begin
      a_chosen_enabled : assert (32'(chosen) < NUM_PLANES && enable[chosen]);
      a_chosen_rule : assert (int'(chosen) == expect_plane);
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        assert (int'(new_offset[plane]) == expect_offset[plane]);
        assert (32'(new_offset[plane]) <= LMAX);
        if (fresh[plane]) begin
          assert (total[plane] + COUNT_W'(new_offset[plane]) == level);
        end
      end
    end
  end

  // Group state as the next read sees it. The table is written a cycle
  // after the update, so the write-back stage holds the newest value.
  logic [NUM_PLANES*OFFSET_W-1:0] stored_offset[NUM_GROUPS];
  logic [         NUM_PLANES-1:0] stored_stale [NUM_GROUPS];

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (dut.back_valid_reg && (32'(dut.back_group_reg) == group)) begin
        stored_offset[group] = dut.back_offset_reg;
        stored_stale[group]  = dut.back_stale_reg;
      end else begin
        stored_offset[group] = dut.offset_reg[group];
        stored_stale[group]  = dut.stale_reg[group];
      end
    end
  end

  // Group read matches the last write, both bypasses included, in every
  // group
  always_comb begin
    if (rst_n && dut.upd_valid_reg) begin
      a_read_offset : assert (dut.upd_offset_reg == stored_offset[dut.upd_group]);
      a_read_stale : assert (rejoin == (enable & stored_stale[dut.upd_group]));
    end
  end

  // State invariants: range in every group, identity and balance in the
  // watched group over its current planes
  logic    [NUM_PLANES-1:0] current;
  offset_t                  held    [NUM_PLANES];

  assign current = ~stored_stale[watch];

  always_comb begin
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      held[plane] = stored_offset[watch][plane*OFFSET_W+:OFFSET_W];
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        for (int plane = 0; plane < NUM_PLANES; plane++) begin
          assert (32'(stored_offset[group][plane*OFFSET_W+:OFFSET_W]) <= LMAX);
          assert (32'(dut.offset_reg[group][plane*OFFSET_W+:OFFSET_W]) <= LMAX);
        end
      end
      for (int first = 0; first < NUM_PLANES; first++) begin
        for (int second = 0; second < NUM_PLANES; second++) begin
          if (current[first] && current[second]) begin
            assert (sent[first] + COUNT_W'(held[first]) == sent[second] + COUNT_W'(held[second]));
            assert ($signed(
                sent[first] - sent[second]
            ) <= LMAX && $signed(
                sent[first] - sent[second]
            ) >= -LMAX);
          end
        end
      end
    end
  end

  // The result names the plane chosen a cycle before
  logic [PLANE_W-1:0] chosen_reg;
  logic               chosen_watch_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_watch_reg <= 1'b0;
    end else begin
      chosen_watch_reg <= upd_watch;
      chosen_reg       <= chosen;
    end
  end

  always_comb begin
    if (rst_n && chosen_watch_reg) begin
      a_result_plane : assert (res_valid && res_plane == chosen_reg);
    end
  end

endmodule
