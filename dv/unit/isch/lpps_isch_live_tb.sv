// Unit testbench for lpps_isch with live take counts
`include "lpps_defs.vh"

module lpps_isch_live_tb;
  import lpps_isch_tb_pkg::*;

  localparam int NUM_PLANES = `LPPS_NUM_PLANES;
  localparam int CNT_W = `LPPS_CNT_W;
  localparam int WEIGHT_W = `LPPS_WEIGHT_W;
  localparam int COUNT_W = `LPPS_XP_COUNT_W;
  localparam int COUNT_MOD = 1 << COUNT_W;
  localparam int XP_CELLS = `LPPS_XP_CELLS_DIE;
  localparam int PHASES = 1 << `LPPS_PHASE_W;
  localparam int MAX_CYCLES = 400000;

  logic                                   clk;
  logic                                   rst_n;
  logic [              `LPPS_PHASE_W-1:0] slot_phase;
  logic [       NUM_CLASSES*WEIGHT_W-1:0] cfg_weight;
  logic [      NUM_PORTS*NUM_CLASSES-1:0] voq_ready  [NUM_PLANES];
  logic [NUM_PORTS*NUM_CLASSES*CNT_W-1:0] voq_cells  [NUM_PLANES];
  logic [      NUM_PORTS*NUM_CLASSES-1:0] voq_bank   [NUM_PLANES];
  logic                                   lane_up    [NUM_PLANES];
  logic                                   lane_room  [NUM_PLANES];
  logic [          NUM_PORTS*COUNT_W-1:0] take       [NUM_PLANES];
  logic                                   sched_valid[NUM_PLANES];
  logic [               `LPPS_PORT_W-1:0] sched_dest [NUM_PLANES];
  logic [              `LPPS_CLASS_W-1:0] sched_class[NUM_PLANES];
  logic                                   sched_bank [NUM_PLANES];

  lpps_slot_phase u_slot_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_phase(slot_phase)
  );

  // The strobe credits are tied off: a live scheduler must not count them
  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_dut
    lpps_isch #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_CLASSES(NUM_CLASSES),
        .PLANE_INDEX(plane),
        .XP_CELLS   (XP_CELLS),
        .LIVE_TAKE  (1)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .slot_phase   (slot_phase),
        .cfg_weight   (cfg_weight),
        .s_voq_ready  (voq_ready[plane]),
        .s_voq_cells  (voq_cells[plane]),
        .s_voq_bank   (voq_bank[plane]),
        .s_credit     ({NUM_PORTS{1'b1}}),
        .s_lane_up    (lane_up[plane]),
        .s_lane_room  (lane_room[plane]),
        .s_take       (take[plane]),
        .m_sched_valid(sched_valid[plane]),
        .m_sched_dest (sched_dest[plane]),
        .m_sched_class(sched_class[plane]),
        .m_sched_bank (sched_bank[plane])
    );
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Scenario settings
  string test_name;
  int run_cycles;
  int drain_cycles;
  int arrival_percent;
  int take_percent;
  int room_percent;
  int take_delay;
  int down_every;
  int down_length;
  int freeze_until;
  int stall_percent;
  bit output_stopped[NUM_PORTS];
  int weight[NUM_CLASSES];

  // Input buffer stand-in
  int queued[NUM_PLANES][NUM_PORTS][NUM_CLASSES];
  bit ready_now[NUM_PLANES][NUM_PORTS][NUM_CLASSES];
  int queued_now[NUM_PLANES][NUM_PORTS][NUM_CLASSES];
  bit last_valid[NUM_PLANES];
  int last_dest[NUM_PLANES];
  int last_class[NUM_PLANES];

  // Far die stand-in per plane: cells untaken in each crosspoint, the take
  // count of each crosspoint, and the take counts on their way back
  int xp_cells[NUM_PLANES][NUM_PORTS];
  int take_far[NUM_PLANES][NUM_PORTS];
  logic [NUM_PORTS*COUNT_W-1:0] take_history[NUM_PLANES][$];
  bit up_now[NUM_PLANES];
  bit up_before[NUM_PLANES];
  bit room_now[NUM_PLANES];

  // Reference: our own send and take counts, as the scheduler should hold
  // them, and the pointer model of the shared testbench
  isch_model model[NUM_PLANES];
  int sent_model[NUM_PLANES][NUM_PORTS];
  int take_model[NUM_PLANES][NUM_PORTS];
  bit expect_valid[NUM_PLANES];
  int expect_dest[NUM_PLANES];
  int expect_class[NUM_PLANES];

  // Results
  longint cycle;
  longint arrived;
  longint sent;
  longint lost;
  longint decisions_checked;
  longint busy_slots;
  longint eligible_slots;
  longint full_slots;
  longint downs;
  int sent_to[NUM_PLANES][NUM_PORTS];
  int errors;

  function automatic int phase_of(int plane, int offset);
    return (plane + offset + PHASES) % PHASES;
  endfunction

  task automatic drive_inputs();
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          ready_now[plane][port][class_index]  = queued[plane][port][class_index] > 0;
          queued_now[plane][port][class_index] = queued[plane][port][class_index];
          voq_bank[plane][port*NUM_CLASSES+class_index] <= 1'b0;
          voq_ready[plane][port*NUM_CLASSES+class_index] <= ready_now[plane][port][class_index];
          voq_cells[plane][(port*NUM_CLASSES+class_index)*CNT_W+:CNT_W] <=
              CNT_W'(queued[plane][port][class_index]);
        end
      end
    end
  endtask

  // The far die starts a new session: empty crosspoints, counts at 0
  task automatic far_session(int plane);
    for (int port = 0; port < NUM_PORTS; port++) begin
      xp_cells[plane][port] = 0;
      take_far[plane][port] = 0;
    end
    take_history[plane].delete();
  endtask

  task automatic step();
    int phase = int'(slot_phase);

    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      bit room_ok[NUM_PORTS];

      // Decision presented in this cycle
      if (sched_valid[plane] !== expect_valid[plane] ||
          (expect_valid[plane] && (int'(sched_dest[plane]) != expect_dest[plane] ||
                                   int'(sched_class[plane]) != expect_class[plane]))) begin
        $error("cycle %0d plane %0d: decision %0b (%0d, %0d), expected %0b (%0d, %0d)", cycle,
               plane, sched_valid[plane], sched_dest[plane], sched_class[plane],
               expect_valid[plane], expect_dest[plane], expect_class[plane]);
        errors++;
      end
      if (expect_valid[plane]) decisions_checked++;
      if (sched_valid[plane] === 1'b1) begin
        int port = int'(sched_dest[plane]);
        if (up_now[plane] && up_before[plane]) begin
          xp_cells[plane][port]++;
          sent_to[plane][port]++;
          if (xp_cells[plane][port] > XP_CELLS) begin
            $error("cycle %0d plane %0d: crosspoint %0d holds %0d cells, more than %0d", cycle,
                   plane, port, xp_cells[plane][port], XP_CELLS);
            errors++;
          end
        end else begin
          lost++;
        end
      end
      expect_valid[plane] = 0;

      // Room of each output as the scheduler must see it in this cycle
      foreach (room_ok[port]) begin
        int untaken = (sent_model[plane][port] - take_model[plane][port] + COUNT_MOD) % COUNT_MOD;
        room_ok[port] = (untaken < XP_CELLS) && room_now[plane];
      end

      if (phase == phase_of(plane, -1)) begin
        bit ready_sample [NUM_PORTS][NUM_CLASSES];
        int queued_sample[NUM_PORTS][NUM_CLASSES];
        foreach (ready_sample[port, class_index]) begin
          ready_sample[port][class_index]  = ready_now[plane][port][class_index];
          queued_sample[port][class_index] = queued_now[plane][port][class_index];
          if (ready_sample[port][class_index] && room_now[plane] && !room_ok[port]) full_slots++;
        end
        model[plane].take_sample(ready_sample, queued_sample, room_ok);
      end
      if (phase == phase_of(plane, 0)) begin
        int dest;
        int chosen;
        bit any_eligible = 0;
        foreach (model[plane].eligible[port, class_index]) begin
          if (model[plane].eligible[port][class_index]) any_eligible = 1;
        end
        expect_valid[plane] = model[plane].decide(weight, dest, chosen);
        expect_dest[plane]  = dest;
        expect_class[plane] = chosen;
        if (any_eligible) eligible_slots++;
        if (expect_valid[plane]) busy_slots++;
      end

      // Counts for the next cycle: both clear while the lane is not up, the
      // take count is registered on entry, and a decision counts as sent
      if (!up_now[plane]) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          sent_model[plane][port] = 0;
          take_model[plane][port] = 0;
        end
      end else begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          take_model[plane][port] = int'(take[plane][port*COUNT_W+:COUNT_W]);
        end
        if (expect_valid[plane]) begin
          sent_model[plane][expect_dest[plane]] =
              (sent_model[plane][expect_dest[plane]] + 1) % COUNT_MOD;
        end
      end
    end

    // The buffer shows a decision from the second cycle after it was presented
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (last_valid[plane]) begin
        if (queued[plane][last_dest[plane]][last_class[plane]] == 0) begin
          $error("cycle %0d plane %0d: decision on empty VOQ (%0d, %0d)", cycle, plane,
                 last_dest[plane], last_class[plane]);
          errors++;
        end else begin
          queued[plane][last_dest[plane]][last_class[plane]]--;
          sent++;
        end
      end
      last_valid[plane] = sched_valid[plane];
      last_dest[plane]  = int'(sched_dest[plane]);
      last_class[plane] = int'(sched_class[plane]);
    end

    // Arrivals, at most one cell per plane and slot
    if (cycle < run_cycles) begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        // Draw the VOQ before the increment. Verilator evaluates the index of a ++ twice, so
        // a draw inside it read one VOQ and wrote another.
        if (phase == phase_of(plane, 1) && $urandom_range(99) < arrival_percent) begin
          int port = $urandom_range(NUM_PORTS - 1);
          int class_index = $urandom_range(NUM_CLASSES - 1);
          queued[plane][port][class_index]++;
          arrived++;
        end
      end
    end

    // Stopped outputs take nothing for a while, so their crosspoints fill
    if (stall_percent > 0 && cycle % 256 == 0) begin
      foreach (output_stopped[port]) output_stopped[port] = ($urandom_range(99) < stall_percent);
    end

    // Far die: takes, the lane and its room for the next cycle
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      bit up_next = up_now[plane];
      logic [NUM_PORTS*COUNT_W-1:0] take_next;

      if (down_every > 0) begin
        int offset = int'((cycle + 97 * plane) % down_every);
        if (offset == 0 && cycle < run_cycles) begin
          up_next = 0;
          downs++;
        end else if (offset == down_length) begin
          up_next = 1;
        end
      end

      if (up_now[plane] && !up_next) far_session(plane);
      if (up_now[plane] && cycle >= freeze_until) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (xp_cells[plane][port] > 0 && $urandom_range(
                  99
              ) < take_percent && !(output_stopped[port] && cycle < run_cycles)) begin
            xp_cells[plane][port]--;
            take_far[plane][port] = (take_far[plane][port] + 1) % COUNT_MOD;
          end
        end
      end

      // Take counts reach the scheduler take_delay cycles late. While the
      // lane is down the input carries rubbish, which must be ignored.
      for (int port = 0; port < NUM_PORTS; port++) begin
        take_next[port*COUNT_W+:COUNT_W] = COUNT_W'(take_far[plane][port]);
      end
      if (up_next && up_now[plane]) begin
        logic [NUM_PORTS*COUNT_W-1:0] delayed = '0;
        take_history[plane].push_back(take_next);
        if (take_history[plane].size() > take_delay) delayed = take_history[plane].pop_front();
        take[plane] <= delayed;
      end else if (up_next) begin
        take_history[plane].delete();
        take[plane] <= '0;
      end else begin
        logic [NUM_PORTS*COUNT_W-1:0] rubbish;
        for (int port = 0; port < NUM_PORTS; port++) begin
          rubbish[port*COUNT_W+:COUNT_W] = COUNT_W'($urandom_range(COUNT_MOD - 1));
        end
        take_history[plane].delete();
        take[plane] <= rubbish;
      end

      room_now[plane] = up_now[plane] && ($urandom_range(99) < room_percent);
      up_before[plane] = up_now[plane];
      up_now[plane] = up_next;
      lane_up[plane]   <= up_next;
      lane_room[plane] <= room_now[plane];
    end

    drive_inputs();
  endtask

  task automatic reset_all();
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      model[plane].reset();
      expect_valid[plane] = 0;
      last_valid[plane] = 0;
      up_now[plane] = 1;
      up_before[plane] = 1;
      room_now[plane] = 0;
      lane_up[plane] <= 1'b1;
      lane_room[plane] <= 1'b0;
      take[plane] <= '0;
      take_history[plane].delete();
      far_session(plane);
      for (int port = 0; port < NUM_PORTS; port++) begin
        sent_model[plane][port] = 0;
        take_model[plane][port] = 0;
        sent_to[plane][port] = 0;
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          queued[plane][port][class_index] = 0;
        end
      end
    end
    drive_inputs();
  endtask

  // Takes frozen at first: every output gets exactly XP_CELLS cells
  task automatic setup_room();
    arrival_percent = 0;
    take_percent = 40;
    room_percent = 100;
    take_delay = 6;
    freeze_until = 2000;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        queued[plane][port][port%NUM_CLASSES] = 3 * COUNT_MOD;
        arrived += 3 * COUNT_MOD;
      end
    end
  endtask

  task automatic setup_random();
    arrival_percent = $urandom_range(60, 100);
    take_percent = $urandom_range(10, 60);
    room_percent = $urandom_range(70, 100);
    take_delay = $urandom_range(1, 12);
    stall_percent = $urandom_range(20, 60);
    foreach (weight[class_index]) weight[class_index] = $urandom_range(1, 9);
  endtask

  // Lanes go down in traffic, with rubbish on the take inputs while down. A
  // lane pair stays down for at least its quiet time of 64 cycles.
  task automatic setup_down();
    setup_random();
    down_every  = 1500;
    down_length = $urandom_range(64, 200);
  endtask

  initial begin
    rst_n = 1'b0;
    cfg_weight = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    arrival_percent = 0;
    take_percent = 30;
    room_percent = 100;
    take_delay = 4;
    down_every = 0;
    down_length = 0;
    freeze_until = 0;
    stall_percent = 0;
    foreach (output_stopped[port]) output_stopped[port] = 0;
    foreach (weight[class_index]) weight[class_index] = 1;
    for (int plane = 0; plane < NUM_PLANES; plane++) model[plane] = new(plane);
    arrived = 0;
    sent = 0;
    lost = 0;
    errors = 0;
    decisions_checked = 0;
    busy_slots = 0;
    eligible_slots = 0;
    full_slots = 0;
    downs = 0;
    cycle = 0;

    reset_all();
    case (test_name)
      "room":   setup_room();
      "random": setup_random();
      "down":   setup_down();
      default: begin
        $error("unknown test %s", test_name);
        $fatal(1, "TEST FAILED");
      end
    endcase
    drain_cycles = 40000;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      cfg_weight[class_index*WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(weight[class_index]);
    end
    $display(
        "isch live %s: %0d ports, arrivals %0d%%, takes %0d%%, stalls %0d%%, lane room %0d%%, delay %0d",
        test_name, NUM_PORTS, arrival_percent, take_percent, stall_percent, room_percent,
        take_delay);
    drive_inputs();

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (cycle < run_cycles + drain_cycles && !(cycle > run_cycles + 64 && sent == arrived)) begin
      step();
      cycle++;
      if (test_name == "room" && cycle == freeze_until) begin
        foreach (sent_to[plane, port]) begin
          if (sent_to[plane][port] != XP_CELLS) begin
            $error("room: plane %0d output %0d took %0d cells with no take, expected %0d", plane,
                   port, sent_to[plane][port], XP_CELLS);
            errors++;
          end
        end
      end
      @(posedge clk);
    end

    $display("isch live %s: %0d decisions checked, %0d of %0d slots with an eligible VOQ busy",
             test_name, decisions_checked, busy_slots, eligible_slots);
    $display("isch live %s: %0d ready VOQs held back by a full crosspoint, %0d lane downs",
             test_name, full_slots, downs);
    if (busy_slots != eligible_slots) begin
      $error("%0d slots idle while a VOQ was eligible", eligible_slots - busy_slots);
      errors++;
    end
    if (full_slots == 0) begin
      $error("no VOQ was ever held back by crosspoint room");
      errors++;
    end
    if (test_name == "down" && downs == 0) begin
      $error("no lane went down");
      errors++;
    end
    $display("isch live %s: %0d cells arrived, %0d sent, %0d sent into a lane that was down",
             test_name, arrived, sent, lost);
    if (sent != arrived) begin
      $error("%0d cells left in the VOQs after the drain", arrived - sent);
      errors++;
      foreach (xp_cells[plane, port]) begin
        if (xp_cells[plane][port] != 0 || sent_model[plane][port] != take_model[plane][port]) begin
          $display("plane %0d output %0d: %0d in the crosspoint, sent %0d, taken %0d", plane, port,
                   xp_cells[plane][port], sent_model[plane][port], take_model[plane][port]);
        end
      end
    end
    if (decisions_checked == 0) begin
      $error("no decision was checked");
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
