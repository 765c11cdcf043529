-- Link transmitter of one up lane, cycle by cycle, with its far receiver

const
  DEPTH: 4;
  SEQ_MOD: 8;
  SEQ_HALF: 4;
  -- Channel latency. The acknowledgement loop is then 16 + 2 x LATENCY
  -- cycles, and a replay is acknowledged within 4 more.
  LATENCY: 1;
  TIMER: 24;
  REPLAY_LIMIT: 1;
  ERRORS: 2;
  -- Flit 3 of a frame reaches the far receiver this many cycles after it
  -- was read, and a reverse frame's acknowledgement reaches the transmitter
  -- this many cycles after the far receiver gave it.
  FORWARD_DELAY: 2 + LATENCY;
  REVERSE_DELAY: 7 + LATENCY;

type
  seq_t: 0..SEQ_MOD-1;
  phase_t: 0..3;
  entry_t: 0..DEPTH-1;
  kind_t: enum { IDLE, CELL };

  frame_t: record
    kind: kind_t;
    number: seq_t;
    bad: boolean;
    age: 0..REVERSE_DELAY;
  end;

  reverse_t: record
    ack: seq_t;
    nak: boolean;
    lost: boolean;
    age: 0..REVERSE_DELAY;
  end;

var
  phase: phase_t;
  reverse_phase: phase_t;
  -- Transmitter registers
  oldest: seq_t;
  next: seq_t;
  write: seq_t;
  timer: 0..TIMER-1;
  replays: 0..REPLAY_LIMIT;
  room: boolean;
  down: boolean;
  current: frame_t;
  -- Replay buffer contents: the number of the cell each entry holds and
  -- its beats written so far
  tag: array [entry_t] of seq_t;
  beats: array [entry_t] of 0..4;
  -- Scheduler decision on its way, and the entry being written
  decided: 0..3;
  writing: 0..3;
  -- Frames on the lane and reverse frames on their way back
  flight: array [0..1] of frame_t;
  flight_count: 0..2;
  reverse: array [0..1] of reverse_t;
  reverse_count: 0..2;
  -- Far receiver
  expected: seq_t;
  nak_state: boolean;
  nak_pending: boolean;
  -- Checker only: errors left, whether any was made, and what happened in
  -- the last cycle
  errors_left: 0..ERRORS;
  errored: boolean;
  last_start: boolean;
  last_beat0: boolean;
  last_frees: boolean;
  last_moved: boolean;
  last_nak_replay: boolean;
  last_timer_replay: boolean;

function distance(first: seq_t; second: seq_t): 0..SEQ_MOD-1;
begin
  return (second + SEQ_MOD - first) % SEQ_MOD;
end;

-- Flit k of frame n reads entry n; the flit is its own when the entry
-- holds cell n and beat k was written in an earlier cycle.
function flit_own(n: seq_t; k: 0..3): boolean;
begin
  return tag[n % DEPTH] = n & beats[n % DEPTH] > k;
end;

ruleset p: phase_t do
  startstate "lane comes up"
  begin
    phase := 0;
    reverse_phase := p;
    oldest := 0;
    next := 0;
    write := 0;
    timer := TIMER-1;
    replays := 0;
    room := true;
    down := false;
    undefine current;
    -- Entries hold whatever was written before the session: cells of
    -- numbers that this session reaches only after a full lap
    for e: entry_t do
      tag[e] := (e + SEQ_MOD - DEPTH) % SEQ_MOD;
      beats[e] := 4;
    end;
    decided := 0;
    writing := 0;
    undefine flight;
    flight_count := 0;
    undefine reverse;
    reverse_count := 0;
    expected := 0;
    nak_state := false;
    nak_pending := false;
    errors_left := ERRORS;
    errored := false;
    last_start := false;
    last_beat0 := false;
    last_frees := false;
    last_moved := false;
    last_nak_replay := false;
    last_timer_replay := false;
  end;
end;

-- One clock cycle. The environment chooses whether the scheduler decides
-- a cell, whether the frame that finishes is corrupted and whether the
-- reverse frame captured is lost.
ruleset decide: boolean; corrupt: boolean; lose: boolean do
  rule "cycle"
    !down &
    (!decide | (phase = 0 & room & decided = 0)) &
    (!corrupt | (errors_left > 0 & phase = 3)) &
    (!lose | (errors_left > 0 & phase = (reverse_phase + 3) % 4)) &
    (!(corrupt & lose) | errors_left > 1)
  ==>
  var
    far_valid: boolean;
    far_ack: seq_t;
    far_nak: boolean;
    beat0: boolean;
    starting: frame_t;
    new_next: seq_t;
    new_oldest: seq_t;
    frees: boolean;
    replay_due: boolean;
    count: 0..REPLAY_LIMIT;
    old_oldest: seq_t;
    old_next: seq_t;
    old_write: seq_t;
    used: 0..SEQ_MOD-1;
  begin
    last_moved := false;
    last_nak_replay := false;
    last_timer_replay := false;
    old_oldest := oldest;
    old_next := next;
    old_write := write;
    used := distance(oldest, write);

    -- Inputs of this cycle
    far_valid := false;
    undefine far_ack;
    far_nak := false;
    if reverse_count > 0 then
      if reverse[0].age = REVERSE_DELAY then
        if !reverse[0].lost then
          far_valid := true;
          far_ack := reverse[0].ack;
          far_nak := reverse[0].nak;
        end;
      end;
    end;
    beat0 := decided = 3;

    -- Frame start, from the registered pointers
    new_next := next;
    undefine starting;
    if phase = 0 then
      if next != write then
        starting.kind := CELL;
        starting.number := next;
        assert flit_own(next, 0) "a frame reads a flit of another cell";
        new_next := (next + 1) % SEQ_MOD;
      else
        starting.kind := IDLE;
      end;
      starting.bad := false;
      starting.age := 0;
    elsif current.kind = CELL then
      assert flit_own(current.number, phase) "a frame reads a flit of another cell";
    end;

    -- Acknowledgement and NAK
    new_oldest := oldest;
    frees := false;
    replay_due := false;
    if far_valid then
      assert distance(oldest, far_ack) <= used "acknowledgement outside the window";
      if far_ack != oldest then
        frees := true;
        new_oldest := far_ack;
        if distance(oldest, far_ack) > distance(oldest, new_next) then
          new_next := far_ack;
          last_moved := true;
        end;
      end;
      if far_nak & new_next != new_oldest then
        replay_due := true;
        last_nak_replay := true;
      end;
    end;

    -- Replay timer
    if !frees & !replay_due & old_next != old_oldest & timer = 0 then
      assert errored "replay timer fired with no frame or NAK lost";
      replay_due := true;
      last_timer_replay := true;
    end;
    if frees then count := 0; else count := replays; end;
    if replay_due then
      if count = REPLAY_LIMIT then
        down := true;
      else
        count := count + 1;
        new_next := new_oldest;
      end;
    end;
    replays := count;
    if old_next = old_oldest | frees | replay_due then
      timer := TIMER-1;
    else
      timer := timer - 1;
    end;

    -- Cell write, beat 0 takes entry W
    if beat0 then
      assert used < DEPTH "replay buffer overflow";
      tag[write % DEPTH] := write;
      beats[write % DEPTH] := 1;
      write := (write + 1) % SEQ_MOD;
      writing := 1;
    elsif writing > 0 then
      beats[(write + SEQ_MOD - 1) % DEPTH] := beats[(write + SEQ_MOD - 1) % DEPTH] + 1;
      if writing = 3 then writing := 0; else writing := writing + 1; end;
    end;
    if decided > 0 then
      if decided = 3 then decided := 0; else decided := decided + 1; end;
    end;
    if decide then decided := 1; end;

    -- Room for the next decision, from this cycle's registers
    room := used <= DEPTH - 2;

    oldest := new_oldest;
    next := new_next;

    -- Far receiver takes a frame whose flit 3 arrives
    if flight_count > 0 then
      if flight[0].age = FORWARD_DELAY then
        if flight[0].bad then
          if !nak_state then nak_state := true; nak_pending := true; end;
        elsif flight[0].kind = CELL then
          if flight[0].number = expected then
            expected := (expected + 1) % SEQ_MOD;
            nak_state := false;
          elsif distance(flight[0].number, expected) > SEQ_HALF then
            if !nak_state then nak_state := true; nak_pending := true; end;
          end;
        end;
        flight[0] := flight[1];
        undefine flight[1];
        flight_count := flight_count - 1;
      end;
    end;

    -- Far transmitter captures its acknowledgement a cycle before its frame
    if reverse_count > 0 then
      if reverse[0].age = REVERSE_DELAY then
        reverse[0] := reverse[1];
        undefine reverse[1];
        reverse_count := reverse_count - 1;
      end;
    end;
    for k := 0 to 1 do
      if k < reverse_count then reverse[k].age := reverse[k].age + 1; end;
      if k < flight_count then flight[k].age := flight[k].age + 1; end;
    end;
    if phase = (reverse_phase + 3) % 4 then
      reverse[reverse_count].ack := expected;
      reverse[reverse_count].nak := nak_pending;
      reverse[reverse_count].lost := lose;
      reverse[reverse_count].age := 1;
      reverse_count := reverse_count + 1;
      nak_pending := false;
      if lose then errors_left := errors_left - 1; errored := true; end;
    end;

    -- The frame on the lane after its flit 3
    if phase = 3 then
      current.bad := corrupt;
      current.age := 1;
      if corrupt then errors_left := errors_left - 1; errored := true; end;
      flight[flight_count] := current;
      flight_count := flight_count + 1;
    end;
    if phase = 0 then
      current := starting;
    end;

    last_start := phase = 0;
    last_beat0 := beat0;
    last_frees := frees;
    phase := (phase + 1) % 4;
  end;
end;

cover "a NAK replay with an acknowledgement that frees, in a cycle that writes beat 0"
  last_nak_replay & last_frees & last_beat0;

cover "a NAK replay in a frame start cycle"
  last_nak_replay & last_start;

cover "a timer replay"
  last_timer_replay;

cover "an acknowledgement beyond the read pointer"
  last_moved;

cover "no room at a decision slot"
  phase = 0 & !room & !down;

cover "the lane goes down at the replay limit"
  down;

invariant "read pointer between the oldest and the write pointer"
  distance(oldest, next) <= distance(oldest, write) &
  distance(oldest, write) <= DEPTH;

liveness "every cell written is acknowledged, or the lane went down"
  down | (oldest = write & decided = 0 & writing = 0);
