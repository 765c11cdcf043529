// Reference model of admission, plane dispatch and sequence numbers

typedef struct {
  longint from;
  int mask;
  int epoch[NUM_PLANES];
} plane_era_t;

// Settings as the logic sees them, with their own timing
class lpps_config;
  bit lossless[NUM_CLASSES];
  int alpha_code[NUM_CLASSES];
  int headroom[NUM_CLASSES];
  int group_map[NUM_GROUPS];
  plane_era_t plane_era[$];

  function new();
    plane_era_t era;
    foreach (lossless[c]) begin
      lossless[c]   = 0;
      alpha_code[c] = 4;
      headroom[c]   = 2 * LMAX;
    end
    foreach (group_map[g]) group_map[g] = 0;
    era.from = 0;
    era.mask = PLANES_ALL;
    foreach (era.epoch[p]) era.epoch[p] = 0;
    plane_era.push_back(era);
  endfunction

  function int reserve();
    int total;
    bit any;
    total = LMAX;
    any   = 0;
    foreach (lossless[c]) begin
      if (lossless[c]) begin
        any = 1;
        total += headroom[c];
      end
    end
    return any ? total : 0;
  endfunction

  function int lossy_free(int free_cells);
    int value;
    value = free_cells - reserve();
    return (value > 0) ? value : 0;
  endfunction

  function int scale(int value, int c);
    if (alpha_code[c] >= 4) return value << (alpha_code[c] - 4);
    return value >> (4 - alpha_code[c]);
  endfunction

  // Enables seen by a copy dispatched in cycle t; writes complete in t - 2 or earlier.
  function void set_planes(longint from, int mask);
    plane_era_t era;
    era = plane_era[$];
    if (era.mask == mask) return;
    for (int p = 0; p < NUM_PLANES; p++) if (mask[p] && !era.mask[p]) era.epoch[p]++;
    era.mask = mask;
    era.from = from;
    plane_era.push_back(era);
  endfunction

  function plane_era_t planes_at(longint cycle);
    for (int k = plane_era.size() - 1; k > 0; k--)
    if (plane_era[k].from <= cycle) return plane_era[k];
    return plane_era[0];
  endfunction
endclass

// One (input, output, class) flow: the dispatcher's plane offsets and sequence number
class lpps_flow;
  int offset[NUM_PLANES];
  int epoch_seen[NUM_PLANES];
  longint sent[NUM_PLANES];
  int next_seq;
  lpps_copy waiting[$];
  lpps_copy on_plane[int];
  int dispatches;

  // Offset corners seen by this flow
  int updates_to_lmax;
  int lmax_copies_to_zero;

  function new();
    foreach (offset[p]) begin
      offset[p] = 0;
      epoch_seen[p] = 0;
      sent[p] = 0;
    end
  endfunction

  function int choose(int len, plane_era_t era);
    int best, top, old;
    longint level;
    bit known;

    // Planes enabled again join at the largest offset of the others, and their cell count is
    // rebased so that the identity holds for them too
    top   = 0;
    level = 0;
    known = 0;
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (era.mask[p] && epoch_seen[p] == era.epoch[p]) begin
        if (!known || offset[p] > top) top = offset[p];
        level = sent[p] + offset[p];
        known = 1;
      end
    end
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (era.mask[p] && epoch_seen[p] != era.epoch[p]) begin
        offset[p] = top;
        sent[p] = level - top;
        epoch_seen[p] = era.epoch[p];
      end
    end

    best = -1;
    for (int p = 0; p < NUM_PLANES; p++)
    if (era.mask[p] && (best < 0 || offset[p] > offset[best])) best = p;
    if (best < 0) return -1;

    old = offset[best];
    if (old >= len) begin
      offset[best] = old - len;
    end else begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (era.mask[p] && p != best) begin
          offset[p] += len - old;
          if (offset[p] == LMAX) updates_to_lmax++;
        end
      end
      offset[best] = 0;
    end
    sent[best] += len;
    dispatches++;
    if (len == LMAX && old == LMAX) lmax_copies_to_zero++;
    return best;
  endfunction

  // The dispatcher invariants over the enabled planes: every offset in [0, LMAX], and cells
  // sent plus offset the same on each. The smallest offset need not be 0 once the plane that
  // held the zero is disabled.
  function string invariant_fault(plane_era_t era);
    longint level;
    bit known;
    known = 0;
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (!era.mask[p] || epoch_seen[p] != era.epoch[p]) continue;
      if (offset[p] < 0 || offset[p] > LMAX)
        return $sformatf("plane %0d offset %0d outside [0, %0d]", p, offset[p], LMAX);
      if (known && sent[p] + offset[p] != level)
        return $sformatf(
            "plane %0d sent %0d plus offset %0d is not %0d", p, sent[p], offset[p], level
        );
      level = sent[p] + offset[p];
      known = 1;
    end
    return "";
  endfunction
endclass

class lpps_input_model;
  int port;
  lpps_config settings;

  int free_cells;
  int occupancy[NUM_PORTS][NUM_CLASSES];
  lpps_flow flow[NUM_PORTS][NUM_CLASSES];
  bit pause_state[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] pause_expected;
  logic [NUM_CLASSES-1:0] pause_pipe[$];
  bit dirty;

  lpps_packet rx;
  int rx_beats;
  bit rx_discard;
  bit rx_waiting;
  bit rx_lossless;
  bit rx_ended;
  keep_t rx_last_keep;
  longint t_waiting;
  bit released;

  longint drops[NUM_CLASSES];
  longint malformed;
  longint length_errors;
  longint admitted;

  // Hooks filled by the environment
  lpps_copy new_copies[$];
  int voq_delta;
  string errors[$];

  function new(int port, lpps_config settings);
    this.port = port;
    this.settings = settings;
    free_cells = IBUF_CELLS;
    foreach (occupancy[j, c]) begin
      occupancy[j][c] = 0;
      flow[j][c] = new();
    end
    foreach (pause_state[c]) pause_state[c] = 0;
    pause_expected = '0;
    dirty = 1;
  endfunction

  function void error(string text);
    errors.push_back($sformatf("input %0d: %s", port, text));
  endfunction

  function int destinations(lpps_packet packet);
    if (packet.mcast) return settings.group_map[packet.group] & PORT_MASK;
    return 1 << packet.dest;
  endfunction

  function bit is_malformed(lpps_packet packet);
    if (packet.declared_len == 0 || packet.declared_len > LMAX) return 1;
    if (packet.mcast) return !HAS_MCAST || settings.group_map[packet.group][NUM_PORTS-1:0] == 0;
    return packet.dest >= NUM_PORTS;
  endfunction

  // Admission rule; returns 1 when decided (admitted or dropped)
  function bit decide(longint cycle);
    int len, cls, mask, room;
    bit fits;
    len  = rx.declared_len;
    cls  = rx.cls;
    mask = destinations(rx);
    if (rx_lossless) begin
      if (len > free_cells) return 0;
      admit(cycle);
      return 1;
    end
    room = settings.lossy_free(free_cells);
    fits = (len <= room);
    for (int j = 0; j < NUM_PORTS; j++)
    if (mask[j] && occupancy[j][cls] + len > settings.scale(room, cls)) fits = 0;
    if (fits) begin
      admit(cycle);
    end else begin
      rx.dropped = 1;
      rx_discard = 1;
      drops[cls]++;
    end
    return 1;
  endfunction

  function void admit(longint cycle);
    int mask;
    mask = destinations(rx);
    rx.admitted = 1;
    admitted++;
    free_cells -= rx.declared_len;
    rx.cells_left = new[rx.declared_len];
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (mask[j]) begin
        lpps_copy copy;
        occupancy[j][rx.cls] += rx.declared_len;
        voq_delta += rx.declared_len;
        copy = new(rx, j, flow[j][rx.cls].next_seq);
        flow[j][rx.cls].next_seq = (flow[j][rx.cls].next_seq + 1) % SEQ_MOD;
        flow[j][rx.cls].waiting.push_back(copy);
        new_copies.push_back(copy);
        rx.copies++;
      end
    end
    foreach (rx.cells_left[k]) rx.cells_left[k] = rx.copies;
    dirty = 1;
  endfunction

  // Length of a stored packet is known; give back unused cells of a short one
  function void settle(longint cycle);
    int len;
    len = rx.declared_len;
    if (rx_beats < len) begin
      int spare, mask;
      spare = len - rx_beats;
      mask = destinations(rx);
      rx.stored_cells = rx_beats;
      rx.stored_bytes = (rx_last_keep == 0) ? 64 : $countones(rx_last_keep);
      rx.errored = 1;
      length_errors++;
      free_cells += spare;
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (mask[j]) begin
          occupancy[j][rx.cls] -= spare;
          voq_delta -= spare;
        end
      end
      dirty = 1;
    end else if (rx_ended && rx_beats == len) begin
      rx.stored_cells = len;
      rx.stored_bytes = (rx_last_keep == 0) ? 64 : $countones(rx_last_keep);
    end else begin
      rx.stored_cells = len;
      rx.stored_bytes = 64;
      rx.errored = 1;
      length_errors++;
    end
  endfunction

  function void ingress_beat(longint cycle, lpps_packet packet, int beat, bit last, keep_t keep);
    if (beat == 0) begin
      if (rx != null)
        error($sformatf("%s started before %s ended", packet.describe(), rx.describe()));
      rx = packet;
      rx_beats = 0;
      rx_discard = 0;
      rx_waiting = 0;
      rx_ended = 0;
      rx_lossless = settings.lossless[packet.cls];
      packet.t_first = cycle;
      if (is_malformed(packet)) begin
        packet.malformed = 1;
        rx_discard = 1;
        malformed++;
      end else if (!decide(cycle)) begin
        rx_waiting = 1;
        t_waiting  = cycle;
      end
    end else if (rx != packet) begin
      error($sformatf("beat %0d of %s accepted out of packet", beat, packet.describe()));
      return;
    end else if (rx_waiting) begin
      error($sformatf(
            "beat %0d of %s accepted while it waits for buffer space", beat, packet.describe()));
    end

    rx_beats++;
    if (last) rx_ended = 1;
    if (!rx_discard && rx_beats <= rx.declared_len) begin
      rx.t_last_stored = cycle;
      rx_last_keep = keep;
    end
    if (!rx_discard && !rx_waiting && (last || rx_beats == rx.declared_len) && rx.stored_cells == 0)
      settle(cycle);
    if (last && !rx_waiting) rx = null;
  endfunction

  function void retry_waiting(longint cycle);
    if (rx == null || !rx_waiting || cycle <= t_waiting) return;
    if (decide(cycle)) begin
      released   = 1;
      rx_waiting = 0;
      if (rx_ended || rx_beats == rx.declared_len) settle(cycle);
      if (rx_ended) rx = null;
    end
  endfunction

  function void dispatched(longint cycle, int dest, int cls, int seq, int plane);
    lpps_flow f;
    lpps_copy copy;
    plane_era_t era;
    int predicted;
    string fault;
    f = flow[dest][cls];
    if (f.waiting.size() == 0) begin
      error($sformatf(
            "dispatch in cycle %0d of out %0d class %0d seq %0d, no copy is waiting",
            cycle,
            dest,
            cls,
            seq
            ));
      return;
    end
    copy = f.waiting.pop_front();
    if (copy.seq != seq)
      error($sformatf(
            "dispatch in cycle %0d carries seq %0d, expected %s", cycle, seq, copy.describe()));
    if (copy.packet.stored_cells == 0 || copy.packet.t_last_stored >= cycle)
      error($sformatf(
            "%s dispatched in cycle %0d before its last cell was stored", copy.describe(), cycle));
    era = settings.planes_at(cycle);
    predicted = f.choose(copy.packet.stored_cells, era);
    if (predicted != plane)
      error($sformatf(
            "%s dispatched in cycle %0d to plane %0d, expected plane %0d (enables %h)",
            copy.describe(),
            cycle,
            plane,
            predicted,
            era.mask
            ));
    fault = f.invariant_fault(era);
    if (fault != "") error($sformatf("model of out %0d class %0d: %s", dest, cls, fault));
    copy.plane = plane;
    copy.t_dispatch = cycle;
    f.on_plane[seq] = copy;
  endfunction

  // Beat 0 of a cell on a plane input; returns the copy when it is its first cell
  function lpps_copy departed(longint cycle, int plane, logic [HDR_W-1:0] hdr);
    int dest, cls, seq, position;
    lpps_flow   f;
    lpps_copy   copy;
    lpps_packet packet;
    dest = hdr[`LPPS_HDR_DEST];
    cls  = hdr[`LPPS_HDR_CLASS];
    seq  = hdr[`LPPS_HDR_SEQ];
    if (hdr[`LPPS_HDR_SRC] != port)
      error($sformatf(
            "cell on plane %0d in cycle %0d names src %0d", plane, cycle, hdr[`LPPS_HDR_SRC]));
    if (dest >= NUM_PORTS) begin
      error($sformatf("cell on plane %0d in cycle %0d names out %0d", plane, cycle, dest));
      return null;
    end
    f = flow[dest][cls];
    if (!f.on_plane.exists(seq)) begin
      error($sformatf(
            "cell on plane %0d in cycle %0d for out %0d class %0d seq %0d matches no dispatched copy",
            plane,
            cycle,
            dest,
            cls,
            seq
            ));
      return null;
    end
    copy = f.on_plane[seq];
    packet = copy.packet;
    position = copy.cells_sent++;
    if (plane != copy.plane)
      error($sformatf(
            "cell %0d of %s on plane %0d in cycle %0d, dispatched to plane %0d",
            position,
            copy.describe(),
            plane,
            cycle,
            copy.plane
            ));
    if (hdr[`LPPS_HDR_FIRST] != (position == 0) || hdr[`LPPS_HDR_LAST] != (position == packet.stored_cells - 1) ||
        hdr[`LPPS_HDR_LEN] != packet.stored_cells)
      error($sformatf(
            "cell %0d of %s on plane %0d: header first %0d last %0d len %0d, stored %0d cells",
            position,
            copy.describe(),
            plane,
            hdr[`LPPS_HDR_FIRST],
            hdr[`LPPS_HDR_LAST],
            hdr[`LPPS_HDR_LEN],
            packet.stored_cells
            ));
    // An uncorrectable cell may already be flagged on its way to the egress
    if (position == packet.stored_cells - 1 && (hdr[`LPPS_HDR_BCNT] != packet.stored_bytes - 1 ||
                                            (hdr[`LPPS_HDR_ERR] != packet.errored && !packet.ecc_errored)))
      error($sformatf(
            "last cell of %s on plane %0d: header bcnt %0d err %0d, expected %0d %0d",
            copy.describe(),
            plane,
            hdr[`LPPS_HDR_BCNT],
            hdr[`LPPS_HDR_ERR],
            packet.stored_bytes - 1,
            packet.errored
            ));

    occupancy[dest][cls]--;
    voq_delta--;
    if (occupancy[dest][cls] < 0)
      error($sformatf("more cells left for out %0d class %0d than were admitted", dest, cls));
    if (position < packet.cells_left.size()) begin
      packet.cells_left[position]--;
      if (packet.cells_left[position] == 0) free_cells++;
    end
    if (copy.cells_sent >= packet.stored_cells) f.on_plane.delete(seq);
    dirty = 1;
    return (position == 0) ? copy : null;
  endfunction

  // Called with the counters a first beat of this cycle is decided against; s_pause shows
  // them two cycles later.
  function void update_pause();
    logic [NUM_CLASSES-1:0] value;
    foreach (pause_state[c]) value[c] = pause_state[c];
    if (dirty) begin
      dirty = 0;
      compute_pause();
      foreach (pause_state[c]) value[c] = pause_state[c];
    end
    pause_pipe.push_back(value);
  endfunction

  // Expected s_pause of this cycle
  function void next_pause();
    if (pause_pipe.size() > 1) pause_expected = pause_pipe.pop_front();
  endfunction

  // The pause level leaves 2 x LMAX of the lossy free cells to the lossy classes
  function void compute_pause();
    int room;
    room = settings.lossy_free(free_cells) - 2 * LMAX;
    if (room < 0) room = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int threshold;
      bit above, below;
      if (!settings.lossless[c]) begin
        pause_state[c] = 0;
        continue;
      end
      threshold = settings.scale(room, c) - settings.headroom[c];
      if (threshold < 0) threshold = 0;
      above = 0;
      below = 1;
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (occupancy[j][c] > threshold) above = 1;
        if (occupancy[j][c] > threshold / 2) below = 0;
      end
      if (above) pause_state[c] = 1;
      else if (below) pause_state[c] = 0;
    end
  endfunction
endclass
