// Unit testbench for lpps_ecred
`include "lpps_defs.vh"

package lpps_ecred_tb_pkg;

  localparam int NUM_PORTS = `LPPS_NUM_PORTS;
  localparam int NUM_PLANES = `LPPS_NUM_PLANES;
  localparam int NUM_CLASSES = `LPPS_NUM_CLASSES;
  localparam int LMAX = `LPPS_LMAX;
  localparam int EBUF_CELLS = `LPPS_EBUF_CELLS;
  localparam int SHORT_GAP = LMAX / 4;

  // Cycle model of the grant arbiter of one output. step() is given what the
  // ports carried in one cycle and returns the grant decided in that cycle,
  // which the arbiter presents in the next. Weights govern the decisions a
  // cycle after the port shows them, caps and lower minimums two cycles
  // after, and a raised minimum can start a step in the cycle after.
  class ecred_model;
    int fifo_len[NUM_CLASSES][NUM_PORTS][$];
    int fifo_plane[NUM_CLASSES][NUM_PORTS][$];
    int in_use[NUM_CLASSES];
    int applied[NUM_CLASSES];
    int wanted[NUM_CLASSES];
    int cap_seen[NUM_CLASSES];
    int cap_used[NUM_CLASSES];
    int weight_seen[NUM_CLASSES];
    int reserved[NUM_PLANES];
    int ranking[NUM_PLANES];
    int deficit[NUM_CLASSES];
    int last_class;
    int debt;
    int drain[NUM_CLASSES];
    bit hold[NUM_CLASSES];
    int held[NUM_CLASSES];
    int pointer[NUM_CLASSES];
    int previous_grant;
    int previous_len;
    bit stepping;
    int step_class;
    int step_min;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (in_use[class_index]) begin
        in_use[class_index] = 0;
        applied[class_index] = LMAX;
        wanted[class_index] = LMAX;
        cap_seen[class_index] = 0;
        cap_used[class_index] = 0;
        weight_seen[class_index] = 0;
        deficit[class_index] = 0;
        drain[class_index] = 0;
        hold[class_index] = 0;
        held[class_index] = 0;
        pointer[class_index] = 0;
        for (int port = 0; port < NUM_PORTS; port++) begin
          fifo_len[class_index][port].delete();
          fifo_plane[class_index][port].delete();
        end
      end
      foreach (reserved[plane]) begin
        reserved[plane] = 0;
        ranking[plane]  = 0;
      end
      last_class = NUM_CLASSES - 1;
      previous_grant = -1;
      previous_len = 0;
      stepping = 0;
      step_class = 0;
      step_min = 0;
      debt = 0;
    endfunction

    // Claims of the store with class c at the given cells in use
    function int claims(int minimum[NUM_CLASSES], int class_index, int cells);
      int total = 0;
      for (int other = 0; other < NUM_CLASSES; other++) begin
        int used = (other == class_index) ? cells : in_use[other];
        total += (used > minimum[other]) ? used : minimum[other];
      end
      return total;
    endfunction

    function bit fit(int class_index, int len);
      return (in_use[class_index] + len <= cap_used[class_index]) &&
          (claims(applied, class_index, in_use[class_index] + len) <= EBUF_CELLS);
    endfunction

    function bit step(bit req_valid[NUM_PORTS], int req_class[NUM_PORTS], int req_len[NUM_PORTS],
                      int req_plane[NUM_PORTS], bit ret_valid, int ret_class, int ret_plane,
                      int cap[NUM_CLASSES], int minimum[NUM_CLASSES], int weight[NUM_CLASSES],
                      output int grant_class, output int grant_input);
      int choice[NUM_CLASSES];
      bit fits[NUM_CLASSES];
      bit eligible[NUM_CLASSES];
      bit active[NUM_CLASSES];
      bit any_active = 0;
      bit step_start = 0;
      int raise_class = -1;
      int spare;
      int grant_len = 0;

      // Candidate head per class: the held input, or round robin over the
      // heads on the least reserved plane among those the class's heads use
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        choice[class_index] = -1;
        fits[class_index]   = 0;
        if (hold[class_index]) begin
          choice[class_index] = held[class_index];
        end else begin
          int best = -1;
          int most = 0;
          foreach (ranking[plane]) if (ranking[plane] > most) most = ranking[plane];
          for (int port = 0; port < NUM_PORTS; port++) begin
            if (fifo_len[class_index][port].size() > 0) begin
              int count = ranking[fifo_plane[class_index][port][0]];
              if (best < 0 || count < best) best = count;
            end
          end
          for (int offset = 0; offset < NUM_PORTS && best >= 0; offset++) begin
            int port = (pointer[class_index] + offset) % NUM_PORTS;
            if (fifo_len[class_index][port].size() > 0 &&
                (best + SHORT_GAP > most || ranking[fifo_plane[class_index][port][0]] == best)) begin
              choice[class_index] = port;
              break;
            end
          end
        end
        if (choice[class_index] >= 0) begin
          fits[class_index] = fit(class_index, fifo_len[class_index][choice[class_index]][0]);
        end
        eligible[class_index] = (choice[class_index] >= 0) && fits[class_index];
        active[class_index] = eligible[class_index] ||
            (choice[class_index] >= 0 && drain[class_index] > 0);
        if (active[class_index]) any_active = 1;
      end

      // A raise step starts when the lowest class with a raise waiting can
      // take spare cells or needs none, and no step is being finished. The
      // step and the cycle after it decide nothing.
      for (int class_index = NUM_CLASSES - 1; class_index >= 0; class_index--) begin
        if (wanted[class_index] > applied[class_index]) raise_class = class_index;
      end
      spare = EBUF_CELLS - claims(applied, -1, 0);
      if (!stepping && raise_class >= 0) begin
        int settled = in_use[raise_class] - ((previous_grant == raise_class) ? previous_len : 0);
        step_start = (spare > 0) || (wanted[raise_class] <= settled);
      end

      // Class by DWRR with overdraft, paced by the debt. A class waiting for
      // its pool to drain takes its turn and grants nothing.
      grant_class = -1;
      grant_input = -1;
      if (debt < LMAX && !stepping && !step_start) begin
        int turn = -1;
        for (int offset = 0; offset < NUM_CLASSES; offset++) begin
          int class_index = (last_class + offset) % NUM_CLASSES;
          if (active[class_index] && deficit[class_index] > 0) begin
            turn = class_index;
            break;
          end
        end
        if (turn < 0 && any_active) begin
          for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
            if (active[class_index]) deficit[class_index] += weight_seen[class_index];
            else if (choice[class_index] < 0 && deficit[class_index] > 0) deficit[class_index] = 0;
          end
          for (int offset = 1; offset <= NUM_CLASSES; offset++) begin
            int class_index = (last_class + offset) % NUM_CLASSES;
            if (active[class_index] && deficit[class_index] > 0) begin
              turn = class_index;
              break;
            end
          end
        end
        if (turn >= 0 && eligible[turn]) grant_class = turn;
      end

      // Hold on a head that does not fit, except right after the class's own
      // grant, whose cells the ranking does not count yet
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (class_index == grant_class) begin
          hold[class_index] = 0;
        end else if (choice[class_index] >= 0 && !fits[class_index] &&
                     class_index != previous_grant) begin
          hold[class_index] = 1;
          held[class_index] = choice[class_index];
        end
      end

      // Next cycle's plane ranking leaves out this cycle's grant and return
      ranking = reserved;
      if (ret_valid) reserved[ret_plane]--;

      // Minimums for the next decision. A step sets its minimum from this
      // cycle's claim and spare cells, and the cycle after applies it.
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (stepping && class_index == step_class) begin
          applied[class_index] = (wanted[class_index] < step_min) ? wanted[class_index] : step_min;
        end else if (wanted[class_index] < applied[class_index]) begin
          applied[class_index] = wanted[class_index];
        end
      end
      if (step_start) begin
        int claim = (in_use[raise_class] > applied[raise_class]) ? in_use[raise_class] :
            applied[raise_class];
        step_class = raise_class;
        step_min   = (wanted[raise_class] < claim + spare) ? wanted[raise_class] : claim + spare;
      end
      stepping = step_start;
      cap_used = cap_seen;
      cap_seen = cap;
      wanted = minimum;
      weight_seen = weight;

      if (grant_class >= 0) begin
        int plane;
        grant_input = choice[grant_class];
        grant_len = fifo_len[grant_class][grant_input].pop_front();
        plane = fifo_plane[grant_class][grant_input].pop_front();
        pointer[grant_class] = (grant_input + 1) % NUM_PORTS;
        deficit[grant_class] -= grant_len;
        last_class = grant_class;
        in_use[grant_class] += grant_len;
        reserved[plane] += grant_len;
      end
      debt = debt - ((debt > 0) ? 1 : 0) + grant_len;
      previous_grant = grant_class;
      previous_len = grant_len;
      if (ret_valid) in_use[ret_class]--;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (ret_valid && ret_class == class_index) drain[class_index] = 8 * LMAX;
        else if (drain[class_index] > 0) drain[class_index]--;
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (req_valid[port]) begin
          fifo_len[req_class[port]][port].push_back(req_len[port]);
          fifo_plane[req_class[port]][port].push_back(req_plane[port]);
        end
      end
      return grant_class >= 0;
    endfunction
  endclass

endpackage

module lpps_ecred_tb;
  import lpps_ecred_tb_pkg::*;

  localparam int CNT_W = `LPPS_CNT_W;
  localparam int WEIGHT_W = `LPPS_WEIGHT_W;
  localparam int LEN_W = `LPPS_LEN_W;
  localparam int CLASS_W = `LPPS_CLASS_W;
  localparam int PLANE_W = `LPPS_PLANE_W;
  localparam int PORT_W = `LPPS_PORT_W;
  localparam int FIFO_DEPTH = `LPPS_REQ_FIFO_DEPTH;
  localparam int PLANE_PERIOD = `LPPS_BEATS_PER_CELL;
  localparam int MAX_CYCLES = 300000;

  logic                            clk;
  logic                            rst_n;
  logic [   NUM_CLASSES*CNT_W-1:0] cfg_pool_min;
  logic [   NUM_CLASSES*CNT_W-1:0] cfg_pool_cap;
  logic [NUM_CLASSES*WEIGHT_W-1:0] cfg_weight;
  logic [           NUM_PORTS-1:0] s_req_valid;
  logic [   NUM_PORTS*CLASS_W-1:0] s_req_class;
  logic [     NUM_PORTS*LEN_W-1:0] s_req_len;
  logic [   NUM_PORTS*PLANE_W-1:0] s_req_plane;
  logic [         NUM_CLASSES-1:0] m_grant_valid;
  logic [  NUM_CLASSES*PORT_W-1:0] m_grant_input;
  logic                            s_ret_valid;
  logic [             CLASS_W-1:0] s_ret_class;
  logic [             PLANE_W-1:0] s_ret_plane;

  lpps_ecred #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_PLANES (NUM_PLANES),
      .NUM_CLASSES(NUM_CLASSES),
      .EBUF_CELLS (EBUF_CELLS),
      .LMAX       (LMAX)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_pool_min (cfg_pool_min),
      .cfg_pool_cap (cfg_pool_cap),
      .cfg_weight   (cfg_weight),
      .s_req_valid  (s_req_valid),
      .s_req_class  (s_req_class),
      .s_req_len    (s_req_len),
      .s_req_plane  (s_req_plane),
      .m_grant_valid(m_grant_valid),
      .m_grant_input(m_grant_input),
      .s_ret_valid  (s_ret_valid),
      .s_ret_class  (s_ret_class),
      .s_ret_plane  (s_ret_plane)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Scenario settings
  string test_name;
  int run_cycles;
  int reset_at;
  int pool_min[NUM_CLASSES];
  int pool_cap[NUM_CLASSES];
  int weight[NUM_CLASSES];
  int sink_percent;
  bit paused[NUM_CLASSES];
  int release_left[NUM_CLASSES];

  // Inputs: packets not yet requested, and requests not yet granted, per flow
  int backlog_len[NUM_PORTS][NUM_CLASSES][$];
  int backlog_plane[NUM_PORTS][NUM_CLASSES][$];
  int pending_len[NUM_PORTS][NUM_CLASSES][$];
  int pending_plane[NUM_PORTS][NUM_CLASSES][$];
  int request_turn[NUM_PORTS];
  int request_percent[NUM_PORTS];
  int offset[NUM_PORTS][NUM_CLASSES][NUM_PLANES];

  // Egress: cells in flight per plane and input, served round robin over
  // the inputs like a crosspoint column, then the output buffer
  int plane_cells[NUM_PLANES][NUM_PORTS][$];
  int plane_turn[NUM_PLANES];
  int buffer_plane[NUM_CLASSES][$];
  longint buffer_stamp[NUM_CLASSES][$];
  longint stamp;

  // What the ports carried in the cycle that is ending
  bit req_valid_now[NUM_PORTS];
  int req_class_now[NUM_PORTS];
  int req_len_now[NUM_PORTS];
  int req_plane_now[NUM_PORTS];
  bit ret_valid_now;
  int ret_class_now;
  int ret_plane_now;

  // Reference
  ecred_model model;
  bit expect_valid;
  int expect_class;
  int expect_input;

  // Results
  longint cycle;
  int errors;
  longint grants_checked;
  longint grant_count[NUM_PORTS][NUM_CLASSES];
  longint cells_granted[NUM_CLASSES];
  longint cells_returned;
  int in_use[NUM_CLASSES];
  int peak_in_use[NUM_CLASSES];
  int measure_start;
  longint measured_cells[NUM_CLASSES];
  longint measured_returns;
  int grant_streak;
  int longest_streak;
  longint returned_cells[NUM_CLASSES];
  longint measured_grants[NUM_CLASSES];
  bit overflow_reported;

  // Plane choice of the credit-based dispatch, per flow
  function automatic int dispatch(int port, int class_index, int len);
    int chosen = 0;
    for (int plane = 1; plane < NUM_PLANES; plane++) begin
      if (offset[port][class_index][plane] > offset[port][class_index][chosen]) chosen = plane;
    end
    if (offset[port][class_index][chosen] >= len) begin
      offset[port][class_index][chosen] -= len;
    end else begin
      int raise = len - offset[port][class_index][chosen];
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (plane != chosen) offset[port][class_index][plane] += raise;
      end
      offset[port][class_index][chosen] = 0;
    end
    return chosen;
  endfunction

  // Packet sources per flow, drawn a few packets ahead of the requests
  int source_left[NUM_PORTS][NUM_CLASSES];
  int source_min [NUM_PORTS][NUM_CLASSES];
  int source_max [NUM_PORTS][NUM_CLASSES];

  task automatic add_packets(int port, int class_index, int count, int min_len, int max_len);
    source_left[port][class_index] = count;
    source_min[port][class_index]  = min_len;
    source_max[port][class_index]  = max_len;
  endtask

  task automatic refill_backlog();
    foreach (source_left[port, class_index]) begin
      while (source_left[port][class_index] > 0 && backlog_len[port][class_index].size() < 8) begin
        int len = $urandom_range(source_min[port][class_index], source_max[port][class_index]);
        // Length 0 asks for the bursty mix: 1, 10 or 24 cells
        if (source_max[port][class_index] == 0) begin
          int draw = $urandom_range(9);
          len = (draw < 6) ? 1 : (draw < 9) ? 10 : 24;
        end
        backlog_len[port][class_index].push_back(len);
        backlog_plane[port][class_index].push_back(dispatch(port, class_index, len));
        source_left[port][class_index]--;
      end
    end
  endtask

  // One packet straight into an input's backlog, requested in this cycle when
  // its FIFO has room
  task automatic offer(int port, int class_index, int len);
    backlog_len[port][class_index].push_back(len);
    backlog_plane[port][class_index].push_back(dispatch(port, class_index, len));
  endtask

  function automatic longint class_grants(int class_index);
    longint total = 0;
    for (int port = 0; port < NUM_PORTS; port++) total += grant_count[port][class_index];
    return total;
  endfunction

  task automatic drive_config();
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      cfg_pool_min[class_index*CNT_W+:CNT_W] <= CNT_W'(pool_min[class_index]);
      cfg_pool_cap[class_index*CNT_W+:CNT_W] <= CNT_W'(pool_cap[class_index]);
      cfg_weight[class_index*WEIGHT_W+:WEIGHT_W] <= WEIGHT_W'(weight[class_index]);
    end
  endtask

  // One cycle of the reference, the stand-ins and the checks
  task automatic step();
    int cap_now[NUM_CLASSES];
    int min_now[NUM_CLASSES];
    int applied_now[NUM_CLASSES];
    int grant_class;
    int grant_input;
    bit grant_seen = 0;

    // Check the grant presented in this cycle
    if (m_grant_valid !== (expect_valid ? (NUM_CLASSES'(1) << expect_class) : '0) ||
        (expect_valid &&
         int'(m_grant_input[expect_class*PORT_W+:PORT_W]) != expect_input)) begin
      $error("cycle %0d: grant %b input %0d, expected %0b class %0d input %0d", cycle,
             m_grant_valid, expect_valid ? m_grant_input[expect_class*PORT_W+:PORT_W] : 0,
             expect_valid, expect_class, expect_input);
      errors++;
    end

    // Reference for this cycle
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      cap_now[class_index] = int'(cfg_pool_cap[class_index*CNT_W+:CNT_W]);
      min_now[class_index] = int'(cfg_pool_min[class_index*CNT_W+:CNT_W]);
    end
    applied_now = model.applied;
    expect_valid = model.step(
        req_valid_now,
        req_class_now,
        req_len_now,
        req_plane_now,
        ret_valid_now,
        ret_class_now,
        ret_plane_now,
        cap_now,
        min_now,
        weight,
        grant_class,
        grant_input
    );
    expect_class = grant_class;
    expect_input = grant_input;

    // Applied minimums of the cycle just decided
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (applied_min(class_index) != applied_now[class_index]) begin
        $error("cycle %0d: class %0d applies minimum %0d, expected %0d", cycle, class_index,
               applied_min(class_index), applied_now[class_index]);
        errors++;
      end
    end

    // Grants reach the inputs and send the cells into the planes
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (m_grant_valid[class_index]) begin
        int port = int'(m_grant_input[class_index*PORT_W+:PORT_W]);
        if (port >= NUM_PORTS || pending_len[port][class_index].size() == 0) begin
          $error("cycle %0d: grant to class %0d input %0d with nothing requested", cycle,
                 class_index, port);
          errors++;
        end else begin
          int len = pending_len[port][class_index].pop_front();
          int plane = pending_plane[port][class_index].pop_front();
          grants_checked++;
          grant_seen = 1;
          grant_count[port][class_index]++;
          cells_granted[class_index] += len;
          in_use[class_index] += len;
          if (in_use[class_index] > peak_in_use[class_index])
            peak_in_use[class_index] = in_use[class_index];
          if (cycle >= measure_start) begin
            measured_cells[class_index] += len;
            measured_grants[class_index]++;
          end
          repeat (len) plane_cells[plane][port].push_back(class_index);
        end
      end
    end
    if (grant_seen) begin
      grant_streak++;
      if (grant_streak > longest_streak) longest_streak = grant_streak;
    end else begin
      grant_streak = 0;
    end
    if (ret_valid_now) begin
      in_use[ret_class_now]--;
      returned_cells[ret_class_now]++;
      cells_returned++;
      if (cycle >= measure_start) measured_returns++;
    end

    if (claims_now() > EBUF_CELLS && !overflow_reported) begin
      $error("cycle %0d: claims of %0d cells in a store of %0d", cycle, claims_now(), EBUF_CELLS);
      overflow_reported = 1;
      errors++;
    end

    scenario_events();

    // Planes deliver one cell per slot each, the sink reads one per cycle
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (cycle % PLANE_PERIOD == plane) begin
        for (int turn = 0; turn < NUM_PORTS; turn++) begin
          int port = (plane_turn[plane] + turn) % NUM_PORTS;
          if (plane_cells[plane][port].size() > 0) begin
            int class_index = plane_cells[plane][port].pop_front();
            buffer_plane[class_index].push_back(plane);
            buffer_stamp[class_index].push_back(stamp++);
            plane_turn[plane] = (port + 1) % NUM_PORTS;
            break;
          end
        end
      end
    end
    // The sink reads the oldest cell of a class that is not paused. A paused
    // class can be let through for a given number of cells.
    ret_valid_now = 0;
    begin
      int oldest = -1;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (buffer_plane[class_index].size() > 0 &&
            (!paused[class_index] || release_left[class_index] > 0) &&
            (oldest < 0 || buffer_stamp[class_index][0] < buffer_stamp[oldest][0])) begin
          oldest = class_index;
        end
      end
      if (oldest >= 0 && $urandom_range(99) < sink_percent) begin
        ret_valid_now = 1;
        ret_class_now = oldest;
        ret_plane_now = buffer_plane[oldest].pop_front();
        void'(buffer_stamp[oldest].pop_front());
        if (paused[oldest] && release_left[oldest] > 0) release_left[oldest]--;
      end
    end
    s_ret_valid <= ret_valid_now;
    s_ret_class <= CLASS_W'(ret_valid_now ? ret_class_now : 0);
    s_ret_plane <= PLANE_W'(ret_valid_now ? ret_plane_now : 0);

    // Each input requests for one flow a cycle, at most FIFO_DEPTH outstanding
    refill_backlog();
    for (int port = 0; port < NUM_PORTS; port++) begin
      bit request_now = ($urandom_range(99) < request_percent[port]);
      req_valid_now[port] = 0;
      for (int turn = 0; turn < NUM_CLASSES && request_now; turn++) begin
        int class_index = (request_turn[port] + turn) % NUM_CLASSES;
        if (backlog_len[port][class_index].size() > 0 &&
            pending_len[port][class_index].size() < FIFO_DEPTH) begin
          req_valid_now[port] = 1;
          req_class_now[port] = class_index;
          req_len_now[port]   = backlog_len[port][class_index].pop_front();
          req_plane_now[port] = backlog_plane[port][class_index].pop_front();
          pending_len[port][class_index].push_back(req_len_now[port]);
          pending_plane[port][class_index].push_back(req_plane_now[port]);
          request_turn[port] = (class_index + 1) % NUM_CLASSES;
          break;
        end
      end
      s_req_valid[port] <= req_valid_now[port];
      s_req_class[port*CLASS_W+:CLASS_W] <= CLASS_W'(req_valid_now[port] ? req_class_now[port] : 0);
      s_req_len[port*LEN_W+:LEN_W] <= LEN_W'(req_valid_now[port] ? req_len_now[port] : 0);
      s_req_plane[port*PLANE_W+:PLANE_W] <= PLANE_W'(req_valid_now[port] ? req_plane_now[port] : 0);
    end
    drive_config();
  endtask

  // Scenarios
  localparam int HOLD_WINDOW = 200;

  // An LMAX packet comes back from its plane in LMAX slots, so the rounds
  // and the packet rates of the long-run tests stretch with the slot
  localparam int ROUND_CYCLES = 2000 * PLANE_PERIOD / 4;
  localparam int PACKET_SPAN = 2 * PLANE_PERIOD * LMAX;
  int input_split;
  int max_len;

  // Directed rounds
  int rounds_done;
  bit round_active;
  int round_len;
  int first_port;
  int second_port;
  longint round_grants;
  longint first_grants;
  longint second_grants;
  bit filler_ahead;
  int request_phase;
  int cut_phase;

  // Shared store scenarios
  localparam int RAISE_START = 3000;
  localparam int RAISE_ROUND = 1000;
  localparam int RAISE_WINDOW = 200;
  localparam int RAISE_ROUNDS = 6;
  localparam int STREAM_START = 2000;
  localparam int STREAM_FULL = 3000 + 2 * EBUF_CELLS;
  localparam int STEP_BOUND = 4;
  int move_cells;
  int raise_cells;
  int raise_offset;
  int raise_cycle;
  longint full_grants;
  longint returned_base;

  task automatic setup();
    sink_percent  = 100;
    measure_start = 0;
    foreach (pool_cap[class_index]) begin
      pool_min[class_index] = LMAX;
      pool_cap[class_index] = EBUF_CELLS - (NUM_CLASSES - 1) * LMAX;
      weight[class_index] = LMAX;
      paused[class_index] = 0;
      release_left[class_index] = 0;
    end
    case (test_name)
      // Every input backlogged with small packets in one class
      "rr": begin
        for (int port = 0; port < NUM_PORTS; port++) add_packets(port, 0, 100000, 1, 3);
      end
      // One LMAX packet after another at input 0, and single cells now and
      // then from the other inputs, so that a pool of LMAX cells is seldom
      // empty and the other request FIFOs are often empty
      "hold": begin
        pool_cap[0] = LMAX;
        add_packets(0, 0, 1000, LMAX, LMAX);
        for (int port = 1; port < NUM_PORTS; port++) begin
          add_packets(port, 0, 100000, 1, 1);
          request_percent[port] = 50 / NUM_PORTS;
        end
      end
      // Fill class 0 with the sink stopped, then cut its cap below its use
      "shrink": begin
        sink_percent = 0;
        for (int port = 0; port < NUM_PORTS; port++) add_packets(port, 0, 100000, 1, LMAX / 4);
      end
      // Class 1 holds its cap, which is also its minimum, with the sink
      // stopped. Then the minimum and cap move from class 1 to class 0.
      "poolmove": begin
        sink_percent = 0;
        move_cells = (EBUF_CELLS / 2 + (NUM_CLASSES - 1) * LMAX <= EBUF_CELLS) ? EBUF_CELLS / 2 :
            EBUF_CELLS - (NUM_CLASSES - 1) * LMAX;
        pool_min[1] = move_cells;
        pool_cap[1] = move_cells;
        pool_cap[0] = LMAX;
        for (int port = 0; port < NUM_PORTS; port++) begin
          add_packets(port, 1, 100000, move_cells / 8, move_cells / 8);
        end
      end
      // One flow of single cells
      "single": begin
        add_packets(0, 0, 100000, 1, 1);
        measure_start = 100;
      end
      // Classes 0 and 2 from different inputs, quanta 3:1, bursty mix
      "shares": begin
        weight[0]   = 3 * LMAX;
        weight[2]   = LMAX;
        input_split = NUM_PORTS / 2;
        if (!$value$plusargs("max_len=%d", max_len)) max_len = 0;
        for (int port = 0; port < NUM_PORTS; port++) begin
          add_packets(port, (port < input_split) ? 0 : 2, 100000, (max_len > 0) ? 1 : 0, max_len);
        end
        measure_start = 2000;
      end
      // Every input backlogged with LMAX packets in one class, whose first
      // packets all go to plane 0
      "balance": begin
        if (!$value$plusargs("max_len=%d", max_len)) max_len = LMAX;
        for (int port = 0; port < NUM_PORTS; port++) add_packets(port, 0, 100000, max_len, max_len);
        measure_start = 2000;
      end
      // Pairs of equal requests from two inputs in one cycle into an empty
      // pool of LMAX cells, sink stopped until the hold window ends. Rounds
      // alternate LMAX with LMAX / 2 + 1 cells, because pacing alone keeps
      // two LMAX grants a cycle apart and only the shorter pair needs the
      // presented grant in the fit check.
      "fit_presented": begin
        sink_percent = 0;
        pool_cap[0]  = LMAX;
      end
      // Cap of class 0 cut from 2 LMAX to LMAX just as an LMAX request
      // reaches its FIFO head, with LMAX / 2 cells already granted
      "shrink_race": begin
        sink_percent = 0;
        pool_cap[0]  = 2 * LMAX;
      end
      // Class 1 fills its cap and is paused, so the claims fill the store.
      // Then class 0 single cells from most inputs take every cell that
      // comes back, and class 2 asks for LMAX packets from input 0. Class 2
      // lives on its minimum.
      "starve": begin
        paused[1] = 1;
        fill_class(1, pool_cap[1]);
        measure_start = 4 * EBUF_CELLS;
      end
      // Class 1 paused a raise's size below its cap, so the claims are one
      // raise short of the store. Rounds offer class 1 a head of that size
      // and raise the minimum of class 2 by as much, a cycle before, in and
      // after the cycle the head is decided.
      "raise_grant": begin
        paused[1]   = 1;
        raise_cells = (LMAX == 144) ? 100 : LMAX / 2;
        fill_class(1, pool_cap[1] - raise_cells);
        measure_start = 0;
      end
      // Class 1 paused at its cap fills the store. The minimums of classes 2
      // and 3 are raised by R each, a register write apart, and class 1 then
      // gives cells back one at a time. Class 2 steps up with the returns and
      // class 3 follows once class 2 is done, so both are done after 2 R.
      "raise_pair": begin
        paused[1]   = 1;
        raise_cells = LMAX / 2;
        fill_class(1, pool_cap[1]);
      end
      // Single cells of class 0 from every input, granted in every cycle.
      // First a raise of class 2 that fits at once, then, with class 0 at
      // its cap and the store full, a raise of class 3 that has to wait for
      // class 0's returns.
      "raise_stream": begin
        raise_cells = LMAX / 2;
        for (int port = 0; port < NUM_PORTS; port++) add_packets(port, 0, 100000, 1, 1);
        measure_start = STREAM_START - 100;
      end
      "random": begin
        sink_percent = $urandom_range(40, 100);
        foreach (request_percent[port]) request_percent[port] = $urandom_range(10, 100);
        foreach (weight[class_index]) weight[class_index] = $urandom_range(1, 3 * LMAX);
        for (int port = 0; port < NUM_PORTS; port++) begin
          for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
            if ($urandom_range(2) != 0) begin
              add_packets(port, class_index, 100000, 1, $urandom_range(1, LMAX));
            end
          end
        end
      end
      default: begin
        $error("unknown test %s", test_name);
        $fatal(1, "TEST FAILED");
      end
    endcase
  endtask

  // Reset in mid-traffic: requests, cells in flight and the dispatch state
  // are lost with it, and the packets not yet requested are offered again
  task automatic mid_reset();
    rst_n <= 1'b0;
    s_req_valid <= '0;
    s_ret_valid <= 1'b0;
    foreach (pending_len[port, class_index]) begin
      pending_len[port][class_index].delete();
      pending_plane[port][class_index].delete();
      foreach (offset[port][class_index][plane]) offset[port][class_index][plane] = 0;
    end
    foreach (plane_cells[plane, port]) plane_cells[plane][port].delete();
    foreach (plane_turn[plane]) plane_turn[plane] = 0;
    foreach (buffer_plane[class_index]) begin
      buffer_plane[class_index].delete();
      buffer_stamp[class_index].delete();
    end
    foreach (in_use[class_index]) in_use[class_index] = 0;
    foreach (req_valid_now[port]) req_valid_now[port] = 0;
    ret_valid_now = 0;
    model.reset();
    expect_valid = 0;
    grant_streak = 0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("ecred %s: reset at cycle %0d", test_name, cycle);
  endtask

  // Minimums and caps that the register block accepts: every minimum at
  // least LMAX, their sum within the store, every cap between its minimum
  // and the store
  task automatic random_pools();
    int spare = EBUF_CELLS - NUM_CLASSES * LMAX;
    int order[NUM_CLASSES];
    foreach (order[index]) order[index] = index;
    order.shuffle();
    foreach (order[index]) begin
      int class_index = order[index];
      int extra = ($urandom_range(3) == 0) ? $urandom_range(0, spare) : 0;
      pool_min[class_index] = LMAX + extra;
      spare -= extra;
      pool_cap[class_index] = $urandom_range(pool_min[class_index], EBUF_CELLS);
    end
  endtask

  // Packets of one class from one input that add up to the given cells
  task automatic fill_class(int class_index, int cells);
    while (cells > 0) begin
      int len = (cells > LMAX) ? LMAX : cells;
      offer(NUM_PORTS - 1, class_index, len);
      cells -= len;
    end
  endtask

  function automatic int claims_now();
    int total = 0;
    foreach (in_use[class_index]) begin
      total += (in_use[class_index] > model.applied[class_index]) ? in_use[class_index] :
          model.applied[class_index];
    end
    return total;
  endfunction

  function automatic int applied_min(int class_index);
    return int'(u_dut.u_store.applied_reg[class_index*CNT_W+:CNT_W]);
  endfunction

  // One round per offset of the raise against the head's request: the
  // raise reaches the port a cycle before, with, or a cycle after it. The
  // raise's step holds the decision in the cycle the head first reaches its
  // FIFO head, so only the raise a cycle after loses to the grant.
  task automatic raise_grant_events();
    int phase;
    bit grant_first;
    if (cycle < RAISE_START || cycle >= RAISE_START + RAISE_ROUNDS * RAISE_ROUND) return;
    phase = int'((cycle - RAISE_START) % RAISE_ROUND);
    grant_first = raise_offset > 0;

    if (phase == 0) begin
      raise_offset = rounds_done % 3 - 1;
      raise_cycle  = -1;
      round_grants = class_grants(1);
      if (in_use[1] != pool_cap[1] - raise_cells || applied_min(2) != LMAX) begin
        $error("raise_grant: round starts with class 1 at %0d cells and minimum 2 at %0d",
               in_use[1], applied_min(2));
        errors++;
      end
    end

    if (phase == 2) offer(NUM_PORTS - 1, 1, raise_cells);
    if (phase == 2 + raise_offset) pool_min[2] = LMAX + raise_cells;

    // A raise behind the grant waits, one with or ahead of it takes the space
    if (phase == RAISE_WINDOW) begin
      longint granted = class_grants(1) - round_grants;
      longint expect_granted = grant_first ? 1 : 0;
      int expect_min = grant_first ? LMAX : LMAX + raise_cells;
      $display(
          "raise_grant: raise %s the %0d-cell head, %0d granted, minimum 2 at %0d, class 1 at %0d",
          (raise_offset < 0) ? "a cycle before" : (raise_offset == 0) ? "with" : "a cycle after",
          raise_cells, granted, applied_min(2), in_use[1]);
      if (granted != expect_granted || applied_min(2) != expect_min) begin
        $error("raise_grant: expected %0d grants and minimum 2 at %0d", expect_granted, expect_min);
        errors++;
      end
      if (!grant_first) begin
        pool_min[2] = LMAX;
      end else begin
        returned_base   = returned_cells[1];
        release_left[1] = raise_cells;
      end
    end
    if (phase == RAISE_WINDOW + 20 && !grant_first) release_left[1] = raise_cells;

    // A waiting raise applies once the head's cells are back
    if (grant_first && raise_cycle < 0 && applied_min(2) == LMAX + raise_cells) begin
      raise_cycle = int'(cycle);
      $display("raise_grant: minimum 2 applied after %0d class 1 returns",
               returned_cells[1] - returned_base);
    end
    if (phase == RAISE_ROUND - 200) begin
      if (applied_min(2) != (grant_first ? LMAX + raise_cells : LMAX)) begin
        $error("raise_grant: minimum 2 at %0d at the end of the round", applied_min(2));
        errors++;
      end
      pool_min[2] = LMAX;
    end
    if (phase == RAISE_ROUND - 1) rounds_done++;
  endtask

  task automatic raise_pair_events();
    bit done[2];
    if (cycle == RAISE_START) begin
      if (in_use[1] != pool_cap[1]) begin
        $error("raise_pair: class 1 holds %0d cells, expected its cap %0d", in_use[1], pool_cap[1]);
        errors++;
      end
      pool_min[2] = LMAX + raise_cells;
    end
    if (cycle == RAISE_START + 2) pool_min[3] = LMAX + raise_cells;
    if (cycle == RAISE_START + 100) begin
      returned_base   = returned_cells[1];
      release_left[1] = 3 * raise_cells;
    end
    if (cycle > RAISE_START) begin
      done[0] = applied_min(2) == LMAX + raise_cells;
      done[1] = applied_min(3) == LMAX + raise_cells;
      if (!done[0] && applied_min(3) > LMAX && !overflow_reported) begin
        $error(
            "raise_pair: cycle %0d, minimums %0d and %0d, class 3 stepped before class 2 was done",
            cycle, applied_min(2), applied_min(3));
        overflow_reported = 1;
        errors++;
      end
      if (done[0] && done[1] && raise_cycle < 0) begin
        raise_cycle = int'(cycle);
        $display("raise_pair: both minimums applied at cycle %0d after %0d class 1 returns", cycle,
                 returned_cells[1] - returned_base);
        // The application is seen here two cycles after its decision
        if (returned_cells[1] - returned_base + 2 < 2 * raise_cells) begin
          $error("raise_pair: applied before %0d cells came back", 2 * raise_cells);
          errors++;
        end
      end
    end
  endtask

  // Raise under back-to-back grants: the port shows the raise in cycle
  // STREAM_START + 1, the step holds the decisions of the next two cycles
  // and the minimum is applied at the end of the second
  task automatic raise_stream_events();
    if (cycle >= measure_start && cycle < STREAM_START && !m_grant_valid[0]) begin
      $error("raise_stream: cycle %0d without a grant before the raise", cycle);
      errors++;
    end
    if (cycle == STREAM_START) begin
      pool_min[2]  = LMAX + raise_cells;
      round_grants = class_grants(0);
    end
    if (cycle == STREAM_START + STEP_BOUND && applied_min(2) != LMAX + raise_cells) begin
      $error("raise_stream: minimum 2 at %0d %0d cycles after the write, expected %0d",
             applied_min(2), STEP_BOUND, LMAX + raise_cells);
      errors++;
    end
    if (cycle == STREAM_START + 100) begin
      longint granted = class_grants(0) - round_grants;
      $display("raise_stream: minimum 2 applied, %0d grants in the 100 cycles after the write",
               granted);
      if (granted != 100 - 2) begin
        $error("raise_stream: %0d grants in 100 cycles, expected 98 (two held)", granted);
        errors++;
      end
      sink_percent = 0;
    end

    // Class 0 fills its cap, then class 3's raise waits for its returns
    if (cycle == STREAM_FULL) begin
      $display("raise_stream: class 0 holds %0d cells, claims %0d", in_use[0], claims_now());
      if (claims_now() != EBUF_CELLS) begin
        $error("raise_stream: the store is not full before the second raise");
        errors++;
      end
      pool_min[3]   = LMAX + raise_cells;
      sink_percent  = 100;
      returned_base = returned_cells[0];
    end
    if (cycle > STREAM_FULL && raise_cycle < 0 && applied_min(3) == LMAX + raise_cells) begin
      raise_cycle = int'(cycle);
      $display(
          "raise_stream: minimum 3 applied %0d cycles after the write, after %0d class 0 returns",
          cycle - STREAM_FULL, returned_cells[0] - returned_base);
      if (returned_cells[0] - returned_base > raise_cells + STEP_BOUND) begin
        $error("raise_stream: the raise waited for %0d returns, expected at most %0d",
               returned_cells[0] - returned_base, raise_cells + STEP_BOUND);
        errors++;
      end
    end
  endtask

  task automatic scenario_events();
    case (test_name)
      "shrink": begin
        if (cycle == 3000) begin
          $display("shrink: class 0 holds %0d cells, cap cut to %0d", in_use[0], LMAX);
          if (in_use[0] <= LMAX) begin
            $error("shrink: class 0 did not fill before the cut");
            errors++;
          end
          pool_cap[0] = LMAX;
        end
        // Grants shown up to two cycles after the cut were decided on the old cap
        if (cycle == 3003) peak_in_use[0] = in_use[0];
        if (cycle == 6000) sink_percent = 100;
        if (cycle > 3003 && cycle < 6000 && in_use[0] > peak_in_use[0]) begin
          $error("shrink: class 0 grew to %0d cells after the cut", in_use[0]);
          errors++;
        end
      end
      "poolmove": begin
        if (cycle == 3000) begin
          $display(
              "poolmove: class 1 holds %0d cells, its minimum and cap cut to %0d, class 0 minimum raised to %0d",
              in_use[1], LMAX, move_cells);
          if (in_use[1] != pool_cap[1]) begin
            $error("poolmove: class 1 holds %0d cells, expected its cap %0d", in_use[1],
                   pool_cap[1]);
            errors++;
          end
          pool_min[1] = LMAX;
          pool_cap[1] = LMAX;
          pool_min[0] = move_cells;
          pool_cap[0] = EBUF_CELLS - (NUM_CLASSES - 1) * LMAX;
          for (int port = 0; port < NUM_PORTS; port++) add_packets(port, 0, 100000, 1, LMAX);
        end
        if (cycle == 6000) sink_percent = 100;
        if (cycle > 3000 && raise_cycle < 0 && applied_min(0) == move_cells) begin
          raise_cycle = int'(cycle);
          $display("poolmove: class 0 minimum applied at cycle %0d, class 1 holds %0d cells",
                   cycle, in_use[1]);
        end
      end
      "fit_presented": begin
        int phase = int'(cycle % ROUND_CYCLES);

        if (in_use[0] > pool_cap[0] && !overflow_reported) begin
          $error("fit_presented: class 0 holds %0d cells under a cap of %0d", in_use[0],
                 pool_cap[0]);
          overflow_reported = 1;
          errors++;
        end

        // Two requests in one cycle
        if (phase == 0 && cycle + ROUND_CYCLES <= run_cycles) begin
          if (in_use[0] != 0) begin
            $error("fit_presented: class 0 holds %0d cells at the start of a round", in_use[0]);
            errors++;
          end
          round_active = 1;
          overflow_reported = 0;
          round_len = (rounds_done % 2 == 0) ? LMAX : LMAX / 2 + 1;
          first_port = rounds_done % NUM_PORTS;
          second_port = (first_port + NUM_PORTS / 2 + 1) % NUM_PORTS;
          round_grants = class_grants(0);
          first_grants = grant_count[first_port][0];
          second_grants = grant_count[second_port][0];
          offer(first_port, 0, round_len);
          offer(second_port, 0, round_len);
        end

        // One grant while nothing has come back
        if (round_active && phase == HOLD_WINDOW) begin
          longint granted = class_grants(0) - round_grants;
          $display("fit_presented: %0d-cell requests from inputs %0d and %0d, %0d granted",
                   round_len, first_port, second_port, granted);
          if (granted != 1) begin
            $error("fit_presented: %0d grants of %0d cells under an empty %0d-cell cap, expected 1",
                   granted, round_len, pool_cap[0]);
            errors++;
          end
          sink_percent = 100;
        end

        // Second grant once the cells are back
        if (round_active && phase == ROUND_CYCLES - 1) begin
          if (grant_count[first_port][0] != first_grants + 1 ||
              grant_count[second_port][0] != second_grants + 1) begin
            $error("fit_presented: inputs %0d and %0d granted %0d and %0d times, expected 1 each",
                   first_port, second_port, grant_count[first_port][0] - first_grants,
                   grant_count[second_port][0] - second_grants);
            errors++;
          end
          if (in_use[0] != 0) begin
            $error("fit_presented: class 0 still holds %0d cells at the end of a round", in_use[0]);
            errors++;
          end
          sink_percent = 0;
          round_active = 0;
          rounds_done++;
        end
      end
      "shrink_race": begin
        int phase = int'(cycle % ROUND_CYCLES);
        int offer_phase = LMAX + 20;

        // Decisions from two cycles after the cut see the new cap
        if (in_use[0] > pool_cap[0] && !overflow_reported) begin
          $error("shrink_race: class 0 holds %0d cells under a cap of %0d", in_use[0], pool_cap[0]);
          overflow_reported = 1;
          errors++;
        end

        // Restore the size, then either grant the filler now or queue it just
        // ahead of the large request
        if (phase == 0 && cycle + ROUND_CYCLES <= run_cycles) begin
          if (in_use[0] != 0) begin
            $error("shrink_race: class 0 holds %0d cells at the start of a round", in_use[0]);
            errors++;
          end
          round_active = 1;
          overflow_reported = 0;
          pool_cap[0] = 2 * LMAX;
          filler_ahead = (rounds_done / 2) % 2 != 0;
          first_port = rounds_done % NUM_PORTS;
          second_port = filler_ahead ? first_port : (first_port + 1) % NUM_PORTS;
          request_phase = offer_phase + (filler_ahead ? 1 : 0);
          cut_phase = request_phase - 2 + rounds_done % 2;
          if (!filler_ahead) offer(first_port, 0, LMAX / 2);
        end

        // The LMAX request is on the port in request_phase and at its head
        // in the next cycle
        if (round_active && phase == offer_phase) begin
          round_grants = class_grants(0);
          if (filler_ahead) offer(first_port, 0, LMAX / 2);
          offer(second_port, 0, LMAX);
        end

        // Cap cut, first seen by the decision in the cycle before or in the
        // cycle the request reaches its head
        if (round_active && phase == cut_phase) begin
          pool_cap[0] = LMAX;
          $display("shrink_race: cap 0 cut to %0d %s input %0d's request reaches its head (%s)",
                   LMAX, (cut_phase == request_phase - 2) ? "the cycle before" : "in the cycle",
                   second_port, filler_ahead ? "filler just ahead" : "filler settled");
        end

        // Nothing but the filler while the sink is stopped
        if (round_active && phase == cut_phase + HOLD_WINDOW) begin
          longint granted = class_grants(0) - round_grants;
          longint expected = filler_ahead ? 1 : 0;
          if (granted != expected) begin
            $error("shrink_race: %0d grants with the sink stopped, expected %0d", granted,
                   expected);
            errors++;
          end
          sink_percent = 100;
        end

        // The large request goes through once the filler is back
        if (round_active && phase == ROUND_CYCLES - 1) begin
          longint granted = class_grants(0) - round_grants;
          longint expected = filler_ahead ? 2 : 1;
          if (granted != expected) begin
            $error("shrink_race: %0d grants in the round, expected %0d", granted, expected);
            errors++;
          end
          if (in_use[0] != 0) begin
            $error("shrink_race: class 0 still holds %0d cells at the end of a round", in_use[0]);
            errors++;
          end
          sink_percent = 0;
          round_active = 0;
          rounds_done++;
        end
      end
      "random": begin
        if (cycle % 997 == 0) begin
          random_pools();
          foreach (weight[class_index]) weight[class_index] = $urandom_range(1, 3 * LMAX);
        end
        if (cycle % 1500 == 0) begin
          sink_percent = $urandom_range(0, 100);
          foreach (paused[class_index]) paused[class_index] = ($urandom_range(3) == 0);
        end
      end
      "starve": begin
        if (cycle == 2 * EBUF_CELLS) begin
          for (int port = 1; port < NUM_PORTS - 1; port++) add_packets(port, 0, 100000, 1, 1);
          add_packets(0, 2, 100000, LMAX, LMAX);
        end
        if (cycle >= measure_start && m_grant_valid[2] && claims_now() == EBUF_CELLS) begin
          full_grants++;
        end
      end
      "raise_grant": raise_grant_events();
      "raise_pair": raise_pair_events();
      "raise_stream": raise_stream_events();
      default: ;
    endcase
  endtask

  task automatic check_results();
    case (test_name)
      "rr": begin
        longint least = grant_count[0][0];
        longint most = grant_count[0][0];
        for (int port = 1; port < NUM_PORTS; port++) begin
          if (grant_count[port][0] < least) least = grant_count[port][0];
          if (grant_count[port][0] > most) most = grant_count[port][0];
        end
        $display("rr: grants per input from %0d to %0d", least, most);
        if (most - least > NUM_PLANES) begin
          $error("rr: grants per input spread over %0d", most - least);
          errors++;
        end
      end
      "hold": begin
        longint expected = run_cycles / PACKET_SPAN;
        $display("hold: input 0 granted %0d LMAX packets, inputs 1 and up %0d single cells",
                 grant_count[0][0], cells_granted[0] - grant_count[0][0] * LMAX);
        if (grant_count[0][0] < expected) begin
          $error("hold: input 0 granted %0d LMAX packets, expected at least %0d",
                 grant_count[0][0], expected);
          errors++;
        end
      end
      "shrink": begin
        $display("shrink: class 0 peaked at %0d cells after the cut, holds %0d at the end",
                 peak_in_use[0], in_use[0]);
        if (in_use[0] > LMAX) begin
          $error("shrink: class 0 still above its new cap at the end");
          errors++;
        end
      end
      "poolmove": begin
        int room_while_held = EBUF_CELLS - move_cells - (NUM_CLASSES - 2) * LMAX;
        $display("poolmove: class 0 peaked at %0d cells, class 1 holds %0d at the end",
                 peak_in_use[0], in_use[1]);
        if (raise_cycle < 0) begin
          $error("poolmove: the raised minimum of class 0 was never applied");
          errors++;
        end
        if (peak_in_use[0] <= room_while_held) begin
          $error(
              "poolmove: class 0 never went above the %0d cells it had while class 1 held its cells",
              room_while_held);
          errors++;
        end
      end
      "starve": begin
        longint expected = (run_cycles - measure_start) / PACKET_SPAN;
        $display(
            "starve: class 2 granted %0d LMAX packets, %0d of them with the store fully claimed, class 0 %0d cells, class 1 holds %0d",
            measured_grants[2], full_grants, measured_cells[0], in_use[1]);
        if (measured_grants[2] < expected || full_grants == 0 || measured_cells[0] == 0 ||
            in_use[1] != pool_cap[1]) begin
          $error(
              "starve: expected at least %0d class 2 grants, some with a full store, while class 1 holds its cap %0d",
              expected, pool_cap[1]);
          errors++;
        end
      end
      "raise_grant": begin
        $display("raise_grant: %0d rounds", rounds_done);
        if (rounds_done < RAISE_ROUNDS) begin
          $error("raise_grant: %0d rounds run, expected %0d", rounds_done, RAISE_ROUNDS);
          errors++;
        end
      end
      "raise_pair": begin
        if (raise_cycle < 0) begin
          $error("raise_pair: the raised minimums were never applied");
          errors++;
        end
      end
      "raise_stream": begin
        if (raise_cycle < 0) begin
          $error("raise_stream: the raise that waited for space was never applied");
          errors++;
        end
      end
      "single": begin
        $display("single: longest run of grants in consecutive cycles %0d of %0d cycles",
                 longest_streak, run_cycles - measure_start);
        if (longest_streak < run_cycles - measure_start) begin
          $error("single: the flow was not granted every cycle");
          errors++;
        end
      end
      "shares": begin
        longint total = measured_cells[0] + measured_cells[2];
        real share = (total > 0) ? real'(measured_cells[0]) / real'(total) : 0.0;
        $display("shares: class 0 %0d cells, class 2 %0d cells, class 0 share %0.3f",
                 measured_cells[0], measured_cells[2], share);
        $display("shares: output carried %0.3f cells per cycle",
                 real'(measured_returns) / real'(run_cycles - measure_start));
        if (share < 0.70 || share > 0.80) begin
          $error("shares: class 0 share %0.3f outside 0.75 +- 0.05", share);
          errors++;
        end
      end
      "balance": begin
        real rate = real'(measured_returns) / real'(run_cycles - measure_start);
        $display("balance: output carried %0.3f cells per cycle", rate);
        if (rate < 0.95) begin
          $error("balance: output rate %0.3f below 0.95", rate);
          errors++;
        end
      end
      "fit_presented": begin
        $display("fit_presented: %0d rounds", rounds_done);
        if (rounds_done < 2) begin
          $error("fit_presented: %0d rounds run, both lengths need at least 2", rounds_done);
          errors++;
        end
      end
      "shrink_race": begin
        $display("shrink_race: %0d rounds", rounds_done);
        if (rounds_done < 4) begin
          $error("shrink_race: %0d rounds run, the four cases need at least 4", rounds_done);
          errors++;
        end
      end
      default: ;
    endcase
  endtask

  initial begin
    rst_n = 1'b0;
    s_req_valid = '0;
    s_req_class = '0;
    s_req_len = '0;
    s_req_plane = '0;
    s_ret_valid = 1'b0;
    s_ret_class = '0;
    s_ret_plane = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rr";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    model = new();
    errors = 0;
    grants_checked = 0;
    cells_returned = 0;
    measured_returns = 0;
    grant_streak = 0;
    longest_streak = 0;
    expect_valid = 0;
    cycle = 0;
    foreach (in_use[class_index]) begin
      in_use[class_index] = 0;
      peak_in_use[class_index] = 0;
      cells_granted[class_index] = 0;
      measured_cells[class_index] = 0;
    end
    foreach (grant_count[port, class_index]) grant_count[port][class_index] = 0;
    foreach (offset[port, class_index, plane]) offset[port][class_index][plane] = 0;
    foreach (source_left[port, class_index]) source_left[port][class_index] = 0;
    foreach (plane_turn[plane]) plane_turn[plane] = 0;
    foreach (req_valid_now[port]) begin
      req_valid_now[port] = 0;
      request_turn[port] = 0;
      request_percent[port] = 100;
    end
    ret_valid_now = 0;
    rounds_done = 0;
    round_active = 0;
    overflow_reported = 0;
    raise_cycle = -1;
    full_grants = 0;
    stamp = 0;
    foreach (returned_cells[class_index]) begin
      returned_cells[class_index]  = 0;
      measured_grants[class_index] = 0;
    end

    setup();
    $display("ecred %s: %0d ports, LMAX %0d, minimums %p, caps %p, weights %p", test_name,
             NUM_PORTS, LMAX, pool_min, pool_cap, weight);
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      cfg_pool_min[class_index*CNT_W+:CNT_W] = CNT_W'(pool_min[class_index]);
      cfg_pool_cap[class_index*CNT_W+:CNT_W] = CNT_W'(pool_cap[class_index]);
      cfg_weight[class_index*WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(weight[class_index]);
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (cycle < run_cycles) begin
      if (cycle == reset_at) mid_reset();
      step();
      cycle++;
      @(posedge clk);
    end

    $display(
        "ecred %s: %0d grants checked, %0d cells granted, %0d returned", test_name, grants_checked,
        cells_granted[0] + cells_granted[1] + cells_granted[2] + cells_granted[3], cells_returned);
    check_results();
    if (grants_checked == 0) begin
      $error("no grant was checked");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #(2 * MAX_CYCLES);
    $display("TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
    $fatal(1, "watchdog");
  end

endmodule
