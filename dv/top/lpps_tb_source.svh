// Packet-processor source of one ingress port

typedef enum {
  DEST_UNIFORM,
  DEST_UNBALANCED,
  DEST_DIAGONAL,
  DEST_LOGDIAG,
  DEST_FIXED
} dest_model_e;

typedef enum {
  LEN_ONE,
  LEN_BURSTY,
  LEN_MIX,
  LEN_MAX,
  LEN_FIXED
} length_model_e;

function automatic real random_real();
  return $urandom / 4294967296.0;
endfunction

function automatic bit chance(real probability);
  return random_real() < probability;
endfunction

function automatic int pick_weighted(real weight[]);
  real total, point;
  total = 0.0;
  foreach (weight[k]) total += weight[k];
  point = random_real() * total;
  foreach (weight[k]) begin
    if (point < weight[k] && weight[k] > 0.0) return k;
    point -= weight[k];
  end
  for (int k = weight.size() - 1; k >= 0; k--) if (weight[k] > 0.0) return k;
  return 0;
endfunction

class lpps_source;
  int port;

  // Traffic model
  bit generating;
  real load = 0.5;
  real dest_weight[];
  real class_weight[];
  int class_dest[NUM_CLASSES];
  int class_len[NUM_CLASSES];
  length_model_e length_model = LEN_ONE;
  int fixed_len = 1;
  longint next_arrival;
  longint stop_at = -1;

  // Options
  bit obey_pause = 1;
  real gap_prob;
  real mcast_prob;
  int mcast_groups[$];
  real short_prob;
  real long_prob;
  real malformed_prob;
  real noisy_keep_prob;
  real zero_keep_prob;

  lpps_packet queue[NUM_CLASSES][$];
  int queued;
  lpps_packet current;
  int beat;

  // Values driven in the next cycle
  bit valid;
  cell_t data;
  keep_t keep;
  bit last;
  logic [TUSER_IN_W-1:0] user;

  longint offered_cells;
  longint offered_packets;
  lpps_stats stats;

  function new(int port);
    this.port = port;
    dest_weight = new[NUM_PORTS];
    class_weight = new[NUM_CLASSES];
    set_dest_model(DEST_UNIFORM, 0.0, 0);
    foreach (class_weight[c]) begin
      class_weight[c] = (c == 0);
      class_dest[c] = -1;
      class_len[c] = 0;
    end
  endfunction

  // Destination weights of the traffic models
  function void set_dest_model(dest_model_e model, real w, int fixed_dest);
    real sum;
    foreach (dest_weight[j]) begin
      int k;
      k = (j - port + NUM_PORTS) % NUM_PORTS;
      case (model)
        DEST_UNIFORM:    dest_weight[j] = 1.0 / NUM_PORTS;
        DEST_UNBALANCED: dest_weight[j] = (1.0 - w) / NUM_PORTS + ((k == 0) ? w : 0.0);
        DEST_DIAGONAL:   dest_weight[j] = (k == 0) ? 2.0 / 3.0 : (k == 1) ? 1.0 / 3.0 : 0.0;
        DEST_LOGDIAG:    dest_weight[j] = 2.0 ** (-(k + 1));
        default:         dest_weight[j] = (j == fixed_dest);
      endcase
    end
    sum = 0.0;
    foreach (dest_weight[j]) sum += dest_weight[j];
    foreach (dest_weight[j]) dest_weight[j] /= sum;
  endfunction

  function real mean_length();
    real total, weight;
    total  = 0.0;
    weight = 0.0;
    foreach (class_weight[c]) begin
      total += class_weight[c] * ((class_len[c] > 0) ? class_len[c] : model_mean_length());
      weight += class_weight[c];
    end
    return total / weight;
  endfunction

  function real model_mean_length();
    case (length_model)
      LEN_ONE:    return 1.0;
      LEN_BURSTY: return 0.6 * 1 + 0.3 * 10 + 0.1 * 24;
      LEN_MIX:    return 0.5 * 1 + 0.3 * 9.0 + 0.2 * (17 + LMAX) / 2.0;
      LEN_MAX:    return LMAX;
      default:    return fixed_len;
    endcase
  endfunction

  function int draw_length();
    case (length_model)
      LEN_ONE: return 1;
      LEN_BURSTY: begin
        real u;
        u = random_real();
        return (u < 0.6) ? 1 : (u < 0.9) ? 10 : 24;
      end
      LEN_MIX: begin
        real u;
        u = random_real();
        if (u < 0.5) return 1;
        if (u < 0.8) return $urandom_range(16, 2);
        return $urandom_range(LMAX, 17);
      end
      LEN_MAX: return LMAX;
      default: return fixed_len;
    endcase
  endfunction

  // Idle cycles after a packet: geometric, with the mean that holds the load
  function longint draw_gap();
    real mean_off, q, u;
    if (load >= 1.0) return 0;
    mean_off = mean_length() * (1.0 - load) / load;
    q = 1.0 / (1.0 + mean_off);
    u = 1.0 - random_real();
    return longint'($floor($ln(u) / $ln(1.0 - q)));
  endfunction

  function void start(longint cycle);
    generating   = 1;
    next_arrival = cycle + draw_gap();
  endfunction

  function lpps_packet make_packet();
    lpps_packet packet;
    int len, cls, dest;
    cls = pick_weighted(class_weight);
    len = (class_len[cls] > 0) ? class_len[cls] : draw_length();
    dest = (class_dest[cls] >= 0) ? class_dest[cls] : pick_weighted(dest_weight);
    packet = new(port, dest, cls, len);
    if (HAS_MCAST && mcast_groups.size() > 0 && chance(mcast_prob)) begin
      packet.mcast = 1;
      packet.group = mcast_groups[$urandom_range(mcast_groups.size()-1)];
      packet.dest  = $urandom_range((1 << PORT_W) - 1);
    end
    packet.last_bytes = $urandom_range(64, 1);
    if (chance(zero_keep_prob)) packet.last_bytes = 0;
    packet.noisy_keep = chance(noisy_keep_prob);
    if (chance(short_prob) && len > 1) begin
      packet.beats = $urandom_range(len - 1, 1);
    end else if (chance(long_prob)) begin
      packet.beats = len + $urandom_range(3, 1);
    end else if (chance(malformed_prob)) begin
      int kind;
      kind = $urandom_range(2);
      case (kind)
        0: packet.declared_len = 0;
        1: packet.declared_len = $urandom_range(255, LMAX + 1);
        default: begin
          if (NUM_PORTS < (1 << PORT_W) && !packet.mcast)
            packet.dest = $urandom_range((1 << PORT_W) - 1, NUM_PORTS);
          else packet.declared_len = 0;
        end
      endcase
      packet.beats = $urandom_range(LMAX, 1);
    end
    packet.reserved_bits = $urandom_range((1 << (TUSER_IN_W - TUI_RESERVED_LO)) - 1);
    return packet;
  endfunction

  function void push(lpps_packet packet);
    queue[packet.cls].push_back(packet);
    queued++;
    offered_packets++;
    offered_cells += packet.beats;
    if (stats != null && !packet.mcast && stats.in_window(packet.t_arrival))
      stats.offered[port][packet.dest%NUM_PORTS][packet.cls] += packet.beats;
  endfunction

  function void generate_arrivals(longint cycle);
    if (stop_at >= 0 && cycle >= stop_at) generating = 0;
    while (generating && next_arrival <= cycle) begin
      lpps_packet packet;
      packet = make_packet();
      packet.t_arrival = next_arrival;
      push(packet);
      next_arrival += packet.beats + draw_gap();
    end
  endfunction

  // Oldest head among the classes that may start
  function lpps_packet pick_next(logic [NUM_CLASSES-1:0] pause);
    int best;
    best = -1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (queue[c].size() == 0) continue;
      if (obey_pause && pause[c]) continue;
      if (best < 0 || queue[c][0].t_arrival < queue[best][0].t_arrival ||
          (queue[c][0].t_arrival == queue[best][0].t_arrival && queue[c][0].id < queue[best][0].id))
        best = c;
    end
    if (best < 0) return null;
    queued--;
    return queue[best].pop_front();
  endfunction

  function bit idle();
    return queued == 0 && current == null;
  endfunction

  function void abandon();
    if (current != null && beat > 0) current = null;
    valid = 0;
  endfunction

  // A source held in reset still takes note of a beat accepted in the cycle before.
  function void step(longint cycle, bit ready, logic [NUM_CLASSES-1:0] pause, bit in_reset);
    if (valid && ready) begin
      beat++;
      if (beat == current.beats) current = null;
      valid = 0;
    end
    if (in_reset) begin
      abandon();
      return;
    end

    generate_arrivals(cycle + 1);
    if (valid) return;

    if (current == null) begin
      current = pick_next(pause);
      beat = 0;
    end
    if (current == null || chance(gap_prob)) return;

    valid = 1;
    data  = cell_pattern(current.id, beat);
    keep  = current.beat_keep(beat);
    last  = (beat == current.beats - 1);
    user  = (beat == 0) ? current.tuser() : TUSER_IN_W'($urandom);
  endfunction
endclass
