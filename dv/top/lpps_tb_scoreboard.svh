// Egress scoreboard and measured figures

function automatic cell_t keep_bits(keep_t keep);
  cell_t bits;
  for (int b = 0; b < KEEP_W; b++) bits[b*8+:8] = {8{keep[b]}};
  return bits;
endfunction

class lpps_stats;
  longint window_start;
  longint window_end = -1;
  longint offered[NUM_PORTS][NUM_PORTS][NUM_CLASSES];
  longint delivered[NUM_PORTS][NUM_PORTS][NUM_CLASSES];
  longint out_cells[NUM_PORTS][NUM_CLASSES];

  longint latency_count;
  longint latency_sum;
  longint latency_max;

  longint voq_origin;
  longint voq_window[$];
  real voq_sum[$];

  function void open_window(longint from, longint stop = -1);
    window_start = from;
    window_end   = stop;
    foreach (offered[i, j, c]) begin
      offered[i][j][c]   = 0;
      delivered[i][j][c] = 0;
    end
    foreach (out_cells[j, c]) out_cells[j][c] = 0;
    latency_count = 0;
    latency_sum   = 0;
    latency_max   = 0;
  endfunction

  function bit in_window(longint cycle);
    return cycle >= window_start && (window_end < 0 || cycle < window_end);
  endfunction

  function void set_voq_windows(longint origin, longint ends[$]);
    voq_origin = origin;
    voq_window = ends;
    voq_sum.delete();
    foreach (ends[k]) voq_sum.push_back(0.0);
  endfunction

  function void sample_voq(longint cycle, longint cells);
    foreach (voq_window[k])
    if (cycle >= voq_origin && cycle < voq_origin + voq_window[k]) voq_sum[k] += cells;
  endfunction

  function real voq_mean(int k);
    return voq_sum[k] / voq_window[k] / NUM_PORTS;
  endfunction

  // Mean over the cycles that window k adds to window k - 1
  function real voq_segment_mean(int k);
    return (voq_sum[k] - voq_sum[k-1]) / (voq_window[k] - voq_window[k-1]) / NUM_PORTS;
  endfunction

  function longint sum_offered(int src = -1, int dest = -1, int cls = -1);
    longint total = 0;
    foreach (offered[i, j, c])
    if ((src < 0 || i == src) && (dest < 0 || j == dest) && (cls < 0 || c == cls))
      total += offered[i][j][c];
    return total;
  endfunction

  function longint sum_delivered(int src = -1, int dest = -1, int cls = -1);
    longint total = 0;
    foreach (delivered[i, j, c])
    if ((src < 0 || i == src) && (dest < 0 || j == dest) && (cls < 0 || c == cls))
      total += delivered[i][j][c];
    return total;
  endfunction
endclass

class lpps_scoreboard;
  lpps_stats stats;
  lpps_copy expected[NUM_PORTS][NUM_PORTS][NUM_CLASSES][$];
  longint outstanding;
  longint checked;
  longint flow_packets[NUM_PORTS][NUM_PORTS][NUM_CLASSES];
  longint flow_bytes[NUM_PORTS][NUM_PORTS][NUM_CLASSES];

  // Egress space per output and class, bounded from the ports and observation points
  longint used_low[NUM_PORTS][NUM_CLASSES];
  longint used_high[NUM_PORTS][NUM_CLASSES];
  longint used_peak[NUM_PORTS][NUM_CLASSES];
  longint claims_peak[NUM_PORTS];
  int min_low[NUM_CLASSES];
  int cap[NUM_CLASSES];
  bit cap_armed[NUM_PORTS][NUM_CLASSES];

  // Egress state per output
  lpps_copy current[NUM_PORTS];
  bit stray[NUM_PORTS];
  int beat[NUM_PORTS];
  bit held[NUM_PORTS];
  bit in_packet[NUM_PORTS];
  cell_t held_data[NUM_PORTS];
  keep_t held_keep[NUM_PORTS];
  bit held_last[NUM_PORTS];
  logic [TUSER_OUT_W-1:0] held_user[NUM_PORTS];
  longint beat_start[NUM_PORTS];
  longint last_beat_cycle[NUM_PORTS];
  longint gaps[NUM_PORTS];
  longint out_packets[NUM_PORTS];

  // Outputs stopped by an uncorrectable error in their control tables. A failed cell link
  // cuts its packet after the cell it links, and nothing leaves the output after that packet.
  longint stop_from[NUM_PORTS];
  int stop_allowance[NUM_PORTS];
  int stop_starts[NUM_PORTS];
  longint begun[NUM_PORTS][$];
  lpps_packet cut_packet[NUM_PORTS];
  int cut_beat[NUM_PORTS];
  bit cut_done[NUM_PORTS];

  string errors[$];

  function new(lpps_stats stats);
    this.stats = stats;
  endfunction

  function void error(string text);
    errors.push_back(text);
  endfunction

  function void add(lpps_copy copy);
    expected[copy.packet.src][copy.dest][copy.packet.cls].push_back(copy);
    outstanding++;
    used_high[copy.dest][copy.packet.cls] += copy.packet.declared_len;
  endfunction

  // A copy holds its cells from before its first cell enters a plane
  function void reached_plane(lpps_copy copy, longint cycle);
    int cls;
    cls = copy.packet.cls;
    copy.planes_reached = 1;
    copy.t_plane = cycle;
    used_low[copy.dest][cls] += copy.packet.stored_cells;
    if (used_low[copy.dest][cls] > used_peak[copy.dest][cls])
      used_peak[copy.dest][cls] = used_low[copy.dest][cls];
  endfunction

  function void set_min(int cls, int value);
    if (value < min_low[cls]) min_low[cls] = value;
  endfunction

  function void set_cap(int cls, int value);
    if (value < cap[cls]) foreach (cap_armed[j]) cap_armed[j][cls] = 0;
    cap[cls] = value;
  endfunction

  function longint claims(int port);
    longint total = 0;
    for (int c = 0; c < NUM_CLASSES; c++)
    total += (used_low[port][c] > min_low[c]) ? used_low[port][c] : min_low[c];
    return total;
  endfunction

  // Claims within the store and cells within the cap, once a cycle. Cells read
  // into the output buffer may already be returned, so the bounds allow for them.
  function void check_space(longint cycle);
    for (int j = 0; j < NUM_PORTS; j++) begin
      longint total;
      total = claims(j);
      if (total > claims_peak[j]) claims_peak[j] = total;
      if (total > EBUF_CELLS + EGRESS_READ_AHEAD)
        error($sformatf(
              "out %0d cycle %0d: claims %0d above EBUF_CELLS (in use %0d %0d %0d %0d, minimums %0d %0d %0d %0d)",
              j,
              cycle,
              total,
              used_low[j][0],
              used_low[j][1],
              used_low[j][2],
              used_low[j][3],
              min_low[0],
              min_low[1],
              min_low[2],
              min_low[3]
              ));
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!cap_armed[j][c] && used_high[j][c] <= cap[c]) cap_armed[j][c] = 1;
        if (cap_armed[j][c] && used_low[j][c] > cap[c] + EGRESS_READ_AHEAD)
          error($sformatf(
                "out %0d cycle %0d: class %0d holds %0d cells, above POOL_CAP %0d",
                j,
                cycle,
                c,
                used_low[j][c],
                cap[c]
                ));
      end
    end
  endfunction

  function longint pending_at(int dest);
    longint total = 0;
    for (int i = 0; i < NUM_PORTS; i++)
    for (int c = 0; c < NUM_CLASSES; c++) total += expected[i][dest][c].size();
    return total + (current[dest] != null);
  endfunction

  // Packets whose first beat may still be taken at an output after its stop
  function void stop_output(int port, longint from, int allowance);
    stop_from[port] = from;
    stop_allowance[port] = allowance;
    stop_starts[port] = 0;
    for (int k = 0; k < begun[port].size(); k++) if (begun[port][k] > from) stop_starts[port]++;
  endfunction

  function void cut_after(int port, lpps_packet packet, int beat);
    cut_packet[port] = packet;
    cut_beat[port]   = beat;
    cut_done[port]   = 0;
  endfunction

  function int cells_out(lpps_copy copy);
    if (copy.packet == cut_packet[copy.dest]) return cut_beat[copy.dest] + 1;
    return copy.packet.stored_cells;
  endfunction

  longint xoff_rise[NUM_PORTS*NUM_CLASSES];
  int xoff_starts[NUM_PORTS][NUM_CLASSES];

  function void egress(longint cycle, int port, bit valid, bit ready, cell_t data, keep_t keep,
                       bit last, logic [TUSER_OUT_W-1:0] user, logic [NUM_CLASSES-1:0] xoff_before);
    int src, cls;

    // Handshake rules
    if (held[port]) begin
      if (!valid)
        error($sformatf("out %0d cycle %0d: tvalid fell before the beat was taken", port, cycle));
      else if (data !== held_data[port] || keep !== held_keep[port] || last !== held_last[port] ||
               user !== held_user[port])
        error($sformatf("out %0d cycle %0d: beat changed while waiting for tready", port, cycle));
    end
    // Packets chosen before m_xoff rose may still start (seven at most)
    for (int c = 0; c < NUM_CLASSES; c++) if (!xoff_before[c]) xoff_starts[port][c] = 0;
    if (valid && !held[port]) begin
      beat_start[port] = cycle;
      cls = user[`LPPS_TUO_CLASS];
      if (!in_packet[port] && xoff_before[cls] && ++xoff_starts[port][cls] > XOFF_LATE_STARTS)
        error($sformatf(
              "out %0d cycle %0d: class %0d packet %0d started under m_xoff, high since cycle %0d",
              port,
              cycle,
              cls,
              xoff_starts[port][cls],
              xoff_rise[port*NUM_CLASSES+cls]
              ));
      if (cut_done[port])
        error($sformatf("out %0d cycle %0d: beat after the packet cut by a failed link", port, cycle
              ));
    end
    held[port] = valid && !ready;
    held_data[port] = data;
    held_keep[port] = keep;
    held_last[port] = last;
    held_user[port] = user;
    if (!(valid && ready)) return;

    src = user[`LPPS_TUO_SRC];
    cls = user[`LPPS_TUO_CLASS];
    if (!in_packet[port]) begin
      begun[port].push_back(cycle);
      if (begun[port].size() > 16) void'(begun[port].pop_front());
      if (stop_from[port] >= 0 && cycle > stop_from[port] &&
          ++stop_starts[port]
          > stop_allowance[port])
        error($sformatf(
              "out %0d cycle %0d: packet %0d began after the output stopped in cycle %0d",
              port,
              cycle,
              stop_starts[port],
              stop_from[port]
              ));
      in_packet[port] = 1;
      beat[port] = 0;
      stray[port] = 0;
      if (src >= NUM_PORTS || expected[src][port][cls].size() == 0) begin
        error($sformatf(
              "out %0d cycle %0d: packet from in %0d class %0d (id %0d) was not expected",
              port,
              cycle,
              src,
              cls,
              data[31:0]
              ));
        stray[port] = 1;
      end else begin
        current[port] = expected[src][port][cls].pop_front();
        if (keep[3:0] == 4'hF && data[31:0] != current[port].packet.id)
          error($sformatf(
                "out %0d cycle %0d: packet id %0d arrived where %s was due",
                port,
                cycle,
                data[31:0],
                current[port].describe()
                ));
        if (current[port].packet.t_first >= 0 && stats.in_window(cycle)) begin
          longint latency;
          latency = beat_start[port] - current[port].packet.t_first;
          stats.latency_count++;
          stats.latency_sum += latency;
          if (latency > stats.latency_max) stats.latency_max = latency;
        end
      end
    end
    if (last_beat_cycle[port] >= 0 && last_beat_cycle[port] != cycle - 1 && stats.in_window(cycle))
      gaps[port]++;
    last_beat_cycle[port] = cycle;

    if (!stray[port]) begin
      check_beat(cycle, port, data, keep, last, user);
      if (current[port].planes_reached) used_low[port][current[port].packet.cls]--;
      used_high[port][current[port].packet.cls]--;
    end
    beat[port]++;
    if (last) begin
      in_packet[port] = 0;
      if (current[port] != null) begin
        used_high[port][current[port].packet.cls] -= current[port].packet.declared_len - beat[port];
        flow_packets[src][port][cls]++;
        if (current[port].packet == cut_packet[port]) begin
          cut_done[port] = 1;
          flow_bytes[src][port][cls] += beat[port] * 64;
        end else begin
          flow_bytes[src][port][cls] += (current[port].packet.stored_cells - 1) * 64 +
              current[port].packet.stored_bytes;
        end
        outstanding--;
        checked++;
        out_packets[port]++;
        current[port] = null;
      end
    end
  endfunction

  function void check_beat(longint cycle, int port, cell_t data, keep_t keep, bit last,
                           logic [TUSER_OUT_W-1:0] user);
    lpps_copy copy;
    lpps_packet packet;
    int n;
    bit final_beat;
    keep_t want_keep;
    cell_t pattern;
    copy = current[port];
    packet = copy.packet;
    n = beat[port];
    final_beat = (n == cells_out(copy) - 1);
    want_keep = (final_beat && packet != cut_packet[port]) ? keep_mask(packet.stored_bytes) : '1;

    if (n >= cells_out(copy)) begin
      error($sformatf(
            "out %0d cycle %0d: beat %0d of %s is past its %0d stored cells",
            port,
            cycle,
            n,
            copy.describe(),
            packet.stored_cells
            ));
      return;
    end
    if (last != final_beat)
      error($sformatf(
            "out %0d cycle %0d: tlast %0d on beat %0d of %s (%0d stored cells)",
            port,
            cycle,
            last,
            n,
            copy.describe(),
            packet.stored_cells
            ));
    if (keep !== want_keep)
      error($sformatf(
            "out %0d cycle %0d: tkeep %h on beat %0d of %s, expected %h",
            port,
            cycle,
            keep,
            n,
            copy.describe(),
            want_keep
            ));
    pattern = cell_pattern(packet.id, n);
    if (packet.corrupt.exists(n)) pattern ^= packet.corrupt[n];
    if (((data ^ pattern) & keep_bits(want_keep)) != 0)
      error($sformatf(
            "out %0d cycle %0d: data of beat %0d of %s differ (seen id %0d beat %0d)",
            port,
            cycle,
            n,
            copy.describe(),
            data[31:0],
            data[63:32]
            ));
    if (user[`LPPS_TUO_ERR] != (final_beat && (packet.errored || packet.ecc_errored ||
                                               packet == cut_packet[port])) ||
        (user >> (TUO_ERR_BIT + 1)) != 0)
      error($sformatf(
            "out %0d cycle %0d: tuser %h on beat %0d of %s (errored %0d)",
            port,
            cycle,
            user,
            n,
            copy.describe(),
            packet.errored
            ));

    if (stats.in_window(packet.t_arrival)) stats.delivered[packet.src][port][packet.cls]++;
    if (stats.in_window(cycle)) stats.out_cells[port][packet.cls]++;
  endfunction

  function void clear();
    foreach (expected[i, j, c]) begin
      expected[i][j][c].delete();
      flow_packets[i][j][c] = 0;
      flow_bytes[i][j][c]   = 0;
    end
    foreach (current[j]) begin
      current[j] = null;
      held[j] = 0;
      in_packet[j] = 0;
      last_beat_cycle[j] = -1;
      claims_peak[j] = 0;
      out_packets[j] = 0;
      stop_from[j] = -1;
      stop_starts[j] = 0;
      cut_packet[j] = null;
      cut_done[j] = 0;
      begun[j].delete();
    end
    foreach (used_low[j, c]) begin
      used_low[j][c]  = 0;
      used_high[j][c] = 0;
      used_peak[j][c] = 0;
      cap_armed[j][c] = 1;
    end
    foreach (cap[c]) begin
      min_low[c] = LMAX;
      cap[c] = EBUF_CELLS - 3 * LMAX;
    end
    outstanding = 0;
  endfunction
endclass
