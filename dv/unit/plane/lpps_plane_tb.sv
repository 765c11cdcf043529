// Plane testbench
`include "lpps_defs.vh"

`ifndef LPPS_TB_PLANE_INDEX
`define LPPS_TB_PLANE_INDEX 0
`endif

`ifndef LPPS_TB_XP_CELLS
`define LPPS_TB_XP_CELLS 2
`endif

module lpps_plane_tb;

  import lpps_plane_tb_pkg::*;

  localparam int NP = `LPPS_NUM_PORTS;
  localparam int PLANE_INDEX = `LPPS_TB_PLANE_INDEX;
  localparam int XP_CELLS = `LPPS_TB_XP_CELLS;
  localparam bit DEEP = XP_CELLS > 2;
  localparam int CREDITS = XP_CELLS;
  localparam int CELLS_W = $clog2(XP_CELLS + 1);
  localparam int COUNT_W = `LPPS_XP_COUNT_W;

  // A deep plane checks each beat on its way out, one cycle later
  localparam int EXTRA_DELAY = DEEP ? 1 : 0;
  localparam int BEATS = `LPPS_BEATS_PER_CELL;

  // The input schedulers decide in phase p, beat 0 enters in p + 3 and the
  // output schedulers pick in p + 4, which is phase p again with four beats
  localparam int DECIDE_PHASE = PLANE_INDEX % BEATS;
  localparam int ENTER_PHASE = (PLANE_INDEX + 3) % BEATS;
  localparam int PICK_PHASE = (PLANE_INDEX + 4) % BEATS;
  localparam int WATCHDOG_CYCLES = 400000;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       s_flush;
  logic [             NP-1:0] s_out_room;
  logic [  NP*NP*COUNT_W-1:0] m_take;
  logic [             NP-1:0] m_ecc_corr;
  logic [             NP-1:0] m_ecc_uncorr;
  logic [             NP-1:0] m_ecc_fatal;
  logic [  `LPPS_PHASE_W-1:0] slot_phase;
  logic [             NP-1:0] s_valid;
  logic [             NP-1:0] s_sop;
  logic [NP*`LPPS_BEAT_W-1:0] s_data;
  logic [ NP*`LPPS_HDR_W-1:0] s_hdr;
  logic [          NP*NP-1:0] m_credit;
  logic [             NP-1:0] m_valid;
  logic [             NP-1:0] m_sop;
  logic [NP*`LPPS_BEAT_W-1:0] m_data;
  logic [ NP*`LPPS_HDR_W-1:0] m_hdr;
  logic                       m_empty;

  always #5 clk = !clk;

  lpps_slot_phase u_slot_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_phase(slot_phase)
  );

  lpps_plane #(
      .NUM_PORTS  (NP),
      .PLANE_INDEX(PLANE_INDEX),
      .XP_CELLS   (XP_CELLS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_flush     (s_flush),
      .s_valid     (s_valid),
      .s_sop       (s_sop),
      .s_data      (s_data),
      .s_hdr       (s_hdr),
      .m_credit    (m_credit),
      .m_take      (m_take),
      .s_out_room  (s_out_room),
      .m_valid     (m_valid),
      .m_sop       (m_sop),
      .m_data      (m_data),
      .m_hdr       (m_hdr),
      .m_empty     (m_empty),
      .m_ecc_corr  (m_ecc_corr),
      .m_ecc_uncorr(m_ecc_uncorr),
      .m_ecc_fatal (m_ecc_fatal)
  );

  // Test state
  string      test_name;
  int         cycle;
  int         errors;
  int         next_id;
  plane_model model;
  int         id_source   [int];

  // Input side: VOQs, crosspoint credits and the cell on each plane input
  plane_cell  voq         [NP]  [NP] [$];
  int         credits     [NP]  [NP];
  int         in_flight   [NP]  [NP];
  int         outstanding [NP]  [NP];
  int         isch_pointer[NP];
  plane_cell  launch      [NP];
  plane_cell  driving     [NP];
  int         driving_beat[NP];

  // Delivery record
  int         generated   [NP]  [NP];
  int         delivered   [NP]  [NP];
  int         lost        [NP]  [NP];
  int         sop_cycles  [NP]  [ $];
  int         sop_sources [NP]  [ $];

  // Output delay line of a deep plane, and the die-build controls
  plane_cell  delay_cell  [NP]  [ $];
  int         delay_beat  [NP]  [ $];
  bit         room        [];
  bit         flushing;
  int         ecc_seen    [ 3];

  // Crosspoint fill levels seen, and cell writes into the half whose last
  // beat is read in the same cycle
  int         level_seen  [int];
  int         half_reuse;

  // Traffic settings
  real        load        [NP];
  int         dest_weight [NP]  [NP];
  int         cells_left  [NP];

  if (XP_CELLS == 2) begin : g_reuse
    for (genvar source = 0; source < NP; source++) begin : g_source
      for (genvar target = 0; target < NP; target++) begin : g_target
        always @(posedge clk) begin
          if (rst_n && dut.g_in[source].g_out[target].u_xpoint.s_valid &&
              dut.g_in[source].g_out[target].u_xpoint.s_sop &&
              dut.g_in[source].g_out[target].u_xpoint.read_enable &&
              dut.g_in[source].g_out[target].u_xpoint.read_beat == BEATS - 1 &&
              dut.g_in[source].g_out[target].u_xpoint.g_flops.write_half_reg ==
              dut.g_in[source].g_out[target].u_xpoint.g_flops.read_half_reg) begin
            half_reuse++;
          end
        end
      end
    end
  end

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic plane_cell new_cell(int source, int target);
    plane_cell item = new(source, target, next_id);
    id_source[next_id] = source;
    next_id++;
    if (!item.randomize()) begin
      $fatal(1, "cell randomize failed");
    end
    generated[source][target]++;
    return item;
  endfunction

  function automatic int pick_dest(int source);
    int total = 0;
    int draw;
    for (int target = 0; target < NP; target++) total += dest_weight[source][target];
    draw = $urandom_range(total - 1);
    for (int target = 0; target < NP; target++) begin
      if (draw < dest_weight[source][target]) return target;
      draw -= dest_weight[source][target];
    end
    return NP - 1;
  endfunction

  // Input scheduler of one input: round robin over the outputs that have a
  // cell and a credit, once per slot in the decision phase
  function automatic void isch_decide(int source);
    for (int offset = 0; offset < NP; offset++) begin
      int target = (isch_pointer[source] + offset) % NP;
      if (voq[source][target].size() > 0 && credits[source][target] > 0) begin
        launch[source] = voq[source][target].pop_front();
        credits[source][target]--;
        in_flight[source][target]++;
        isch_pointer[source] = (target + 1) % NP;
        return;
      end
    end
  endfunction

  function automatic void clear_inputs();
    s_valid = '0;
    s_sop   = '0;
    s_data  = '0;
    s_hdr   = '0;
  endfunction

  // Cells inside the plane are lost on reset, the VOQs stay. A cell still
  // being driven is already counted by the model.
  function automatic void drop_plane_state();
    for (int source = 0; source < NP; source++) begin
      if (launch[source] != null) lost[source][launch[source].target]++;
      launch[source]  = null;
      driving[source] = null;
      for (int target = 0; target < NP; target++) begin
        lost[source][target] += model.cells(source, target);
        credits[source][target] = CREDITS;
        in_flight[source][target] = 0;
        outstanding[source][target] = 0;
      end
    end
    // A cell counts as delivered when its last beat leaves the plane
    for (int target = 0; target < NP; target++) begin
      int beat_index;
      bit counted[int];
      plane_cell item = model.expected(target, beat_index);
      if (item != null) counted[item.id] = 1;
      for (int index = 0; index < delay_cell[target].size(); index++) begin
        if (delay_cell[target][index] != null) counted[delay_cell[target][index].id] = 1;
      end
      foreach (counted[id]) lost[id_source[id]][target]++;
    end
    model.reset();
    reset_delay();
  endfunction

  function automatic void reset_delay();
    for (int target = 0; target < NP; target++) begin
      delay_cell[target].delete();
      delay_beat[target].delete();
      repeat (EXTRA_DELAY) begin
        delay_cell[target].push_back(null);
        delay_beat[target].push_back(0);
      end
    end
  endfunction

  function automatic bit delay_empty();
    for (int target = 0; target < NP; target++) begin
      for (int index = 0; index < delay_cell[target].size(); index++) begin
        if (delay_cell[target][index] != null) return 0;
      end
    end
    return 1;
  endfunction

  // Outputs of this cycle against the model
  task automatic check_outputs();
    logic [NP*NP-1:0] credit_expected = '0;
    plane_cell finished[$];

    for (int source = 0; source < NP; source++) begin
      for (int target = 0; target < NP; target++) begin
        int seen = int'(dut.xpoint_cells[CELLS_W*(source*NP+target)+:CELLS_W]);
        int count = int'(m_take[COUNT_W*(source*NP+target)+:COUNT_W]);
        if (seen != model.cells(source, target)) begin
          fail($sformatf(
               "crosspoint (%0d, %0d) holds %0d cells, model %0d",
               source,
               target,
               seen,
               model.cells(
                   source, target
               )
               ));
        end
        if (DEEP && count != model.taken[source*NP+target]) begin
          fail($sformatf(
               "crosspoint (%0d, %0d) take count %0d, model %0d",
               source,
               target,
               count,
               model.taken[source*NP+target]
               ));
        end
      end
    end

    for (int pair = 0; pair < NP * NP; pair++) begin
      level_seen[model.cells(pair/NP, pair%NP)]++;
    end

    // A deep plane also counts a beat entering it
    if (m_empty !== (model.empty() && delay_empty() && !(DEEP && s_valid != '0))) begin
      fail($sformatf("m_empty %b, model %b", m_empty, model.empty() && delay_empty()));
    end

    for (int index = 0; index < NP; index++) begin
      ecc_seen[0] += int'(m_ecc_corr[index]);
      ecc_seen[1] += int'(m_ecc_uncorr[index]);
      ecc_seen[2] += int'(m_ecc_fatal[index]);
    end

    for (int target = 0; target < NP; target++) begin
      int beat_index;
      plane_cell item = model.expected(target, beat_index);
      if (EXTRA_DELAY > 0) begin
        delay_cell[target].push_back(item);
        delay_beat[target].push_back(beat_index);
        item = delay_cell[target].pop_front();
        beat_index = delay_beat[target].pop_front();
      end
      if (item == null) begin
        if (m_valid[target] !== 1'b0) fail($sformatf("output %0d valid while idle", target));
      end else begin
        if (m_valid[target] !== 1'b1 || m_sop[target] !== (beat_index == 0)) begin
          fail($sformatf(
               "output %0d valid %b sop %b, expected beat %0d of cell %0d",
               target,
               m_valid[target],
               m_sop[target],
               beat_index,
               item.id
               ));
        end
        if (m_data[target*`LPPS_BEAT_W+:`LPPS_BEAT_W] !== item.out_beat(beat_index)) begin
          fail($sformatf(
               "output %0d beat %0d of cell %0d (input %0d) data mismatch",
               target,
               beat_index,
               item.id,
               item.source
               ));
        end
        if (beat_index == 0) begin
          if (m_hdr[target*`LPPS_HDR_W+:`LPPS_HDR_W] !== item.out_header()) begin
            fail($sformatf(
                 "output %0d header %h, expected %h",
                 target,
                 m_hdr[target*`LPPS_HDR_W+:`LPPS_HDR_W],
                 item.out_header()
                 ));
          end
          credit_expected[item.source*NP+target] = 1'b1;
          sop_cycles[target].push_back(cycle);
          sop_sources[target].push_back(item.source);
        end
        if (beat_index == `LPPS_BEATS_PER_CELL - 1) delivered[item.source][target]++;
      end
      // Strobes beside their beat
      if (DEEP) begin
        bit [2:0] strobes = (item == null) ? 3'b000 : item.ecc_strobes(beat_index);
        bit [2:0] seen = {m_ecc_fatal[target], m_ecc_uncorr[target], m_ecc_corr[target]};
        if (seen !== strobes) begin
          fail($sformatf(
               "output %0d ECC strobes fatal, uncorrectable, corrected %b, expected %b",
               target,
               seen,
               strobes
               ));
        end
      end
    end

    if (m_credit !== credit_expected) begin
      fail($sformatf("m_credit %h, expected %h", m_credit, credit_expected));
    end

    model.advance(finished);
  endtask

  // Credits held + cells on their way + cells in the crosspoint = 2
  task automatic check_credits();
    for (int source = 0; source < NP; source++) begin
      for (int target = 0; target < NP; target++) begin
        int total = credits[source][target] + in_flight[source][target] +
            outstanding[source][target];
        if (total != CREDITS || outstanding[source][target] < 0) begin
          fail($sformatf(
               "credits of (%0d, %0d): %0d held, %0d in flight, %0d in crosspoint",
               source,
               target,
               credits[source][target],
               in_flight[source][target],
               outstanding[source][target]
               ));
        end
      end
    end
  endtask

  task automatic take_credits();
    for (int source = 0; source < NP; source++) begin
      for (int target = 0; target < NP; target++) begin
        if (m_credit[source*NP+target]) begin
          credits[source][target]++;
          outstanding[source][target]--;
        end
      end
    end
  endtask

  // Next cycle's plane inputs
  task automatic drive_inputs();
    clear_inputs();
    for (int source = 0; source < NP; source++) begin
      if (driving[source] == null && launch[source] != null && slot_phase == ENTER_PHASE) begin
        driving[source] = launch[source];
        driving_beat[source] = 0;
        launch[source] = null;
        in_flight[source][driving[source].target]--;
        outstanding[source][driving[source].target]++;
        model.arrive(driving[source]);
      end
      if (driving[source] != null) begin
        s_valid[source] = 1'b1;
        s_sop[source] = (driving_beat[source] == 0);
        s_data[source*`LPPS_BEAT_W+:`LPPS_BEAT_W] = driving[source].beat(driving_beat[source]);
        if (driving_beat[source] == 0) begin
          s_hdr[source*`LPPS_HDR_W+:`LPPS_HDR_W] = driving[source].header();
        end
        driving_beat[source]++;
        if (driving_beat[source] == `LPPS_BEATS_PER_CELL) driving[source] = null;
      end
    end
  endtask

  // New cells, one chance per input per slot
  task automatic generate_traffic();
    for (int source = 0; source < NP; source++) begin
      if (cells_left[source] > 0 && $urandom_range(999) < int'(load[source] * 1000.0)) begin
        int target = pick_dest(source);
        voq[source][target].push_back(new_cell(source, target));
        cells_left[source]--;
      end
    end
  endtask

  function automatic bit traffic_done();
    for (int source = 0; source < NP; source++) begin
      if (cells_left[source] > 0 || launch[source] != null || driving[source] != null) return 0;
      for (int target = 0; target < NP; target++) begin
        if (voq[source][target].size() > 0) return 0;
      end
    end
    return model.empty() && delay_empty();
  endfunction

  // One clock of the environment, run at the falling edge
  task automatic step(bit make_traffic);
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      clear_inputs();
      return;
    end
    check_outputs();
    if (slot_phase == PICK_PHASE) begin
      // The schedulers decided on the room driven a cycle ago
      bit applied[] = new[NP];
      foreach (applied[target]) applied[target] = s_out_room[target];
      model.decide(applied);
    end
    if (slot_phase == DECIDE_PHASE) begin
      if (make_traffic) generate_traffic();
      for (int source = 0; source < NP; source++) begin
        if (launch[source] == null && !flushing) isch_decide(source);
      end
    end
    take_credits();
    check_credits();
    if (flushing) clear_inputs();
    else drive_inputs();
    for (int target = 0; target < NP; target++) s_out_room[target] = room[target];
  endtask

  // Flush of the die build: no cell enters while it is high, and every cell
  // inside the plane is gone when it falls
  task automatic flush(int cycles);
    flushing = 1'b1;
    s_flush  = 1'b1;
    clear_inputs();
    drop_plane_state();
    repeat (cycles) step(0);
    s_flush  = 1'b0;
    flushing = 1'b0;
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    s_flush = 1'b0;
    flushing = 1'b0;
    clear_inputs();
    drop_plane_state();
    repeat (cycles) step(0);
    rst_n = 1'b1;
  endtask

  task automatic run_until_done(bit make_traffic);
    while (!traffic_done()) step(make_traffic);
    repeat (8) step(0);
  endtask

  // Test setups
  task automatic setup_uniform(real offered, int cells_per_input);
    for (int source = 0; source < NP; source++) begin
      load[source] = offered;
      cells_left[source] = cells_per_input;
      for (int target = 0; target < NP; target++) dest_weight[source][target] = 1;
    end
  endtask

  task automatic setup_random(int cells_per_input);
    int preferred;
    for (int source = 0; source < NP; source++) begin
      load[source] = real'($urandom_range(20, 100)) / 100.0;
      cells_left[source] = cells_per_input;
      for (int target = 0; target < NP; target++) begin
        dest_weight[source][target] = $urandom_range(0, 8);
      end
      preferred = $urandom_range(NP - 1);
      dest_weight[source][preferred] += 1;
    end
  endtask

  task automatic fill_voq(int source, int target, int count);
    repeat (count) voq[source][target].push_back(new_cell(source, target));
  endtask

  // One cell per slot leaves every output that has a cell waiting
  task automatic check_no_gap(int target, int first, int last);
    for (int index = first + 1; index <= last && index < sop_cycles[target].size(); index++) begin
      if (sop_cycles[target][index] - sop_cycles[target][index-1] != BEATS) begin
        fail($sformatf(
             "output %0d idle between cells %0d and %0d (cycles %0d and %0d)",
             target,
             index - 1,
             index,
             sop_cycles[target][index-1],
             sop_cycles[target][index]
             ));
      end
    end
  endtask

  task automatic test_pair();
    int source = $urandom_range(NP - 1);
    int target = $urandom_range(NP - 1);
    int count = 200;
    $display("pair: input %0d to output %0d, %0d cells", source, target, count);
    fill_voq(source, target, count);
    run_until_done(0);
    if (sop_cycles[target].size() != count) fail("pair: cells missing");
    check_no_gap(target, 0, count - 1);
  endtask

  task automatic test_column();
    int target = $urandom_range(NP - 1);
    int count = 40;
    $display("column: every input to output %0d, %0d cells each", target, count);
    for (int source = 0; source < NP; source++) fill_voq(source, target, count);
    run_until_done(0);
    check_no_gap(target, 0, NP * count - 1);
    for (int index = 1; index < sop_sources[target].size(); index++) begin
      if (sop_sources[target][index] != (sop_sources[target][index-1] + 1) % NP) begin
        fail($sformatf(
             "column: input %0d served after input %0d",
             sop_sources[target][index],
             sop_sources[target][index-1]
             ));
      end
    end
  endtask

  task automatic test_random();
    setup_random(NP > 4 ? 150 : 400);
    run_until_done(1);
  endtask

  task automatic test_full_load();
    setup_uniform(1.0, NP > 4 ? 150 : 400);
    run_until_done(1);
  endtask

  task automatic test_reset();
    setup_uniform(0.9, NP > 4 ? 120 : 300);
    repeat ($urandom_range(300, 600)) step(1);
    apply_reset($urandom_range(2, 5));
    if (m_empty !== 1'b1) fail("plane not empty after reset");
    if (m_valid !== '0 || m_credit !== '0) fail("outputs active after reset");
    repeat ($urandom_range(100, 300)) step(1);
    apply_reset(2);
    run_until_done(1);
  endtask

  // Every input fills its crosspoint of one output while the output has no
  // lane room, one more cell waits for a credit, then the column drains
  task automatic test_deep_fill();
    int target = $urandom_range(NP - 1);
    int count = XP_CELLS + 1;
    $display("deep_fill: output %0d without room, %0d cells from every input", target, count);
    room[target] = 1'b0;
    for (int source = 0; source < NP; source++) fill_voq(source, target, count);
    repeat (4 * XP_CELLS + 40) step(0);
    for (int source = 0; source < NP; source++) begin
      if (model.cells(source, target) != XP_CELLS || voq[source][target].size() != 1) begin
        fail($sformatf(
             "deep_fill: input %0d holds %0d cells with %0d waiting",
             source,
             model.cells(
                 source, target
             ),
             voq[source][target].size()
             ));
      end
    end
    if (sop_cycles[target].size() != 0) fail("deep_fill: output sent without room");
    room[target] = 1'b1;
    run_until_done(0);
    check_no_gap(target, 0, NP * count - 1);
  endtask

  // Lane room of every output toggles at random under full load
  task automatic test_room();
    setup_uniform(1.0, NP > 4 ? 100 : 300);
    while (!traffic_done()) begin
      for (int target = 0; target < NP; target++) begin
        if ($urandom_range(99) < 5) room[target] = !room[target];
      end
      step(1);
    end
    for (int target = 0; target < NP; target++) room[target] = 1'b1;
    repeat (8) step(0);
  endtask

  // Flushes of one to six cycles in traffic
  task automatic test_flush();
    setup_uniform(0.9, NP > 4 ? 120 : 300);
    repeat (3) begin
      repeat ($urandom_range(150, 400)) step(1);
      flush($urandom_range(1, 6));
      if (m_empty !== 1'b1) fail("plane not empty after a flush");
      if (m_take !== '0) fail("take counts not cleared by a flush");
    end
    run_until_done(1);
  endtask

  // Lane room toggles under full load, so every crosspoint runs through all
  // its fill levels. The checker holds the bound in every cycle.
  task automatic test_occupancy();
    test_room();
    for (int level = 0; level <= XP_CELLS; level++) begin
      if (!level_seen.exists(level))
        fail($sformatf("occupancy: no crosspoint held %0d cells", level));
    end
    foreach (level_seen[level]) begin
      $display("occupancy: %0d cells in %0d crosspoint cycles", level, level_seen[level]);
    end
  endtask

  // Two cells wait in one crosspoint while its output has no room. When the
  // room returns, the credit of the first cell brings a third cell whose
  // beat 0 lands in the first cell's half as its last beat is read.
  task automatic test_half_reuse();
    int source = $urandom_range(NP - 1);
    int target = $urandom_range(NP - 1);
    int count = 24;
    $display("half_reuse: input %0d to output %0d, %0d cells", source, target, count);
    fill_voq(source, target, count);
    repeat (6) begin
      room[target] = 1'b0;
      repeat ($urandom_range(3, 6) * BEATS) step(0);
      if (model.cells(source, target) != XP_CELLS) fail("half_reuse: crosspoint not full");
      room[target] = 1'b1;
      repeat ($urandom_range(1, 3) * BEATS) step(0);
    end
    run_until_done(0);
    if (sop_cycles[target].size() != count) fail("half_reuse: cells missing");
    // With four beats the credit comes back too late for the overlap
    if (BEATS > 4 && half_reuse == 0) fail("half_reuse: no cell written into a half being read");
    $display("half_reuse: %0d cells written into a half on its last read", half_reuse);
  endtask

`ifdef LPPS_TB_DEEP
  // Crosspoint (1, 2) sits in three 64-bit register file columns
  localparam int ECC_SOURCE = 1;
  localparam int ECC_TARGET = 2;
  localparam int WORD_DATA_W = `LPPS_BEAT_W + 9;
  localparam int WORD_W = WORD_DATA_W + `LPPS_HDR_W + 7;

  task automatic flip_word_bit(int address, int bit_index);
    case (bit_index / 64)
      0:
      dut.g_in[1].g_out[2].u_xpoint.g_ram.u_ram.g_macros.g_row[0].g_col[0].g_regfile.u_macro.mem[address][bit_index%64] =
          ~dut.g_in[1].g_out[2].u_xpoint.g_ram.u_ram.g_macros.g_row[0].g_col[0].g_regfile.u_macro.mem[address][bit_index%64];
      1:
      dut.g_in[1].g_out[2].u_xpoint.g_ram.u_ram.g_macros.g_row[0].g_col[1].g_regfile.u_macro.mem[address][bit_index%64] =
          ~dut.g_in[1].g_out[2].u_xpoint.g_ram.u_ram.g_macros.g_row[0].g_col[1].g_regfile.u_macro.mem[address][bit_index%64];
      default:
      dut.g_in[1].g_out[2].u_xpoint.g_ram.u_ram.g_macros.g_row[0].g_col[2].g_regfile.u_macro.mem[address][bit_index%64] =
          ~dut.g_in[1].g_out[2].u_xpoint.g_ram.u_ram.g_macros.g_row[0].g_col[2].g_regfile.u_macro.mem[address][bit_index%64];
    endcase
  endtask

  function automatic int word_address(int cell_index, int beat_index);
    int slot = (int'(dut.g_in[1].g_out[2].u_xpoint.g_ram.read_slot_reg) + cell_index) % XP_CELLS;
    return slot * `LPPS_BEATS_PER_CELL + beat_index;
  endfunction

  task automatic flip_code(plane_cell item, int cell_index, int beat_index, int bit_index);
    flip_word_bit(word_address(cell_index, beat_index), bit_index);
    if (bit_index >= WORD_DATA_W) begin
      item.hdr_code_flips++;
      if (bit_index - WORD_DATA_W < `LPPS_HDR_W) item.hdr_flip[bit_index-WORD_DATA_W] ^= 1'b1;
    end else begin
      item.beat_code_flips[beat_index]++;
      if (bit_index < `LPPS_BEAT_W) item.beat_flip[beat_index][bit_index] ^= 1'b1;
    end
  endtask

  // Cells of crosspoint (1, 2) held while output 2 has no room, bits flipped
  // in their stored words, then the column drains. Each cell takes one error
  // place in turn: the header beside beat 0, then beats 0 to 3. Single-bit
  // errors are corrected anywhere in the code. A double-bit error leaves the
  // beat as read. In the header it sets the error bit and is fatal, in beat 0
  // it sets the error bit, and in beats 1 to 3 it is only strobed beside its
  // beat, for the link to mark the cell. Every other cell leaves untouched.
  task automatic test_ecc(bit doubles);
    int count = XP_CELLS;
    int expected[3] = '{0, 0, 0};
    $display("ecc: %0d cells in crosspoint (%0d, %0d), %s errors", count, ECC_SOURCE, ECC_TARGET,
             doubles ? "double-bit" : "single-bit");
    room[ECC_TARGET] = 1'b0;
    fill_voq(ECC_SOURCE, ECC_TARGET, count);
    repeat (4 * count + 40) step(0);
    if (model.cells(ECC_SOURCE, ECC_TARGET) != count) fail("ecc: crosspoint not filled");
    for (int index = 0; index < count; index++) begin
      plane_cell item = model.held_cell(ECC_SOURCE, ECC_TARGET, index);
      int place = index % 6;
      int first_bit;
      int second_bit;
      if (place == 5) begin
        // Every sixth cell is left alone
        continue;
      end else if (place == 0 && !doubles) begin
        flip_code(item, index, 0, WORD_DATA_W + $urandom_range(WORD_W - WORD_DATA_W - 1));
        expected[0]++;
      end else if (place == 0) begin
        // Two header bits other than the error bit
        first_bit  = $urandom_range(`LPPS_HDR_ERR - 1);
        second_bit = (first_bit + 1 + $urandom_range(`LPPS_HDR_ERR - 2)) % `LPPS_HDR_ERR;
        flip_code(item, index, 0, WORD_DATA_W + first_bit);
        flip_code(item, index, 0, WORD_DATA_W + second_bit);
        item.flag_error = 1'b1;
        expected[2]++;
      end else if (!doubles) begin
        flip_code(item, index, place - 1, $urandom_range(WORD_DATA_W - 1));
        expected[0]++;
      end else begin
        first_bit  = $urandom_range(`LPPS_BEAT_W - 1);
        second_bit = (first_bit + 1 + $urandom_range(`LPPS_BEAT_W - 2)) % `LPPS_BEAT_W;
        flip_code(item, index, place - 1, first_bit);
        flip_code(item, index, place - 1, second_bit);
        if (place == 1) item.flag_error = 1'b1;
        expected[1]++;
      end
    end
    room[ECC_TARGET] = 1'b1;
    run_until_done(0);
    for (int kind = 0; kind < 3; kind++) begin
      if (ecc_seen[kind] != expected[kind]) begin
        fail($sformatf(
             "ecc: %0d corrected, %0d uncorrectable, %0d fatal reported, expected %0d, %0d, %0d",
             ecc_seen[0],
             ecc_seen[1],
             ecc_seen[2],
             expected[0],
             expected[1],
             expected[2]
             ));
        break;
      end
    end
    $display("ecc: %0d corrected, %0d uncorrectable, %0d fatal", ecc_seen[0], ecc_seen[1],
             ecc_seen[2]);
  endtask
`endif

  // Final accounting: every cell delivered exactly once
  task automatic check_delivery();
    for (int source = 0; source < NP; source++) begin
      for (int target = 0; target < NP; target++) begin
        if (delivered[source][target] + lost[source][target] != generated[source][target]) begin
          fail($sformatf(
               "(%0d, %0d): %0d generated, %0d delivered, %0d lost at reset",
               source,
               target,
               generated[source][target],
               delivered[source][target],
               lost[source][target]
               ));
        end
        if (credits[source][target] != CREDITS) begin
          fail($sformatf(
               "(%0d, %0d): %0d credits at the end", source, target, credits[source][target]));
        end
      end
    end
    if (m_empty !== 1'b1) fail("plane not empty at the end");
  endtask

  initial begin
    int total;
    model = new(NP);
    room  = new[NP];
    foreach (room[target]) room[target] = 1'b1;
    s_out_room = '1;
    s_flush = 1'b0;
    flushing = 1'b0;
    reset_delay();
    for (int source = 0; source < NP; source++) begin
      for (int target = 0; target < NP; target++) begin
        credits[source][target] = CREDITS;
      end
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    $display("lpps_plane_tb: test %s, %0d ports, plane %0d, %0d-cell crosspoints", test_name, NP,
             PLANE_INDEX, XP_CELLS);

    clear_inputs();
    rst_n = 1'b0;
    repeat (3) step(0);
    rst_n = 1'b1;

    case (test_name)
      "pair": test_pair();
      "column": test_column();
      "random": test_random();
      "full_load": test_full_load();
      "reset": test_reset();
      "deep_fill": test_deep_fill();
      "room": test_room();
      "flush": test_flush();
      "occupancy": test_occupancy();
      "half_reuse": test_half_reuse();
`ifdef LPPS_TB_DEEP
"ecc_single": test_ecc(0);
      "ecc_double": test_ecc(1);
`endif
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    check_delivery();
    total = 0;
    foreach (delivered[source, target]) total += delivered[source][target];
    $display("%0d cells delivered in %0d cycles", total, cycle);
    if (errors == 0 && total > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
