// lpps_disp against a credit-dispatch model
`include "lpps_defs.vh"

module tb_lpps_disp;

  localparam int NUM_PORTS = `LPPS_NUM_PORTS;
  localparam int NUM_PLANES = `LPPS_NUM_PLANES;
  localparam int NUM_CLASSES = `LPPS_NUM_CLASSES;
  localparam int LMAX = `LPPS_LMAX;
  localparam int TAG_W = $clog2(`LPPS_IBUF_CELLS);
  localparam int NUM_GROUPS = NUM_PORTS * NUM_CLASSES;
  localparam int SEQ_MOD = 1 << `LPPS_SEQ_W;
  localparam int OFFSET_W = $clog2(LMAX + 1);
  localparam int PORT_W = `LPPS_PORT_W;
  localparam int PLANE_W = `LPPS_PLANE_W;
  localparam int MAX_CYCLES = 200000;

  logic                  clk;
  logic                  rst_n;
  logic [NUM_PLANES-1:0] cfg_plane_enable;
  logic                  s_req_valid;
  logic                  s_req_ready;
  logic [    PORT_W-1:0] s_req_dest;
  logic [           1:0] s_req_class;
  logic [           7:0] s_req_len;
  logic [     TAG_W-1:0] s_req_tag;
  logic                  s_req_mcast;
  logic [ NUM_PORTS-1:0] s_req_dests;
  logic                  m_res_valid;
  logic [    PORT_W-1:0] m_res_dest;
  logic [           1:0] m_res_class;
  logic [   PLANE_W-1:0] m_res_plane;
  logic [          11:0] m_res_seq;
  logic [     TAG_W-1:0] m_res_tag;
  logic [NUM_PLANES-1:0] m_plane_busy;

  lpps_disp #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_PLANES (NUM_PLANES),
      .NUM_CLASSES(NUM_CLASSES),
      .LMAX       (LMAX),
      .TAG_W      (TAG_W)
  ) u_dut (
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
      .m_plane_busy    (m_plane_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model state, written from the dispatch rule
  typedef struct {
    int               cycle;
    int               group;
    int               plane;
    int               seq;
    int               len;
    logic [TAG_W-1:0] tag;
    int               offsets[NUM_PLANES];
  } result_t;

  int                       offset                  [NUM_GROUPS] [NUM_PLANES];
  int                       sent                    [NUM_GROUPS] [NUM_PLANES];
  int                       seq                     [NUM_GROUPS];
  logic    [NUM_PLANES-1:0] stale                   [NUM_GROUPS];
  logic    [NUM_PLANES-1:0] enable_prev;
  result_t                  expected                [         $];
  int                       cycle;
  int                       errors;
  int                       copies;

  // Coverage
  int                       offset_at_lmax;
  int                       seq_wraps;
  int                       rejoins;
  int                       double_rejoins;
  int                       waits_all_disabled;
  int                       same_group_back_to_back;
  int                       same_group_two_apart;
  int                       zero_plane_disables;
  int                       last_take_of            [NUM_GROUPS];
  int                       last_take_group;
  int                       last_take_cycle;
  int                       multicast_copies;
  int                       full_fanouts;
  int                       busy_checks;
  logic    [NUM_PLANES-1:0] busy_prev;
  bit                       multicast_on;

  // Identity is checked on the design's stored offsets every cycle while
  // this is set, using the cells seen in its results.
  bit                       identity_every_cycle;
  int                       sent_seen               [NUM_GROUPS] [NUM_PLANES];

  function automatic void fail(input string text);
    errors++;
    $error("%s", text);
  endfunction

  function automatic int group_of(int dest, int class_id);
    return dest * NUM_CLASSES + class_id;
  endfunction

  task automatic model_reset();
    for (int group = 0; group < NUM_GROUPS; group++) begin
      seq[group]   = 0;
      stale[group] = '0;
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        offset[group][plane]    = 0;
        sent[group][plane]      = 0;
        sent_seen[group][plane] = 0;
      end
    end
    enable_prev = '1;
    busy_prev   = '0;
    expected.delete();
    last_take_group = -1;
    for (int group = 0; group < NUM_GROUPS; group++) last_take_of[group] = -10;
  endtask

  // One copy by the rule: rejoining planes take the largest fresh offset,
  // the copy goes to the largest offset (lowest index on a tie), and a
  // shortfall is spread over the other enabled planes.
  function automatic int model_dispatch(int group, int len, logic [NUM_PLANES-1:0] enable);
    int fresh_max;
    int plane;
    int level;
    logic [NUM_PLANES-1:0] rejoin;

    rejoin    = stale[group] & enable;
    fresh_max = 0;
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (enable[p] && !rejoin[p] && offset[group][p] > fresh_max) fresh_max = offset[group][p];
    end
    if ($countones(rejoin) != 0) begin
      rejoins++;
      if ($countones(rejoin) > 1) double_rejoins++;
      level = 0;
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (enable[p] && !rejoin[p]) begin
          level = sent[group][p] + offset[group][p];
          break;
        end
      end
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (rejoin[p]) begin
          offset[group][p] = fresh_max;
          sent[group][p]   = level - fresh_max;
        end
      end
    end

    plane = -1;
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (enable[p] && (plane < 0 || offset[group][p] > offset[group][plane])) plane = p;
    end

    if (offset[group][plane] >= len) begin
      offset[group][plane] -= len;
    end else begin
      int shortfall;
      shortfall = len - offset[group][plane];
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (enable[p] && p != plane) offset[group][p] += shortfall;
      end
      offset[group][plane] = 0;
    end
    sent[group][plane] += len;
    stale[group] = '0;

    // Model invariants
    level = -1;
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (enable[p]) begin
        if (offset[group][p] < 0 || offset[group][p] > LMAX) begin
          fail($sformatf(
               "model: group %0d plane %0d offset %0d outside [0, LMAX]", group, p, offset[group][p]
               ));
        end
        if (offset[group][p] == LMAX) offset_at_lmax++;
        if (level < 0) level = sent[group][p] + offset[group][p];
        else if (sent[group][p] + offset[group][p] != level) begin
          fail($sformatf("model: identity broken in group %0d plane %0d", group, p));
        end
      end
    end
    return plane;
  endfunction

  function automatic int lowest_dest(logic [NUM_PORTS-1:0] dests);
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      if (dests[dest]) return dest;
    end
    return -1;
  endfunction

  // Stimulus driven on the falling edge. The destination bitmap of a unicast
  // request is noise, which the dispatcher must ignore.
  task automatic request(input int dest, input int class_id, input int len);
    @(negedge clk);
    s_req_valid = 1'b1;
    s_req_dest  = PORT_W'(dest);
    s_req_class = 2'(class_id);
    s_req_len   = 8'(len);
    s_req_tag   = TAG_W'($urandom);
    s_req_mcast = 1'b0;
    s_req_dests = NUM_PORTS'($urandom);
    @(posedge clk);
    while (!s_req_ready) @(posedge clk);
  endtask

  // A multicast packet as the input buffer offers it: one handshake per copy,
  // with the destinations still to go. The unicast destination is noise.
  task automatic request_multicast(input logic [NUM_PORTS-1:0] dests, input int class_id,
                                   input int len);
    logic [NUM_PORTS-1:0] remaining;
    logic [    TAG_W-1:0] tag;
    remaining = dests;
    tag = TAG_W'($urandom);
    if (remaining == '1) full_fanouts++;
    while (remaining != '0) begin
      @(negedge clk);
      s_req_valid = 1'b1;
      s_req_dest  = PORT_W'($urandom);
      s_req_class = 2'(class_id);
      s_req_len   = 8'(len);
      s_req_tag   = tag;
      s_req_mcast = 1'b1;
      s_req_dests = remaining;
      @(posedge clk);
      while (!s_req_ready) @(posedge clk);
      remaining &= remaining - 1'b1;
    end
  endtask

  task automatic idle(input int cycles);
    @(negedge clk);
    s_req_valid = 1'b0;
    s_req_mcast = 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic set_enable(input logic [NUM_PLANES-1:0] value);
    @(negedge clk);
    cfg_plane_enable = value;
  endtask

  task automatic drain();
    idle(4);
  endtask

  // Checks and model steps on the rising edge
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
    end else begin
      logic [NUM_PLANES-1:0] enable_now;

      // Copies dispatched now use the enables seen one cycle earlier
      enable_now  = enable_prev;
      enable_prev = cfg_plane_enable;

      if (s_req_ready !== (|enable_now)) begin
        fail($sformatf("s_req_ready %b with enables %b", s_req_ready, enable_now));
      end
      if (s_req_valid && !s_req_ready) waits_all_disabled++;

      // Drain status: the plane of a copy in its result cycle and in the
      // cycle after, one cycle behind the update and result of the copy
      begin
        logic [NUM_PLANES-1:0] busy_now;
        busy_now = '0;
        foreach (expected[n]) begin
          if (expected[n].cycle == cycle || expected[n].cycle == cycle + 1) begin
            busy_now[expected[n].plane] = 1'b1;
          end
        end
        if (m_plane_busy !== busy_prev) begin
          fail($sformatf("cycle %0d: m_plane_busy %b, expected %b", cycle, m_plane_busy, busy_prev
               ));
        end
        if (busy_prev != '0) busy_checks++;
        busy_prev = busy_now;
      end

      // Results due now
      if (expected.size() != 0 && expected[0].cycle == cycle) begin
        result_t want;
        want = expected.pop_front();
        if (m_res_valid !== 1'b1) begin
          fail($sformatf("no result in cycle %0d for group %0d", cycle, want.group));
        end else begin
          if (group_of(
                  int'(m_res_dest), int'(m_res_class)
              ) != want.group || m_res_plane != PLANE_W'(want.plane) ||
                  int'(m_res_seq) != want.seq || m_res_tag !== want.tag) begin
            fail($sformatf(
                 "group %0d: result dest %0d class %0d plane %0d seq %0d tag %0h, expected plane %0d seq %0d tag %0h",
                 want.group,
                 m_res_dest,
                 m_res_class,
                 m_res_plane,
                 m_res_seq,
                 m_res_tag,
                 want.plane,
                 want.seq,
                 want.tag
                 ));
          end
          for (int p = 0; p < NUM_PLANES; p++) begin
            if (stored_offset(want.group, p) != want.offsets[p]) begin
              fail($sformatf(
                   "group %0d plane %0d stored offset %0d, model %0d",
                   want.group,
                   p,
                   stored_offset(
                       want.group, p
                   ),
                   want.offsets[p]
                   ));
            end
          end
          sent_seen[want.group][want.plane] += want.len;
        end
      end else if (m_res_valid !== 1'b0) begin
        fail($sformatf("unexpected result in cycle %0d", cycle));
      end

      if (identity_every_cycle) check_identity();

      // A copy taken now
      if (s_req_valid && s_req_ready) begin
        result_t want;
        int group;
        int dest;
        dest  = s_req_mcast ? lowest_dest(s_req_dests) : int'(s_req_dest);
        group = group_of(dest, int'(s_req_class));
        if (s_req_mcast) multicast_copies++;
        if (group == last_take_group && last_take_cycle == cycle - 1) same_group_back_to_back++;
        if (last_take_of[group] == cycle - 2) same_group_two_apart++;
        last_take_of[group] = cycle;
        last_take_group     = group;
        last_take_cycle     = cycle;
        want.cycle          = cycle + 2;
        want.group          = group;
        want.plane          = model_dispatch(group, int'(s_req_len), enable_now);
        want.seq            = seq[group];
        want.tag            = s_req_tag;
        for (int p = 0; p < NUM_PLANES; p++) want.offsets[p] = offset[group][p];
        want.len = int'(s_req_len);
        if (seq[group] == SEQ_MOD - 1) seq_wraps++;
        seq[group] = (seq[group] + 1) % SEQ_MOD;
        expected.push_back(want);
        copies++;
      end

      // Planes disabled now are stale everywhere
      for (int group = 0; group < NUM_GROUPS; group++) begin
        stale[group] = stale[group] | ~enable_now;
      end
    end
  end

  // Cells seen in results plus stored offsets agree over the planes. Only
  // used while every plane stays enabled.
  // Offset of a group as the next read sees it. The table is written a
  // cycle after the update, so the write-back stage holds the newest value.
  function automatic int stored_offset(input int group, input int plane);
    if (u_dut.back_valid_reg && int'(u_dut.back_group_reg) == group) begin
      return int'(u_dut.back_offset_reg[plane*OFFSET_W+:OFFSET_W]);
    end
    return int'(u_dut.offset_reg[group][plane*OFFSET_W+:OFFSET_W]);
  endfunction

  task automatic check_identity();
    for (int group = 0; group < NUM_GROUPS; group++) begin
      int level;
      level = sent_seen[group][0] + stored_offset(group, 0);
      for (int p = 1; p < NUM_PLANES; p++) begin
        int value;
        value = sent_seen[group][p] + stored_offset(group, p);
        if (value != level) begin
          fail($sformatf(
               "cycle %0d group %0d: plane %0d sent + offset %0d, plane 0 %0d",
               cycle,
               group,
               p,
               value,
               level
               ));
        end
      end
    end
  endtask

  // Enables with the listed planes off, or with only them on
  function automatic logic [NUM_PLANES-1:0] without(input int first, input int second = -1);
    without = '1;
    without[first] = 1'b0;
    if (second >= 0) without[second] = 1'b0;
  endfunction

  function automatic logic [NUM_PLANES-1:0] only(input int first, input int second = -1);
    only = '0;
    only[first] = 1'b1;
    if (second >= 0) only[second] = 1'b1;
  endfunction

  // Sends packets of the given lengths to one group, back to back, and
  // compares the planes of their results with a plan worked out by hand
  task automatic expect_planes(input string name, input int dest, input int class_id,
                               input int lens[$], input int plan[$]);
    int seen[$];
    fork
      begin
        foreach (lens[n]) request(dest, class_id, lens[n]);
        idle(1);
      end
      begin
        while (seen.size() < plan.size()) begin
          @(posedge clk);
          if (m_res_valid && group_of(
                  int'(m_res_dest), int'(m_res_class)
              ) == group_of(
                  dest, class_id
              )) begin
            seen.push_back(int'(m_res_plane));
          end
        end
      end
    join
    foreach (plan[n]) begin
      if (seen[n] != plan[n]) begin
        fail($sformatf("%s: copy %0d went to plane %0d, expected %0d", name, n, seen[n], plan[n]));
      end
    end
    drain();
  endtask

  task automatic expect_offsets(input string name, input int group, input int want[NUM_PLANES]);
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (stored_offset(group, p) != want[p]) begin
        fail($sformatf(
             "%s: group %0d plane %0d offset %0d, expected %0d",
             name,
             group,
             p,
             stored_offset(
                 group, p
             ),
             want[p]
             ));
      end
    end
  endtask

  // From all offsets 0, K - 1 packets of LMAX leave the last plane at LMAX
  // and the others at 0. The last plane then takes LMAX single cells, and
  // with K - 1 single cells and one more LMAX packet the cells sent to two
  // planes over the interval differ by 2 LMAX - 1 while the identity holds.
  task automatic counterexample(input int dest, input int class_id);
    int lens[$];
    int plan[$];
    int want[NUM_PLANES];
    for (int p = 0; p < NUM_PLANES - 1; p++) begin
      lens.push_back(LMAX);
      plan.push_back(p);
    end
    expect_planes("counterexample", dest, class_id, lens, plan);
    for (int p = 0; p < NUM_PLANES; p++) want[p] = (p == NUM_PLANES - 1) ? LMAX : 0;
    expect_offsets("counterexample", group_of(dest, class_id), want);

    lens.delete();
    plan.delete();
    for (int n = 0; n < LMAX; n++) begin
      lens.push_back(1);
      plan.push_back(NUM_PLANES - 1);
    end
    for (int p = 0; p < NUM_PLANES - 1; p++) begin
      lens.push_back(1);
      plan.push_back(p);
    end
    lens.push_back(LMAX);
    plan.push_back(NUM_PLANES - 1);
    expect_planes("counterexample", dest, class_id, lens, plan);
  endtask

  // Single cells from all offsets equal go round the planes in index order,
  // because every pick is a tie that the lowest index wins
  task automatic ties(input int dest, input int class_id);
    int lens[$];
    int plan[$];
    for (int n = 0; n < 3 * NUM_PLANES; n++) begin
      lens.push_back(1);
      plan.push_back(n % NUM_PLANES);
    end
    expect_planes("ties", dest, class_id, lens, plan);
  endtask

  // Copies of one group one and two cycles apart, with another group between
  task automatic group_spacing(input int rounds);
    for (int n = 0; n < rounds; n++) begin
      int first;
      int other;
      first = $urandom_range(NUM_GROUPS - 1);
      other = (first + 1 + $urandom_range(NUM_GROUPS - 2)) % NUM_GROUPS;
      case ($urandom_range(
          2
      ))
        0: begin
          request(first / NUM_CLASSES, first % NUM_CLASSES, $urandom_range(1, LMAX));
          request(other / NUM_CLASSES, other % NUM_CLASSES, $urandom_range(1, LMAX));
          request(first / NUM_CLASSES, first % NUM_CLASSES, $urandom_range(1, LMAX));
        end
        1: begin
          request(first / NUM_CLASSES, first % NUM_CLASSES, $urandom_range(1, LMAX));
          idle(1);
          request(first / NUM_CLASSES, first % NUM_CLASSES, $urandom_range(1, LMAX));
        end
        default: begin
          request(first / NUM_CLASSES, first % NUM_CLASSES, $urandom_range(1, LMAX));
          request(first / NUM_CLASSES, first % NUM_CLASSES, $urandom_range(1, LMAX));
          request(other / NUM_CLASSES, other % NUM_CLASSES, $urandom_range(1, LMAX));
          request(first / NUM_CLASSES, first % NUM_CLASSES, (n % 2 == 0) ? 1 : LMAX);
        end
      endcase
    end
    drain();
  endtask

  // The plane that holds the zero offset is disabled. The smallest enabled
  // offset is then above 0, and the bound and the identity must still hold.
  // When the plane comes back it takes the group's largest offset, ties with
  // the leader and, as the lowest index, takes the next copy.
  task automatic zero_plane();
    int group;
    int want[NUM_PLANES];
    int largest;
    int lens[$];
    int plan[$];

    group = group_of(1 % NUM_PORTS, 0);
    lens.push_back(3);
    plan.push_back(0);
    expect_planes("zero plane", 1 % NUM_PORTS, 0, lens, plan);
    for (int p = 0; p < NUM_PLANES; p++) want[p] = (p == 0) ? 0 : 3;
    expect_offsets("zero plane", group, want);

    set_enable(without(0));
    repeat (2) @(posedge clk);
    zero_plane_disables++;
    lens.delete();
    plan.delete();
    lens.push_back(3);
    plan.push_back(1);
    expect_planes("zero plane disabled", 1 % NUM_PORTS, 0, lens, plan);
    for (int p = 0; p < NUM_PLANES; p++) want[p] = (p <= 1) ? 0 : 3;
    expect_offsets("zero plane disabled", group, want);

    for (int n = 0; n < 300; n++) begin
      request(1 % NUM_PORTS, 0, (n % 3 == 0) ? LMAX : $urandom_range(1, 4));
    end
    drain();

    largest = 0;
    for (int p = 1; p < NUM_PLANES; p++) begin
      if (offset[group][p] > largest) largest = offset[group][p];
    end
    set_enable('1);
    repeat (2) @(posedge clk);
    lens.delete();
    plan.delete();
    lens.push_back(1);
    plan.push_back(0);
    expect_planes("zero plane rejoin", 1 % NUM_PORTS, 0, lens, plan);
    if (stored_offset(group, 0) != ((largest > 0) ? largest - 1 : 0)) begin
      fail($sformatf(
           "zero plane rejoin: plane 0 offset %0d, expected the largest %0d less one",
           stored_offset(
               group, 0
           ),
           largest
           ));
    end

    // The same on random groups, each time on a plane that holds the
    // smallest offset. After a rejoin that need not be 0.
    for (int round = 0; round < 40; round++) begin
      int target;
      int lowest;
      target = $urandom_range(NUM_GROUPS - 1);
      for (int n = 0; n < 20; n++) begin
        request(target / NUM_CLASSES, target % NUM_CLASSES, $urandom_range(1, LMAX));
      end
      drain();
      lowest = NUM_PLANES - 1;
      for (int p = NUM_PLANES - 1; p >= 0; p--) begin
        if (offset[target][p] <= offset[target][lowest]) lowest = p;
      end
      if (offset[target][lowest] == 0) zero_plane_disables++;
      set_enable(without(lowest));
      for (int n = 0; n < 30; n++) begin
        request(target / NUM_CLASSES, target % NUM_CLASSES, (n % 2 == 0) ? LMAX : 1);
      end
      set_enable('1);
      for (int n = 0; n < 10; n++) begin
        request(target / NUM_CLASSES, target % NUM_CLASSES, $urandom_range(1, LMAX));
      end
      drain();
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic directed();
    int dest;
    int class_id;

    // Counterexample sequence with the identity checked every cycle
    identity_every_cycle = 1'b1;
    counterexample(1, 2);

    // Long packets interleaved with single cells push offsets to LMAX
    for (int n = 0; n < 400; n++) begin
      request(2, n % NUM_CLASSES, (($urandom_range(2) == 0) ? 1 : LMAX));
    end
    for (int n = 0; n < 400; n++) begin
      request($urandom_range(NUM_PORTS - 1), $urandom_range(NUM_CLASSES - 1), (($urandom_range(1
              ) == 0) ? 1 : LMAX));
    end

    // One group every cycle
    for (int n = 0; n < 1000; n++) begin
      request(0, 3, $urandom_range(1, LMAX));
    end

    // Sequence wrap
    for (int n = 0; n < SEQ_MOD + 300; n++) begin
      request(NUM_PORTS - 1, 1, (n % 7 == 0) ? LMAX : $urandom_range(1, 4));
    end
    drain();
    identity_every_cycle = 1'b0;

    // Plane 1 then plane 3 disabled and enabled again in that order
    dest                 = 3 % NUM_PORTS;
    class_id             = 0;
    for (int n = 0; n < 50; n++) request(dest, class_id, $urandom_range(1, LMAX));
    set_enable(without(1));
    for (int n = 0; n < 30; n++) request(dest, class_id, $urandom_range(1, LMAX));
    set_enable(without(1, 3));
    for (int n = 0; n < 30; n++) request(dest, class_id, $urandom_range(1, LMAX));
    set_enable(without(3));
    for (int n = 0; n < 30; n++) request(dest ^ 1, class_id, $urandom_range(1, LMAX));
    set_enable('1);
    for (int n = 0; n < 30; n++) request(dest ^ 1, 1, $urandom_range(1, LMAX));
    // First use of the group after both came back
    for (int n = 0; n < 60; n++) request(dest, class_id, $urandom_range(1, LMAX));

    // Every plane disabled: dispatch waits, then resumes with one plane
    set_enable('0);
    fork
      request(dest, 1, 5);
      begin
        repeat (20) @(posedge clk);
        set_enable(only(2));
      end
    join
    for (int n = 0; n < 40; n++) request($urandom_range(1), 1, $urandom_range(1, LMAX));
    set_enable('1);
    for (int n = 0; n < 40; n++) request($urandom_range(1), 1, $urandom_range(1, LMAX));
    drain();

    // Reset clears every group
    apply_reset();
    identity_every_cycle = 1'b1;
    counterexample(1, 2);
    ties(0, 1);
    identity_every_cycle = 1'b0;

    // Copies of one group one and two cycles apart
    group_spacing(600);
  endtask

  // Fan-out order and sequence numbers per destination. Copies leave lowest
  // destination first, one per cycle, and each (dest, class) keeps its own
  // sequence, also against unicast packets of the same groups.
  task automatic multicast_directed();
    int order[$];
    fork
      begin
        request_multicast(NUM_PORTS'(16'hA5A5), 1, 3);
        request_multicast('1, 1, 1);
        request(2, 1, 5);
        request_multicast(NUM_PORTS'(16'h0006), 1, LMAX);
        request_multicast(NUM_PORTS'(16'h0001), 2, 1);
        request(0, 2, 1);
        idle(1);
      end
      begin
        repeat (2) @(posedge clk);
        while (order.size() < $countones(
            NUM_PORTS'(16'hA5A5)
        ) + NUM_PORTS) begin
          @(posedge clk);
          if (m_res_valid) order.push_back(int'(m_res_dest));
        end
      end
    join
    drain();
    for (int n = 1; n < order.size(); n++) begin
      if (order[n] <= order[n-1] && n != $countones(NUM_PORTS'(16'hA5A5))) begin
        fail($sformatf("fan-out order: copy %0d to %0d after %0d", n, order[n], order[n-1]));
      end
    end
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      if (seq[group_of(
              dest, 1
          )] != 1 + int'(NUM_PORTS'(16'hA5A5) >> dest & 1) + int'(dest == 2) +
              int'(dest == 1 || dest == 2)) begin
        fail($sformatf("group (%0d, 1) took %0d sequence numbers", dest, seq[group_of(dest, 1)]));
      end
    end

    // Every plane off while a fan-out is half done
    fork
      request_multicast('1, 3, 7);
      begin
        repeat (5) @(posedge clk);
        set_enable('0);
        repeat (10) @(posedge clk);
        set_enable(only(1, 2));
        repeat (10) @(posedge clk);
        set_enable('1);
      end
    join
    drain();
  endtask

  // Random groups, lengths and enables, with enable writes at least two
  // cycles apart as the register bus allows.
  task automatic random_traffic(input int cycles);
    int busy_percent;
    int hot_group;
    fork
      begin
        for (int n = 0; n < cycles; n++) begin
          if (n % 500 == 0) begin
            busy_percent = $urandom_range(30, 100);
            hot_group    = $urandom_range(NUM_GROUPS - 1);
          end
          if ($urandom_range(99) < busy_percent) begin
            int group;
            int len;
            group = ($urandom_range(3) == 0) ? $urandom_range(NUM_GROUPS - 1) : hot_group;
            case ($urandom_range(
                3
            ))
              0: len = 1;
              1: len = LMAX;
              default: len = $urandom_range(1, LMAX);
            endcase
            if (multicast_on && $urandom_range(9) == 0) begin
              logic [NUM_PORTS-1:0] dests;
              dests = ($urandom_range(4) == 0) ? '1 : NUM_PORTS'($urandom);
              if (dests == '0) dests[group/NUM_CLASSES] = 1'b1;
              request_multicast(dests, group % NUM_CLASSES, len);
            end else begin
              request(group / NUM_CLASSES, group % NUM_CLASSES, len);
            end
          end else begin
            idle(1);
          end
        end
      end
      begin
        for (int n = 0; n < cycles / 60; n++) begin
          repeat ($urandom_range(2, 120)) @(posedge clk);
          if ($urandom_range(9) == 0) set_enable('0);
          else set_enable(NUM_PLANES'($urandom));
        end
        set_enable('1);
      end
    join
    idle(4);
  endtask

  initial begin
    string scenario;
    errors               = 0;
    copies               = 0;
    cycle                = 0;
    identity_every_cycle = 1'b0;
    rst_n                = 1'b0;
    cfg_plane_enable     = '1;
    s_req_valid          = 1'b0;
    s_req_dest           = '0;
    s_req_class          = '0;
    s_req_len            = '0;
    s_req_tag            = '0;
    s_req_mcast          = 1'b0;
    s_req_dests          = '0;
    multicast_on         = 1'b0;
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "directed";

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    if (scenario == "directed") begin
      directed();
      if (offset_at_lmax == 0 || seq_wraps == 0 || rejoins == 0 || double_rejoins == 0 ||
          waits_all_disabled == 0 || same_group_back_to_back < 1000 ||
          same_group_two_apart < 200) begin
        fail($sformatf(
             "cases not reached: at LMAX %0d, wraps %0d, rejoins %0d (double %0d), waits %0d, back to back %0d, two apart %0d",
             offset_at_lmax,
             seq_wraps,
             rejoins,
             double_rejoins,
             waits_all_disabled,
             same_group_back_to_back,
             same_group_two_apart
             ));
      end
    end else if (scenario == "zero_plane") begin
      identity_every_cycle = 1'b0;
      zero_plane();
      if (zero_plane_disables < 20 || offset_at_lmax == 0 || rejoins < 40) begin
        fail($sformatf(
             "cases not reached: zero plane disables %0d, at LMAX %0d, rejoins %0d",
             zero_plane_disables,
             offset_at_lmax,
             rejoins
             ));
      end
    end else if (scenario == "multicast") begin
      multicast_directed();
      multicast_on = 1'b1;
      random_traffic(20000);
      if (multicast_copies < 2000 || full_fanouts < 20 || rejoins < 10 ||
          same_group_back_to_back < 100) begin
        fail($sformatf(
             "cases not reached: multicast copies %0d, full fan-outs %0d, rejoins %0d, back to back %0d",
             multicast_copies,
             full_fanouts,
             rejoins,
             same_group_back_to_back
             ));
      end
    end else begin
      random_traffic(30000);
      if (rejoins < 20 || waits_all_disabled == 0 || same_group_back_to_back < 100) begin
        fail($sformatf(
             "cases not reached: rejoins %0d, waits %0d, back to back %0d",
             rejoins,
             waits_all_disabled,
             same_group_back_to_back
             ));
      end
    end
    if (expected.size() != 0) fail($sformatf("%0d results never came", expected.size()));

    if (busy_checks == 0) fail("drain status never checked with a copy in flight");
    $display(
        "disp %s: %0d copies (%0d multicast), at LMAX %0d, wraps %0d, rejoins %0d (double %0d), waits %0d, back to back %0d, two apart %0d, zero plane disables %0d",
        scenario, copies, multicast_copies, offset_at_lmax, seq_wraps, rejoins, double_rejoins,
        waits_all_disabled, same_group_back_to_back, same_group_two_apart, zero_plane_disables);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
    $fatal(1, "watchdog");
  end

endmodule
