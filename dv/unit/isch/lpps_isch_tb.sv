// Unit testbench for lpps_isch
`include "lpps_defs.vh"

package lpps_isch_tb_pkg;

  localparam int NUM_PORTS = `LPPS_NUM_PORTS;
  localparam int NUM_CLASSES = `LPPS_NUM_CLASSES;

  // Cycle model of one input scheduler. take_sample() is called in the cycle
  // before the decision phase and decide() in the decision phase.
  class isch_model;
    int plane;
    int primary[NUM_CLASSES];
    int secondary[NUM_CLASSES];
    int quota[NUM_CLASSES];
    int current_class;
    int remaining;
    bit eligible[NUM_PORTS][NUM_CLASSES];
    int cells[NUM_PORTS][NUM_CLASSES];
    int moves;
    int primary_sends;
    int secondary_sends;

    function new(int plane);
      this.plane = plane;
      reset();
    endfunction

    function void reset();
      foreach (primary[class_index]) begin
        primary[class_index] = 0;
        secondary[class_index] = 0;
        quota[class_index] = 0;
      end
      current_class = NUM_CLASSES - 1;
      remaining = 0;
      moves = 0;
      primary_sends = 0;
      secondary_sends = 0;
      foreach (eligible[port, class_index]) begin
        eligible[port][class_index] = 0;
        cells[port][class_index] = 0;
      end
    endfunction

    function void take_sample(bit ready[NUM_PORTS][NUM_CLASSES], int queued[NUM_PORTS][NUM_CLASSES],
                              bit credit_ok[NUM_PORTS]);
      foreach (eligible[port, class_index]) begin
        eligible[port][class_index] = ready[port][class_index] && credit_ok[port];
        cells[port][class_index] = queued[port][class_index];
      end
    endfunction

    function bit class_has_eligible(int class_index);
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (eligible[port][class_index]) return 1;
      end
      return 0;
    endfunction

    // First eligible output of a class, scanning from start and wrapping
    function int scan(int class_index, int start);
      for (int step = 0; step < NUM_PORTS; step++) begin
        int port = (start + step) % NUM_PORTS;
        if (eligible[port][class_index]) return port;
      end
      return -1;
    endfunction

    function bit decide(int weight[NUM_CLASSES], output int dest, output int chosen);
      bit any = 0;
      dest   = -1;
      chosen = -1;

      // A primary VOQ that shows no cells loses its quota
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (cells[primary[class_index]][class_index] == 0) quota[class_index] = 0;
        if (class_has_eligible(class_index)) any = 1;
      end
      if (!any) return 0;

      // Class by DWRR, one cell per decision
      if (class_has_eligible(current_class) && remaining > 0) begin
        chosen = current_class;
        remaining--;
      end else begin
        for (int step = 1; step <= NUM_CLASSES; step++) begin
          int class_index = (current_class + step) % NUM_CLASSES;
          if (class_has_eligible(class_index)) begin
            chosen = class_index;
            break;
          end
        end
        current_class = chosen;
        remaining = weight[chosen] - 1;
      end

      // Output by the quota dual-pointer round robin
      if (quota[chosen] == 0) begin
        dest = scan(chosen, (primary[chosen] + 1) % NUM_PORTS);
        primary[chosen] = dest;
        quota[chosen] = (cells[dest][chosen] + 1) / 2;
        moves++;
      end else if (eligible[primary[chosen]][chosen]) begin
        dest = primary[chosen];
        quota[chosen]--;
        primary_sends++;
      end else begin
        dest = scan(chosen, secondary[chosen]);
        secondary[chosen] = (dest + 1) % NUM_PORTS;
        secondary_sends++;
      end
      return 1;
    endfunction
  endclass

endpackage

module lpps_isch_tb;
  import lpps_isch_tb_pkg::*;

  localparam int NUM_PLANES = `LPPS_NUM_PLANES;
  localparam int CNT_W = `LPPS_CNT_W;
  localparam int WEIGHT_W = `LPPS_WEIGHT_W;
  localparam int PHASES = 1 << `LPPS_PHASE_W;
  localparam int CREDIT_LATENCY = 4;
  localparam int MAX_CYCLES = 400000;

  logic                                   clk;
  logic                                   rst_n;
  logic [              `LPPS_PHASE_W-1:0] slot_phase;
  logic [       NUM_CLASSES*WEIGHT_W-1:0] cfg_weight;
  logic [      NUM_PORTS*NUM_CLASSES-1:0] voq_ready  [NUM_PLANES];
  logic [NUM_PORTS*NUM_CLASSES*CNT_W-1:0] voq_cells  [NUM_PLANES];
  logic [      NUM_PORTS*NUM_CLASSES-1:0] voq_bank   [NUM_PLANES];
  logic [                  NUM_PORTS-1:0] credit     [NUM_PLANES];
  logic                                   sched_valid[NUM_PLANES];
  logic [               `LPPS_PORT_W-1:0] sched_dest [NUM_PLANES];
  logic [              `LPPS_CLASS_W-1:0] sched_class[NUM_PLANES];
  logic                                   sched_bank [NUM_PLANES];

  lpps_slot_phase u_slot_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_phase(slot_phase)
  );

  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_dut
    lpps_isch #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_CLASSES(NUM_CLASSES),
        .PLANE_INDEX(plane)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .slot_phase   (slot_phase),
        .cfg_weight   (cfg_weight),
        .s_voq_ready  (voq_ready[plane]),
        .s_voq_cells  (voq_cells[plane]),
        .s_voq_bank   (voq_bank[plane]),
        .s_credit     (credit[plane]),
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
  int reset_at;
  int arrival_percent;
  int credit_percent;
  int stall_percent;
  int class_mask;
  int weight[NUM_CLASSES];

  // Input buffer stand-in: cells queued and cells credited at the head, per VOQ
  int queued[NUM_PLANES][NUM_PORTS][NUM_CLASSES];
  int credited[NUM_PLANES][NUM_PORTS][NUM_CLASSES];
  bit ready_now[NUM_PLANES][NUM_PORTS][NUM_CLASSES];
  int queued_now[NUM_PLANES][NUM_PORTS][NUM_CLASSES];
  bit credit_now[NUM_PLANES][NUM_PORTS];

  // Head cell banks, random every cycle; the decision must carry the sampled one
  bit bank_now[NUM_PLANES][NUM_PORTS][NUM_CLASSES];
  bit bank_sample[NUM_PLANES][NUM_PORTS][NUM_CLASSES];

  // Plane stand-in: credits due back per (plane, output), and stopped outputs
  int credit_due[NUM_PLANES][NUM_PORTS][$];
  bit output_stopped[NUM_PORTS];

  // Decisions presented in the previous cycle, applied to the VOQs now
  bit last_valid[NUM_PLANES];
  int last_dest[NUM_PLANES];
  int last_class[NUM_PLANES];

  // Reference
  isch_model model[NUM_PLANES];
  int model_credits[NUM_PLANES][NUM_PORTS];
  bit expect_valid[NUM_PLANES];
  int expect_dest[NUM_PLANES];
  int expect_class[NUM_PLANES];
  bit expect_bank[NUM_PLANES];

  // Results
  longint cycle;
  longint arrived;
  longint sent;
  longint decisions_checked;
  longint plane_decisions[NUM_PLANES];
  longint class_sent[NUM_CLASSES];
  longint busy_slots;
  longint eligible_slots;
  int errors;
  int sequence_log[$];

  function automatic int phase_of(int plane, int offset);
    return (plane + offset + PHASES) % PHASES;
  endfunction

  task automatic drive_inputs();
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          ready_now[plane][port][class_index]  = credited[plane][port][class_index] > 0;
          queued_now[plane][port][class_index] = queued[plane][port][class_index];
          bank_now[plane][port][class_index]   = 1'($urandom_range(1));
          voq_bank[plane][port*NUM_CLASSES+class_index] <= bank_now[plane][port][class_index];
          voq_ready[plane][port*NUM_CLASSES+class_index] <= ready_now[plane][port][class_index];
          voq_cells[plane][(port*NUM_CLASSES+class_index)*CNT_W+:CNT_W] <=
              CNT_W'(queued[plane][port][class_index]);
        end
      end
    end
  endtask

  task automatic add_cells(int plane, int port, int class_index, int count, bit credit_them);
    queued[plane][port][class_index] += count;
    if (credit_them) credited[plane][port][class_index] += count;
    arrived += count;
  endtask

  // One cycle of the reference, the stand-ins and the checks
  task automatic step();
    int phase = int'(slot_phase);

    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      // Check the decision presented in this cycle
      if (sched_valid[plane] !== expect_valid[plane] ||
          (expect_valid[plane] && (int'(sched_dest[plane]) != expect_dest[plane] ||
                                   int'(sched_class[plane]) != expect_class[plane]))) begin
        $error("cycle %0d plane %0d: decision %0b (%0d, %0d), expected %0b (%0d, %0d)", cycle,
               plane, sched_valid[plane], sched_dest[plane], sched_class[plane],
               expect_valid[plane], expect_dest[plane], expect_class[plane]);
        errors++;
      end else if (expect_valid[plane] && sched_bank[plane] !== expect_bank[plane]) begin
        $error("cycle %0d plane %0d: decision carries bank %0b, the sampled head is in bank %0b",
               cycle, plane, sched_bank[plane], expect_bank[plane]);
        errors++;
      end
      if (expect_valid[plane]) begin
        decisions_checked++;
        plane_decisions[plane]++;
        class_sent[expect_class[plane]]++;
        if (plane == 0)
          sequence_log.push_back(expect_dest[plane] * NUM_CLASSES + expect_class[plane]);
      end
      expect_valid[plane] = 0;

      // Reference for this cycle
      for (int port = 0; port < NUM_PORTS; port++) begin
        credit_now[plane][port] = (model_credits[plane][port] > 0) || credit[plane][port];
        model_credits[plane][port] += int'(credit[plane][port]);
      end
      if (phase == phase_of(plane, -1)) begin
        bit ready_sample [NUM_PORTS] [NUM_CLASSES];
        int queued_sample[NUM_PORTS] [NUM_CLASSES];
        bit credit_sample[NUM_PORTS];
        foreach (ready_sample[port, class_index]) begin
          ready_sample[port][class_index]  = ready_now[plane][port][class_index];
          queued_sample[port][class_index] = queued_now[plane][port][class_index];
        end
        foreach (credit_sample[port]) credit_sample[port] = credit_now[plane][port];
        foreach (ready_sample[port, class_index]) begin
          bank_sample[plane][port][class_index] = bank_now[plane][port][class_index];
        end
        model[plane].take_sample(ready_sample, queued_sample, credit_sample);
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
        if (expect_valid[plane]) expect_bank[plane] = bank_sample[plane][dest][chosen];
        if (any_eligible) eligible_slots++;
        if (expect_valid[plane]) begin
          busy_slots++;
          model_credits[plane][dest]--;
        end
      end
    end

    // The buffer shows a decision from the second cycle after it was presented
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (last_valid[plane]) begin
        int port = last_dest[plane];
        int class_index = last_class[plane];
        if (credited[plane][port][class_index] == 0) begin
          $error("cycle %0d plane %0d: decision on VOQ (%0d, %0d) with no credited cell", cycle,
                 plane, port, class_index);
          errors++;
        end else begin
          credited[plane][port][class_index]--;
          queued[plane][port][class_index]--;
          sent++;
        end
      end
      last_valid[plane] = sched_valid[plane];
      last_dest[plane]  = int'(sched_dest[plane]);
      last_class[plane] = int'(sched_class[plane]);
      if (sched_valid[plane]) begin
        credit_due[plane][int'(sched_dest[plane])].push_back(int'(cycle) + CREDIT_LATENCY);
      end
    end

    // Stopped outputs hold their crosspoint credits
    if (stall_percent > 0 && cycle % 64 == 0) begin
      foreach (output_stopped[port]) begin
        output_stopped[port] = ($urandom_range(99) < stall_percent);
      end
    end

    // Arrivals, at most one cell per plane and slot, and egress credit
    if (cycle < run_cycles) begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (phase == phase_of(plane, 1) && $urandom_range(99) < arrival_percent) begin
          int port = $urandom_range(NUM_PORTS - 1);
          int class_index;
          do class_index = $urandom_range(NUM_CLASSES - 1); while (!class_mask[class_index]);
          add_cells(plane, port, class_index, 1, credit_percent >= 100);
        end
      end
    end
    if (credit_percent < 100) begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
            int uncredited = queued[plane][port][class_index] - credited[plane][port][class_index];
            if (uncredited > 0 && ($urandom_range(
                    999
                ) < credit_percent * 2 || cycle >= run_cycles)) begin
              credited[plane][port][class_index] += $urandom_range(1, uncredited);
            end
          end
        end
      end
    end

    // Crosspoint credit strobes for the next cycle
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        bit strobe = 0;
        if (credit_due[plane][port].size() > 0 && credit_due[plane][port][0] <= cycle + 1 &&
            !(output_stopped[port] && cycle < run_cycles)) begin
          void'(credit_due[plane][port].pop_front());
          strobe = 1;
        end
        credit[plane][port] <= strobe;
      end
    end

    drive_inputs();
  endtask

  task automatic reset_all();
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      model[plane].reset();
      expect_valid[plane] = 0;
      last_valid[plane]   = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        model_credits[plane][port] = 2;
        credit_due[plane][port].delete();
        credit[plane][port] <= 1'b0;
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          queued[plane][port][class_index]   = 0;
          credited[plane][port][class_index] = 0;
        end
      end
    end
    foreach (output_stopped[port]) output_stopped[port] = 0;
    drive_inputs();
  endtask

  // Reset in mid-traffic: the cells queued at the input are lost with it
  task automatic mid_reset();
    foreach (queued[plane, port, class_index]) arrived -= queued[plane][port][class_index];
    rst_n <= 1'b0;
    reset_all();
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("isch %s: reset at cycle %0d", test_name, cycle);
  endtask

  // Uniform single cells at a high load on one class: VOQs mostly hold one
  // cell, so the quota clearing and the secondary pointer carry the load
  task automatic setup_uniform();
    arrival_percent = 95;
    class_mask = 'b0001;
  endtask

  task automatic setup_credit();
    arrival_percent = 90;
    credit_percent = 20;
    stall_percent = 30;
    class_mask = (1 << NUM_CLASSES) - 1;
    foreach (weight[class_index]) weight[class_index] = $urandom_range(1, 6);
  endtask

  task automatic setup_dwrr();
    arrival_percent = 0;
    class_mask = (1 << NUM_CLASSES) - 1;
    foreach (weight[class_index]) weight[class_index] = 2 * class_index + 1;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          add_cells(plane, port, class_index, 400, 1);
        end
      end
    end
  endtask

  task automatic setup_random();
    arrival_percent = $urandom_range(30, 100);
    credit_percent = $urandom_range(5, 100);
    stall_percent = $urandom_range(0, 50);
    class_mask = $urandom_range(1, (1 << NUM_CLASSES) - 1);
    foreach (weight[class_index]) weight[class_index] = $urandom_range(1, 9);
  endtask

  // Plane 0, class 0: one cell for output 1 and five for output 3. The
  // primary moves to output 1, sends its only cell, and must then move on to
  // output 3 in the next slot rather than park on the empty VOQ.
  task automatic setup_onecell();
    arrival_percent = 0;
    class_mask = 'b0001;
    add_cells(0, 1, 0, 1, 1);
    add_cells(0, 3, 0, 5, 1);
  endtask

  task automatic check_onecell();
    int expected[$] = '{1, 3, 3, 3, 3, 3};
    if (sequence_log.size() != expected.size()) begin
      $error("onecell: %0d decisions on plane 0, expected %0d", sequence_log.size(),
             expected.size());
      errors++;
    end
    foreach (expected[index]) begin
      if (index < sequence_log.size() && sequence_log[index] != expected[index] * NUM_CLASSES) begin
        $error("onecell: decision %0d went to output %0d, expected %0d", index,
               sequence_log[index] / NUM_CLASSES, expected[index]);
        errors++;
      end
    end
  endtask

  task automatic check_dwrr();
    longint total = 0;
    int weight_sum = 0;
    foreach (class_sent[class_index]) begin
      total += class_sent[class_index];
      weight_sum += weight[class_index];
    end
    foreach (class_sent[class_index]) begin
      real expected = real'(total) * weight[class_index] / weight_sum;
      $display("dwrr: class %0d sent %0d cells, expected %0.1f", class_index,
               class_sent[class_index], expected);
      if (class_sent[class_index] < expected - NUM_PLANES * weight[class_index] ||
          class_sent[class_index] > expected + NUM_PLANES * weight[class_index]) begin
        $error("dwrr: class %0d share %0d outside %0.1f +- %0d", class_index,
               class_sent[class_index], expected, NUM_PLANES * weight[class_index]);
        errors++;
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    cfg_weight = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "uniform";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    drain_cycles = 4000;
    arrival_percent = 0;
    credit_percent = 100;
    stall_percent = 0;
    class_mask = 1;
    foreach (weight[class_index]) weight[class_index] = 1;
    for (int plane = 0; plane < NUM_PLANES; plane++) model[plane] = new(plane);
    arrived = 0;
    sent = 0;
    errors = 0;
    decisions_checked = 0;
    foreach (plane_decisions[plane]) plane_decisions[plane] = 0;
    busy_slots = 0;
    eligible_slots = 0;
    foreach (class_sent[class_index]) class_sent[class_index] = 0;
    cycle = 0;

    reset_all();
    case (test_name)
      "uniform": setup_uniform();
      "credit":  setup_credit();
      "dwrr":    setup_dwrr();
      "random":  setup_random();
      "onecell": setup_onecell();
      default: begin
        $error("unknown test %s", test_name);
        $fatal(1, "TEST FAILED");
      end
    endcase
    if (test_name == "dwrr") run_cycles = 3000;
    drain_cycles = (run_cycles > 4000) ? run_cycles : 4000;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      cfg_weight[class_index*WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(weight[class_index]);
    end
    $display("isch %s: %0d ports, arrivals %0d%%, credited %0d%%, stalls %0d%%, weights %p",
             test_name, NUM_PORTS, arrival_percent, credit_percent, stall_percent, weight);
    drive_inputs();

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (cycle < run_cycles + drain_cycles) begin
      if (cycle == reset_at) mid_reset();
      step();
      cycle++;
      @(posedge clk);
    end

    // Results
    $display("isch %s: %0d decisions checked, %0d of %0d slots with an eligible VOQ busy",
             test_name, decisions_checked, busy_slots, eligible_slots);
    begin
      int moves = 0;
      int primary_sends = 0;
      int secondary_sends = 0;
      foreach (model[plane]) begin
        moves += model[plane].moves;
        primary_sends += model[plane].primary_sends;
        secondary_sends += model[plane].secondary_sends;
      end
      $display("isch %s: %0d primary moves, %0d cells on quota, %0d by the secondary pointer",
               test_name, moves, primary_sends, secondary_sends);
      if ((test_name == "credit" || test_name == "random") &&
          (moves == 0 || primary_sends == 0 || secondary_sends == 0)) begin
        $error("%s: a decision kind was never taken", test_name);
        errors++;
      end
    end
    if (busy_slots != eligible_slots) begin
      $error("%0d slots idle while a VOQ was eligible", eligible_slots - busy_slots);
      errors++;
    end
    if (test_name == "uniform" || test_name == "credit" || test_name == "random" ||
        test_name == "onecell") begin
      $display("isch %s: %0d cells arrived, %0d sent", test_name, arrived, sent);
      if (sent != arrived) begin
        $error("%0d cells left in the VOQs after the drain", arrived - sent);
        errors++;
      end
    end
    if (test_name == "onecell") check_onecell();
    if (test_name == "dwrr") check_dwrr();
    if (decisions_checked == 0) begin
      $error("no decision was checked");
      errors++;
    end
    foreach (plane_decisions[plane]) begin
      if (test_name != "onecell" && plane_decisions[plane] == 0) begin
        $error("plane %0d never decided", plane);
        errors++;
      end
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
