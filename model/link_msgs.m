-- Die-to-die link of one plane: two input lanes and their reverse lanes

const
  -- Frame numbers modulo 4 with a 2-frame replay buffer, the smallest
  -- numbering that still tells a duplicate from a frame ahead
  SEQ_MOD: 4;
  SEQ_HALF: 2;
  DEPTH: 2;
  -- One cell per crosspoint, and one-bit take and send counts
  XP_CELLS: 1;
  COUNT_MOD: 2;
  REPLAY_LIMIT: 1;
  -- Cells that input 0 and input 1 send after every reset of the port die
  CELLS0: 1;
  CELLS1: 1;
  CELLS: 2;
  -- Frames in flight on the lane from input 0 and on each other lane. A
  -- frame may wait on its lane for any time, so the lanes have any latency.
  LANE0_FRAMES: 1;
  LANE_FRAMES: 1;
  -- Corrupted or lost frames and die resets over a whole run, and whether
  -- software may disable, drain and enable the plane
  ERRORS: 1;
  RESETS: 0;
  DRAIN: 0;
  -- Checker-only count of the downs of a die, compared modulo 2. Wrapping
  -- can only make a check fail that should pass, never the other way.
  EPOCH_MOD: 2;
  -- Faults, each a rule of the specification left out (1 = left out)
  SEEN_FAULT: 0;
  NAK_FAULT: 0;
  FLUSH_FAULT: 0;
  EMPTY_FAULT: 0;
  QUIET_FAULT: 0;

type
  die_t: enum { PORT, PLANE };
  lane_t: 0..1;
  -- Lane pair ends: lanes 0 and 1 on the port die, then on the plane die
  end_id_t: 0..3;
  seq_t: 0..SEQ_MOD-1;
  count_t: 0..COUNT_MOD-1;
  epoch_t: 0..EPOCH_MOD-1;
  gen_t: 0..RESETS;
  index_t: 0..CELLS-1;
  lane_state_t: enum { DOWN, SEEN, UP };
  kind_t: enum { IDLE, CELL, INIT, BAD };

  -- gen tells cells of one port die session from the next. stale marks a
  -- cell that was in the plane when the plane die went down.
  cell_t: record
    input: lane_t;
    index: index_t;
    gen: gen_t;
    stale: boolean;
  end;

  -- epoch and echo are checker only: the sender's count of downs, and the
  -- epoch of the latest init the sender had received, when it sent the frame
  frame_t: record
    kind: kind_t;
    seen: boolean;
    epoch: epoch_t;
    echo: epoch_t;
    ack: seq_t;
    nak: boolean;
    empty: boolean;
    take: count_t;
    number: seq_t;
    cell: cell_t;
  end;

  channel_t: record
    count: 0..LANE0_FRAMES;
    frames: array [0..LANE0_FRAMES-1] of frame_t;
  end;

  -- One lane pair end: the receiver's state and the transmitter's ring.
  -- quiet is the time after a down in which every frame is ignored. heard
  -- and up_epoch are checker only: the epoch of the latest init received
  -- and of the frame that took the lane up.
  end_t: record
    state: lane_state_t;
    quiet: boolean;
    heard: epoch_t;
    expected: seq_t;
    nak_state: boolean;
    nak_pending: boolean;
    oldest: seq_t;
    next: seq_t;
    write: seq_t;
    ring: array [0..DEPTH-1] of cell_t;
    replays: 0..REPLAY_LIMIT;
    up_epoch: epoch_t;
  end;

  port_t: record
    enabled: boolean;
    in_use: boolean;
    fatal: boolean;
    sent: array [lane_t] of count_t;
    taken: array [lane_t] of count_t;
    empty: array [lane_t] of boolean;
    created: array [lane_t] of 0..CELLS;
    delivered: array [lane_t] of 0..CELLS;
    gen: gen_t;
    epoch: epoch_t;
  end;

  crosspoint_t: record
    count: 0..XP_CELLS;
    cells: array [0..XP_CELLS-1] of cell_t;
  end;

  plane_t: record
    xp: array [lane_t] of crosspoint_t;
    take: array [lane_t] of count_t;
    hold: boolean;
    epoch: epoch_t;
  end;

var
  ends: array [end_id_t] of end_t;
  port: port_t;
  plane: plane_t;
  -- chan[e] carries the frames sent by end e
  chan: array [end_id_t] of channel_t;
  errors_left: 0..ERRORS;
  resets_left: 0..RESETS;
  -- Checker only: errors on each channel and replays made on a NAK
  errors_seen: array [end_id_t] of 0..ERRORS;
  nak_replays: array [end_id_t] of 0..ERRORS + 1;

-- Helpers

function eid(d: die_t; l: lane_t): end_id_t;
begin
  if d = PORT then return l; end;
  return 2 + l;
end;

function capacity(d: die_t; l: lane_t): 0..LANE0_FRAMES;
begin
  if d = PORT & l = 0 then return LANE0_FRAMES; end;
  return LANE_FRAMES;
end;

function cells(l: lane_t): 0..CELLS;
begin
  if l = 0 then return CELLS0; end;
  return CELLS1;
end;

function far(d: die_t): die_t;
begin
  if d = PORT then return PLANE; end;
  return PORT;
end;

function used(e: end_t): 0..SEQ_MOD-1;
begin
  return (e.write + SEQ_MOD - e.oldest) % SEQ_MOD;
end;

function distance(first: seq_t; second: seq_t): 0..SEQ_MOD-1;
begin
  return (second + SEQ_MOD - first) % SEQ_MOD;
end;

procedure clear_end(var e: end_t);
begin
  e.state := DOWN;
  e.quiet := QUIET_FAULT = 0;
  e.expected := 0;
  e.nak_state := false;
  e.nak_pending := false;
  e.oldest := 0;
  e.next := 0;
  e.write := 0;
  undefine e.ring;
  e.replays := 0;
  undefine e.up_epoch;
end;

procedure pop(d: die_t; l: lane_t);
begin
  alias c: chan[eid(d, l)] do
    for k := 0 to LANE0_FRAMES-1 do
      if k + 1 < c.count then
        c.frames[k] := c.frames[k + 1];
      end;
    end;
    c.count := c.count - 1;
    undefine c.frames[c.count];
  end;
end;

procedure remove(d: die_t; l: lane_t; k: 0..LANE0_FRAMES-1);
begin
  alias c: chan[eid(d, l)] do
    for m := 0 to LANE0_FRAMES-1 do
      if m >= k & m + 1 < c.count then
        c.frames[m] := c.frames[m + 1];
      end;
    end;
    c.count := c.count - 1;
    undefine c.frames[c.count];
  end;
end;

function all_up(d: die_t): boolean;
begin
  return forall l: lane_t do ends[eid(d, l)].state = UP endforall;
end;

-- Every lane pair of the plane on die d has heard the far die since the
-- plane last went down there
function plane_seen(d: die_t): boolean;
begin
  return forall l: lane_t do ends[eid(d, l)].state != DOWN endforall;
end;

function effective_enable(): boolean;
begin
  return port.enabled & all_up(PORT);
end;

function plane_empty(): boolean;
begin
  return forall l: lane_t do
    plane.xp[l].count = 0 & used(ends[eid(PLANE, l)]) = 0
  endforall;
end;

function port_empty_bits(): boolean;
begin
  if EMPTY_FAULT = 1 then
    -- One bit for the plane, the latest from either lane
    return port.empty[0];
  end;
  return port.empty[0] & port.empty[1];
end;

function drained(): boolean;
begin
  return !port.enabled &
         (forall l: lane_t do
            used(ends[eid(PORT, l)]) = 0 & ends[eid(PORT, l)].state = UP
          endforall) &
         port_empty_bits();
end;

-- A plane die end that sees nothing and sends inits while the die flushes
function held(d: die_t): boolean;
begin
  return d = PLANE & plane.hold;
end;

-- The port die uses the plane from a rise of its effective enable until it
-- reads drained
procedure port_update();
begin
  if effective_enable() then
    port.in_use := true;
  end;
end;

function die_epoch(d: die_t): epoch_t;
begin
  if d = PORT then return port.epoch; end;
  return plane.epoch;
end;

-- Every lane pair of the plane goes down on one die
procedure go_down(d: die_t);
begin
  for l: lane_t do
    clear_end(ends[eid(d, l)]);
  end;
  if d = PORT then
    if port.in_use then
      port.fatal := true;
    end;
    for l: lane_t do
      port.sent[l] := 0;
      port.taken[l] := 0;
      port.empty[l] := false;
    end;
    port.epoch := (port.epoch + 1) % EPOCH_MOD;
  else
    for l: lane_t do
      for k := 0 to XP_CELLS-1 do
        if k < plane.xp[l].count then
          plane.xp[l].cells[k].stale := true;
        end;
      end;
    end;
    if FLUSH_FAULT = 0 then
      plane.hold := true;
    end;
    plane.epoch := (plane.epoch + 1) % EPOCH_MOD;
  end;
end;

procedure reset_port();
begin
  for l: lane_t do
    clear_end(ends[eid(PORT, l)]);
    undefine ends[eid(PORT, l)].heard;
    port.sent[l] := 0;
    port.taken[l] := 0;
    port.empty[l] := false;
    port.created[l] := 0;
    port.delivered[l] := 0;
  end;
  port.enabled := true;
  port.in_use := false;
  port.fatal := false;
  port.gen := port.gen + 1;
  port.epoch := (port.epoch + 1) % EPOCH_MOD;
end;

procedure reset_plane();
begin
  for l: lane_t do
    clear_end(ends[eid(PLANE, l)]);
    undefine ends[eid(PLANE, l)].heard;
    plane.xp[l].count := 0;
    undefine plane.xp[l].cells;
    plane.take[l] := 0;
  end;
  plane.hold := false;
  plane.epoch := (plane.epoch + 1) % EPOCH_MOD;
end;

-- Replay from the oldest frame or from a NAK's number, or go down at the limit
procedure replay(d: die_t; l: lane_t; start: seq_t);
begin
  if ends[eid(d, l)].replays = REPLAY_LIMIT then
    go_down(d);
  else
    ends[eid(d, l)].replays := ends[eid(d, l)].replays + 1;
    ends[eid(d, l)].next := start;
  end;
end;

-- Acknowledgement and NAK of a good frame, at the transmitter beside the
-- receiver that took it
procedure take_ack(d: die_t; l: lane_t; ack: seq_t; nak: boolean);
begin
  alias e: ends[eid(d, l)] do
    assert distance(e.oldest, ack) <= used(e) "acknowledgement outside the window";
    if ack != e.oldest then
      for k := 0 to SEQ_MOD-1 do
        if distance(e.oldest, k) < distance(e.oldest, ack) then
          undefine e.ring[k % DEPTH];
        end;
      end;
      if distance(e.oldest, ack) > distance(e.oldest, e.next) then
        e.next := ack;
      end;
      e.oldest := ack;
      e.replays := 0;
    end;
    if nak & e.next != e.oldest then
      if nak_replays[eid(d, l)] <= ERRORS then
        nak_replays[eid(d, l)] := nak_replays[eid(d, l)] + 1;
      end;
      replay(d, l, ack);
    end;
  end;
end;

-- Live fields of a good idle or cell frame
procedure take_live(d: die_t; l: lane_t; f: frame_t);
begin
  take_ack(d, l, f.ack, f.nak);
  if d = PORT & ends[eid(PORT, l)].state = UP then
    port.taken[l] := f.take;
    if EMPTY_FAULT = 1 then
      port.empty[0] := f.empty;
    else
      port.empty[l] := f.empty;
    end;
  end;
end;

-- A cell accepted by a receiver
procedure accept(d: die_t; l: lane_t; c: cell_t);
begin
  if d = PLANE then
    alias x: plane.xp[l] do
      assert x.count < XP_CELLS "crosspoint holds more than XP_CELLS";
      x.cells[x.count] := c;
      x.cells[x.count].stale := false;
      x.count := x.count + 1;
    end;
  else
    assert l = 0 "cell on a lane that carries none";
    assert c.gen = port.gen "cell of an earlier session reached a new one";
    assert c.index = port.delivered[c.input]
      "cell lost, duplicated or out of order";
    port.delivered[c.input] := port.delivered[c.input] + 1;
  end;
end;

procedure enter_nak(d: die_t; l: lane_t);
begin
  if !ends[eid(d, l)].nak_state then
    ends[eid(d, l)].nak_state := true;
    ends[eid(d, l)].nak_pending := true;
  end;
end;

-- Receiver of an up lane pair
procedure receive_up(d: die_t; l: lane_t; f: frame_t);
var
  behind: 0..SEQ_MOD-1;
begin
  if f.kind = BAD then
    enter_nak(d, l);
  elsif f.kind = INIT then
    if !f.seen | SEEN_FAULT = 1 then
      assert f.epoch != ends[eid(d, l)].up_epoch
        "an up lane went down on an init sent before the far end went down";
      go_down(d);
    end;
  else
    take_live(d, l, f);
    -- The acknowledgement can take the lane down at the replay limit
    if ends[eid(d, l)].state = UP & f.kind = CELL then
      behind := distance(f.number, ends[eid(d, l)].expected);
      if behind = 0 then
        ends[eid(d, l)].expected := (ends[eid(d, l)].expected + 1) % SEQ_MOD;
        ends[eid(d, l)].nak_state := false;
        accept(d, l, f.cell);
      elsif behind > SEQ_HALF then
        enter_nak(d, l);
      end;
    end;
  end;
end;

startstate "both dies leave reset together"
begin
  for l: lane_t do
    for d: die_t do
      clear_end(ends[eid(d, l)]);
      undefine ends[eid(d, l)].heard;
      chan[eid(d, l)].count := 0;
      undefine chan[eid(d, l)].frames;
      errors_seen[eid(d, l)] := 0;
      nak_replays[eid(d, l)] := 0;
    end;
    port.sent[l] := 0;
    port.taken[l] := 0;
    port.empty[l] := false;
    port.created[l] := 0;
    port.delivered[l] := 0;
    plane.xp[l].count := 0;
    undefine plane.xp[l].cells;
    plane.take[l] := 0;
  end;
  port.enabled := true;
  port.in_use := false;
  port.fatal := false;
  port.gen := 0;
  port.epoch := 0;
  plane.hold := false;
  plane.epoch := 0;
  errors_left := ERRORS;
  resets_left := RESETS;
end;

-- Port die inputs

ruleset l: lane_t do
  rule "input sends a cell into its lane"
    !port.fatal &
    effective_enable() &
    port.created[l] < cells(l) &
    used(ends[eid(PORT, l)]) < DEPTH &
    distance(port.taken[l], port.sent[l]) < XP_CELLS
  ==>
  begin
    alias e: ends[eid(PORT, l)] do
      e.ring[e.write % DEPTH].input := l;
      e.ring[e.write % DEPTH].index := port.created[l];
      e.ring[e.write % DEPTH].gen := port.gen;
      e.ring[e.write % DEPTH].stale := false;
      e.write := (e.write + 1) % SEQ_MOD;
    end;
    port.created[l] := port.created[l] + 1;
    port.sent[l] := (port.sent[l] + 1) % COUNT_MOD;
  end;
end;

-- Output scheduler of output 0 on the plane die

ruleset l: lane_t do
  rule "output scheduler moves a cell into the lane of output 0"
    !port.fatal &
    !plane.hold &
    plane.xp[l].count > 0 &
    ends[eid(PLANE, 0)].state = UP &
    used(ends[eid(PLANE, 0)]) < DEPTH
  ==>
  begin
    alias e: ends[eid(PLANE, 0)] do
      e.ring[e.write % DEPTH] := plane.xp[l].cells[0];
      e.write := (e.write + 1) % SEQ_MOD;
    end;
    alias x: plane.xp[l] do
      for k := 0 to XP_CELLS-1 do
        if k + 1 < x.count then
          x.cells[k] := x.cells[k + 1];
        end;
      end;
      x.count := x.count - 1;
      undefine x.cells[x.count];
    end;
    plane.take[l] := (plane.take[l] + 1) % COUNT_MOD;
  end;
end;

rule "plane die finishes its flush"
  plane.hold
==>
begin
  for l: lane_t do
    plane.xp[l].count := 0;
    undefine plane.xp[l].cells;
    plane.take[l] := 0;
  end;
  plane.hold := false;
end;

-- Transmitters: one frame whenever the lane has room for it

ruleset d: die_t; l: lane_t do
  -- Only a cell frame is sent behind another frame. An idle frame or an
  -- init behind a frame would only repeat or refresh its live fields.
  rule "transmitter sends a frame"
    !port.fatal &
    chan[eid(d, l)].count < capacity(d, l) &
    (chan[eid(d, l)].count = 0 |
     (ends[eid(d, l)].state = UP & !held(d) &
      ends[eid(d, l)].next != ends[eid(d, l)].write))
  ==>
  var
    f: frame_t;
  begin
    undefine f;
    f.epoch := die_epoch(d);
    if !isundefined(ends[eid(d, l)].heard) then
      f.echo := ends[eid(d, l)].heard;
    end;
    alias e: ends[eid(d, l)] do
      if held(d) | e.state != UP then
        f.kind := INIT;
        f.seen := e.state = SEEN & plane_seen(d) & !held(d);
      else
        if e.next != e.write then
          f.kind := CELL;
          f.number := e.next;
          f.cell := e.ring[e.next % DEPTH];
          e.next := (e.next + 1) % SEQ_MOD;
        else
          f.kind := IDLE;
        end;
        f.ack := e.expected;
        if NAK_FAULT = 1 then
          f.nak := e.nak_state;
        else
          f.nak := e.nak_pending;
        end;
        e.nak_pending := false;
        if d = PLANE then
          f.take := plane.take[l];
          f.empty := plane_empty();
        end;
      end;
    end;
    chan[eid(d, l)].frames[chan[eid(d, l)].count] := f;
    chan[eid(d, l)].count := chan[eid(d, l)].count + 1;
  end;
end;

-- Receivers

ruleset d: die_t; l: lane_t do
  rule "receiver takes a frame"
    !port.fatal &
    chan[eid(far(d), l)].count > 0
  ==>
  var
    f: frame_t;
  begin
    f := chan[eid(far(d), l)].frames[0];
    pop(far(d), l);
    if f.kind = INIT then
      ends[eid(d, l)].heard := f.epoch;
    end;
    if held(d) | ends[eid(d, l)].quiet then
      -- ignored while the plane is flushed and in the quiet time
    elsif ends[eid(d, l)].state = UP then
      receive_up(d, l, f);
    elsif f.kind = INIT then
      if ends[eid(d, l)].state = DOWN then
        ends[eid(d, l)].state := SEEN;
      elsif (f.seen | SEEN_FAULT = 1) & plane_seen(d) then
        ends[eid(d, l)].state := UP;
        ends[eid(d, l)].up_epoch := f.epoch;
      end;
    elsif ends[eid(d, l)].state = SEEN & f.kind != BAD & plane_seen(d) then
      ends[eid(d, l)].state := UP;
      ends[eid(d, l)].up_epoch := f.epoch;
      receive_up(d, l, f);
    end;
    if d = PORT then port_update(); end;
  end;
end;

-- The quiet time is longer than the round trip, so it ends only after the
-- far end has received an init of this down and every frame still on its
-- way was sent after that.
function quiet_may_end(d: die_t; l: lane_t): boolean;
begin
  if isundefined(ends[eid(far(d), l)].heard) then return false; end;
  if ends[eid(far(d), l)].heard != die_epoch(d) then return false; end;
  for k := 0 to LANE0_FRAMES-1 do
    if k < chan[eid(far(d), l)].count then
      if chan[eid(far(d), l)].frames[k].kind = BAD then
        -- a corrupted frame shows no tag, and is ignored either way
      elsif isundefined(chan[eid(far(d), l)].frames[k].echo) then
        return false;
      elsif chan[eid(far(d), l)].frames[k].echo != die_epoch(d) then
        return false;
      end;
    end;
  end;
  return true;
end;

ruleset d: die_t; l: lane_t do
  rule "quiet time ends"
    !port.fatal &
    ends[eid(d, l)].quiet &
    quiet_may_end(d, l)
  ==>
  begin
    ends[eid(d, l)].quiet := false;
  end;
end;

-- The replay timer is longer than the acknowledgement loop, so it fires
-- only when the far end is up and no frame, acknowledgement or NAK that
-- would move this transmitter is on its way or waiting to be sent.
function timer_may_fire(d: die_t; l: lane_t): boolean;
begin
  alias e: ends[eid(d, l)]; other: ends[eid(far(d), l)] do
    if e.state != UP | e.next = e.oldest | other.state != UP | held(far(d)) then
      return false;
    end;
    if other.expected != e.oldest | other.nak_pending then
      return false;
    end;
    for k := 0 to LANE0_FRAMES-1 do
      if k < chan[eid(d, l)].count then
        if chan[eid(d, l)].frames[k].kind = CELL &
           chan[eid(d, l)].frames[k].number = e.oldest then
          return false;
        end;
      end;
      if k < chan[eid(far(d), l)].count then
        alias f: chan[eid(far(d), l)].frames[k] do
          if f.kind = INIT & !f.seen then
            return false;
          end;
          if (f.kind = CELL | f.kind = IDLE) & (f.ack != e.oldest | f.nak) then
            return false;
          end;
        end;
      end;
    end;
  end;
  return true;
end;

ruleset d: die_t; l: lane_t do
  rule "replay timer fires"
    !port.fatal &
    timer_may_fire(d, l)
  ==>
  begin
    replay(d, l, ends[eid(d, l)].oldest);
  end;
end;

-- Faults of the channel

ruleset d: die_t; l: lane_t; k: 0..LANE0_FRAMES-1 do
  rule "a frame is corrupted"
    !port.fatal &
    errors_left > 0 &
    k < chan[eid(d, l)].count &
    chan[eid(d, l)].frames[k].kind != BAD
  ==>
  begin
    errors_left := errors_left - 1;
    errors_seen[eid(d, l)] := errors_seen[eid(d, l)] + 1;
    undefine chan[eid(d, l)].frames[k];
    chan[eid(d, l)].frames[k].kind := BAD;
  end;

  rule "a frame is lost"
    !port.fatal &
    errors_left > 0 &
    k < chan[eid(d, l)].count
  ==>
  begin
    errors_left := errors_left - 1;
    errors_seen[eid(d, l)] := errors_seen[eid(d, l)] + 1;
    remove(d, l, k);
  end;
end;

-- Software and resets

rule "software disables the plane"
  DRAIN = 1 & !port.fatal & port.enabled
==>
begin
  port.enabled := false;
end;

rule "software enables the plane"
  !port.fatal & !port.enabled
==>
begin
  port.enabled := true;
  port_update();
end;

rule "port die reads the plane drained"
  !port.fatal & port.in_use & drained()
==>
begin
  port.in_use := false;
end;

rule "port die is reset"
  resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  reset_port();
end;

rule "plane die is reset alone"
  !port.fatal & resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  reset_plane();
end;

rule "both dies are reset at once"
  resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  reset_port();
  reset_plane();
end;

-- Properties

invariant "drained only when every cell is through the plane"
  drained() ->
    forall l: lane_t do port.delivered[l] = port.created[l] endforall;

invariant "no lane up while the plane holds a cell of an earlier session"
  (exists l: lane_t do ends[eid(PLANE, l)].state = UP endexists) ->
    forall l: lane_t do
      forall k: 0..XP_CELLS-1 do
        k < plane.xp[l].count -> !plane.xp[l].cells[k].stale
      endforall
    endforall;

invariant "one replay per error episode"
  forall d: die_t do forall l: lane_t do
    nak_replays[eid(d, l)] <= errors_seen[eid(d, l)]
  endforall endforall;

-- From every state the lanes can come up and deliver every cell, unless
-- the port die has raised fatal status and no reset is left
liveness "lanes come up and every cell is delivered"
  (port.fatal & resets_left = 0) |
  (all_up(PORT) & all_up(PLANE) & port.enabled &
   forall l: lane_t do port.delivered[l] = cells(l) endforall);
