// Checker for lpps_disp
`include "lpps_defs.vh"

module lpps_disp_chk #(
    parameter int NUM_PORTS   = 16,
    parameter int NUM_PLANES  = 4,
    parameter int NUM_CLASSES = 4,
    parameter int LMAX        = 144,
    parameter int TAG_W       = 11,
    parameter int OFFSET_W    = 8,
    parameter int PORT_W      = 4,
    parameter int PLANE_W     = 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [         NUM_PLANES-1:0] cfg_plane_enable,
    input logic                           s_req_valid,
    input logic                           s_req_ready,
    input logic [             PORT_W-1:0] s_req_dest,
    input logic [                    1:0] s_req_class,
    input logic [                    7:0] s_req_len,
    input logic [              TAG_W-1:0] s_req_tag,
    input logic                           s_req_mcast,
    input logic [          NUM_PORTS-1:0] s_req_dests,
    input logic                           m_res_valid,
    input logic [             PORT_W-1:0] m_res_dest,
    input logic [                    1:0] m_res_class,
    input logic [            PLANE_W-1:0] m_res_plane,
    input logic [                   11:0] m_res_seq,
    input logic [              TAG_W-1:0] m_res_tag,
    input logic [         NUM_PLANES-1:0] m_plane_busy,
    // Update stage
    input logic                           upd_valid,
    input logic [NUM_PLANES*OFFSET_W-1:0] upd_offset,
    input logic [NUM_PLANES*OFFSET_W-1:0] offset_next
);

  localparam int NUM_GROUPS = NUM_PORTS * NUM_CLASSES;

  typedef struct packed {
    logic [PORT_W-1:0]     dest;
    logic [1:0]            class_id;
    logic [7:0]            len;
    logic [TAG_W-1:0]      tag;
    logic [NUM_PLANES-1:0] enable;
    logic [NUM_PLANES-1:0] rejoin;
  } copy_t;

  logic                   take;
  logic  [    PORT_W-1:0] req_dest;
  logic  [NUM_PLANES-1:0] enable_seen;
  copy_t                  copy_now;
  copy_t                  copy_upd;
  copy_t                  copy_res;
  logic                   valid_upd;
  logic                   valid_res;
  logic  [NUM_PLANES-1:0] stale         [NUM_GROUPS];
  logic  [  OFFSET_W-1:0] offset_shadow [NUM_GROUPS] [NUM_PLANES];
  int                     sent          [NUM_GROUPS] [NUM_PLANES];
  logic  [          11:0] seq_expected  [NUM_GROUPS];
  int                     updated_plane;

  function automatic int group_of(logic [PORT_W-1:0] dest, logic [1:0] class_id);
    return int'(dest) * NUM_CLASSES + int'(class_id);
  endfunction

  function automatic int offset_at(logic [NUM_PLANES*OFFSET_W-1:0] offsets, int plane);
    return int'(offsets[plane*OFFSET_W+:OFFSET_W]);
  endfunction

  assign take = s_req_valid && s_req_ready;

  // A multicast request stands for its lowest listed destination
  always_comb begin
    req_dest = s_req_dest;
`ifndef LPPS_NO_MCAST
    if (s_req_mcast) begin
      for (int dest = NUM_PORTS - 1; dest >= 0; dest--) begin
        if (s_req_dests[dest]) req_dest = PORT_W'(dest);
      end
    end
`endif
  end

  always_comb begin
    copy_now.dest     = req_dest;
    copy_now.class_id = s_req_class;
    copy_now.len      = s_req_len;
    copy_now.tag      = s_req_tag;
    copy_now.enable   = enable_seen;
    copy_now.rejoin   = stale[group_of(req_dest, s_req_class)] & enable_seen;
  end

  // Request side
  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_req_valid))
  else $error("lpps_disp: s_req_valid is X");

  a_req_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_valid |-> !$isunknown(
      {s_req_dest, s_req_class, s_req_len, s_req_tag}
  ))
  else $error("lpps_disp: request fields are X");

  a_req_len_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> (s_req_len >= 1) && (32'(s_req_len) <= LMAX))
  else $error("lpps_disp: request length %0d outside [1, %0d]", s_req_len, LMAX);

  a_req_dest_range :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> 32'(req_dest) < NUM_PORTS)
  else $error("lpps_disp: request destination %0d outside the build", req_dest);

`ifndef LPPS_NO_MCAST
  a_mcast_dests :
  assert property (@(posedge clk) disable iff (!rst_n) take && s_req_mcast |-> s_req_dests != '0)
  else $error("lpps_disp: multicast request with no destination");
`endif

  // Drain status covers a copy in its result cycle and the cycle after, and
  // nothing else
  logic [NUM_PLANES-1:0] result_planes;
  logic [NUM_PLANES-1:0] result_planes_prev;

  assign result_planes = m_res_valid ? NUM_PLANES'(1) << m_res_plane : '0;

  always_ff @(posedge clk) begin
    result_planes_prev <= rst_n ? result_planes : '0;
  end

  a_busy_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      (result_planes & ~m_plane_busy) == '0 && (result_planes_prev & ~m_plane_busy) == '0)
  else $error("lpps_disp: busy %b misses a result plane", m_plane_busy);

  a_busy_explained :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_plane_busy & ~result_planes & ~result_planes_prev) == '0)
  else $error("lpps_disp: plane busy %b with no copy for it", m_plane_busy);

  // Ready is low exactly while every plane is disabled for this cycle's copies
  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_ready == (|enable_seen))
  else $error("lpps_disp: s_req_ready %b with plane enables %b", s_req_ready, enable_seen);

  // Result timing
  a_res_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_res_valid))
  else $error("lpps_disp: m_res_valid is X");

  a_res_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_valid == valid_res)
  else
    $error(
        "lpps_disp: m_res_valid %b, a request was%s taken two cycles before",
        m_res_valid,
        valid_res ? "" : " not"
    );

  a_res_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_res_valid |-> (m_res_dest == copy_res.dest) && (m_res_class == copy_res.class_id) &&
          (m_res_tag == copy_res.tag))
  else
    $error(
        "lpps_disp: result dest %0d class %0d tag %0h, request had %0d %0d %0h",
        m_res_dest,
        m_res_class,
        m_res_tag,
        copy_res.dest,
        copy_res.class_id,
        copy_res.tag
    );

  a_res_plane_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_valid |-> copy_res.enable[m_res_plane])
  else $error("lpps_disp: copy sent to plane %0d, enables were %b", m_res_plane, copy_res.enable);

  a_upd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid == valid_upd)
  else $error("lpps_disp: update stage out of step with the requests");

  // Offsets stay in [0, LMAX]
  generate
    for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_bound
      a_offset_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          upd_valid |-> 32'(offset_next[plane*OFFSET_W+:OFFSET_W]) <= LMAX)
      else
        $error(
            "lpps_disp: plane %0d offset %0d above LMAX",
            plane,
            offset_next[plane*OFFSET_W+:OFFSET_W]
        );
    end
  endgenerate

  // Shadow state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_seen <= '1;
      valid_upd   <= 1'b0;
      valid_res   <= 1'b0;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        stale[group]        <= '0;
        seq_expected[group] <= '0;
        for (int plane = 0; plane < NUM_PLANES; plane++) begin
          offset_shadow[group][plane] <= '0;
          sent[group][plane]          <= 0;
        end
      end
    end else begin
      enable_seen <= cfg_plane_enable;
      valid_upd   <= take;
      valid_res   <= valid_upd;
      if (take) copy_upd <= copy_now;
      if (valid_upd) copy_res <= copy_upd;

      // A plane disabled in this cycle is stale in every group, and the group
      // taken now keeps exactly the planes its copy could not use. With every
      // plane enabled only the group taken can change, so the other groups
      // are left alone.
      if (enable_seen !== '1) begin
        for (int group = 0; group < NUM_GROUPS; group++) begin
          if (take && group == group_of(req_dest, s_req_class)) begin
            stale[group] <= ~enable_seen;
          end else begin
            stale[group] <= stale[group] | ~enable_seen;
          end
        end
      end else if (take) begin
        stale[group_of(req_dest, s_req_class)] <= '0;
      end

      if (m_res_valid) begin
        int group;
        group = group_of(m_res_dest, m_res_class);
        a_seq_consecutive :
        assert (m_res_seq == seq_expected[group])
        else
          $error(
              "lpps_disp: group %0d sequence %0d, expected %0d",
              group,
              m_res_seq,
              seq_expected[group]
          );
        seq_expected[group] <= m_res_seq + 1'b1;
      end

      if (upd_valid) begin
        check_update();
      end
    end
  end

  // One update against the shadow: the read offsets are the ones last
  // written, the copy went to the largest effective offset, and cells sent
  // plus offset agree over the enabled planes once rejoining planes are
  // rebased.
  task automatic check_update();
    int group;
    int fresh_max;
    int best;
    int chosen;
    int level;
    int anchor;
    int effective[NUM_PLANES];
    int total[NUM_PLANES];
    logic any_fresh;

    group     = group_of(copy_upd.dest, copy_upd.class_id);
    any_fresh = 1'b0;
    fresh_max = 0;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      int read_value;
      read_value = offset_at(upd_offset, plane);
      a_read_matches :
      assert (read_value == int'(offset_shadow[group][plane]))
      else
        $error(
            "lpps_disp: group %0d plane %0d read %0d, last written %0d",
            group,
            plane,
            read_value,
            offset_shadow[group][plane]
        );
      if (copy_upd.enable[plane] && !copy_upd.rejoin[plane]) begin
        if (!any_fresh || offset_at(upd_offset, plane) > fresh_max) begin
          fresh_max = offset_at(upd_offset, plane);
        end
        any_fresh = 1'b1;
      end
    end

    best   = -1;
    chosen = -1;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      effective[plane] = copy_upd.rejoin[plane] ? fresh_max : offset_at(upd_offset, plane);
      if (copy_upd.enable[plane] && effective[plane] > best) begin
        best   = effective[plane];
        chosen = plane;
      end
    end
    updated_plane <= chosen;

    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      total[plane] = sent[group][plane] + ((plane == chosen) ? int'(copy_upd.len) : 0);
      offset_shadow[group][plane] <= offset_next[plane*OFFSET_W+:OFFSET_W];
    end

    // Common value of the fresh planes, or a new one when all rejoin
    anchor = -1;
    for (int plane = NUM_PLANES - 1; plane >= 0; plane--) begin
      if (copy_upd.enable[plane] && !copy_upd.rejoin[plane]) anchor = plane;
    end
    level = (anchor >= 0) ? total[anchor] + offset_at(offset_next, anchor) : 0;

    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (copy_upd.enable[plane]) begin
        if (copy_upd.rejoin[plane]) begin
          total[plane] = level - offset_at(offset_next, plane);
        end
        a_identity :
        assert (total[plane] + offset_at(offset_next, plane) == level)
        else
          $error(
              "lpps_disp: group %0d plane %0d sent %0d plus offset differs from %0d",
              group,
              plane,
              total[plane],
              level
          );
      end else begin
        a_disabled_kept :
        assert (offset_next[plane*OFFSET_W+:OFFSET_W] == upd_offset[plane*OFFSET_W+:OFFSET_W])
        else $error("lpps_disp: disabled plane %0d offset changed in group %0d", plane, group);
      end
      sent[group][plane] <= total[plane];
    end
  endtask

  // Identity and balance over the planes of the copy just written, whose
  // counts are all current after a rebase
  logic identity_ok;
  logic balance_ok;

  always_comb begin
    automatic int group = group_of(copy_res.dest, copy_res.class_id);
    identity_ok = 1'b1;
    balance_ok  = 1'b1;
    for (int first = 0; first < NUM_PLANES; first++) begin
      for (int second = 0; second < NUM_PLANES; second++) begin
        if (copy_res.enable[first] && copy_res.enable[second]) begin
          if (sent[group][first] + int'(offset_shadow[group][first]) !=
              sent[group][second] + int'(offset_shadow[group][second])) begin
            identity_ok = 1'b0;
          end
          if (sent[group][first] - sent[group][second] > LMAX) balance_ok = 1'b0;
        end
      end
    end
  end

  a_identity_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid_res |-> identity_ok)
  else $error("lpps_disp: cells sent plus offset differ across the enabled planes");

  a_balance :
  assert property (@(posedge clk) disable iff (!rst_n) valid_res |-> balance_ok)
  else $error("lpps_disp: cells sent to two enabled planes differ by more than %0d", LMAX);

  // The plane in the result is the one the update stage chose
  a_res_plane_chosen :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_valid |-> 32'(m_res_plane) == updated_plane)
  else
    $error(
        "lpps_disp: result plane %0d, the largest effective offset was plane %0d",
        m_res_plane,
        updated_plane
    );

endmodule

bind lpps_disp lpps_disp_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_PLANES (NUM_PLANES),
    .NUM_CLASSES(NUM_CLASSES),
    .LMAX       (LMAX),
    .TAG_W      (TAG_W),
    .OFFSET_W   (OFFSET_W),
    .PORT_W     (`LPPS_PORT_W),
    .PLANE_W    (`LPPS_PLANE_W)
) u_disp_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_plane_enable(cfg_plane_enable),
    .s_req_valid     (s_req_valid),
    .s_req_ready     (s_req_ready),
    .s_req_dest      (s_req_dest),
    .s_req_class     (s_req_class),
    .s_req_len       (s_req_len),
    .s_req_tag       (s_req_tag),
    .s_req_mcast     (s_req_mcast),
    .s_req_dests     (s_req_dests),
    .m_res_valid     (m_res_valid),
    .m_res_dest      (m_res_dest),
    .m_res_class     (m_res_class),
    .m_res_plane     (m_res_plane),
    .m_res_seq       (m_res_seq),
    .m_res_tag       (m_res_tag),
    .m_plane_busy    (m_plane_busy),
    .upd_valid       (upd_valid_reg),
    .upd_offset      (upd_offset_reg),
    .offset_next     (offset_next)
);
