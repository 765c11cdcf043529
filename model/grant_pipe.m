-- Egress credit grant pipeline of one output, cycle by cycle

const
  NUM_INPUTS: 2;
  NUM_CLASSES: 2;
  LMAX: 2;
  STORE_CELLS: 5;
  FIFO_DEPTH: 1;
  -- Request choices: none, or class and length
  REQUEST_CHOICES: 1 + NUM_CLASSES * LMAX;
  -- Register writes: none, or a minimum of LMAX or LMAX + 1. Every cap is
  -- STORE_CELLS - (NUM_CLASSES - 1) * LMAX.
  WRITE_KINDS: 2;
  WRITE_CHOICES: 1 + NUM_CLASSES * WRITE_KINDS;
  CAP: STORE_CELLS - (NUM_CLASSES - 1) * LMAX;
  -- Error injection: 1 lets the output decide a grant in the second cycle of
  -- a raise step, 2 in its first
  RAISE_FAULT: 0;

type
  input_t: scalarset(NUM_INPUTS);
  class_t: 0..NUM_CLASSES-1;
  len_t: 1..LMAX;
  cells_t: 0..STORE_CELLS;
  limit_t: LMAX..STORE_CELLS;

  fifo_t: record
    count: 0..FIFO_DEPTH;
    len: array [0..FIFO_DEPTH-1] of len_t;
  end;

  -- used holds the settled count. The grant being presented on the strobe
  -- is added one cycle later, and the fit check counts it meanwhile.
  -- wanted is the minimum as configured, applied the one the fit check uses.
  pool_t: record
    wanted: limit_t;
    applied: limit_t;
    used: cells_t;
    pointer: input_t;
    hold: boolean;
    held: input_t;
  end;

  grant_t: record
    valid: boolean;
    class: class_t;
    len: len_t;
  end;

  -- A raise step: its class and the minimum it applies in its second cycle
  step_t: record
    active: boolean;
    class: class_t;
    minimum: limit_t;
  end;

var
  fifo: array [class_t] of array [input_t] of fifo_t;
  pool: array [class_t] of pool_t;
  presented: grant_t;
  raise_step: step_t;
  class_pointer: class_t;
  -- Checker only: grants that passed each waiting head request, and cycles
  -- in a row that a raise which fits has waited
  passed: array [class_t] of array [input_t] of 0..NUM_INPUTS;
  raise_wait: 0..4;

function pending(c: class_t): 0..LMAX;
begin
  if presented.valid & presented.class = c then
    return presented.len;
  end;
  return 0;
end;

function in_use(c: class_t): 0..STORE_CELLS + LMAX;
begin
  return pool[c].used + pending(c);
end;

function larger(a: 0..STORE_CELLS + LMAX; b: limit_t): 0..STORE_CELLS + LMAX;
begin
  if a > b then return a; end;
  return b;
end;

-- Claims of the store with class c at the given cells in use, against the
-- applied minimums or, with wanted set, against every configured minimum
function claims(c: class_t; cells: 0..STORE_CELLS + LMAX; wanted: boolean)
  : 0..(STORE_CELLS + LMAX) * NUM_CLASSES;
var
  total: 0..(STORE_CELLS + LMAX) * NUM_CLASSES;
  used: 0..STORE_CELLS + LMAX;
begin
  total := 0;
  for k: class_t do
    if k = c then used := cells; else used := in_use(k); end;
    if wanted then
      total := total + larger(used, pool[k].wanted);
    else
      total := total + larger(used, pool[k].applied);
    end;
  end;
  return total;
end;

function has_candidate(c: class_t): boolean;
begin
  if pool[c].hold then return true; end;
  return exists i: input_t do fifo[c][i].count > 0 endexists;
end;

function other_input(i: input_t): input_t;
var
  result: input_t;
begin
  for j: input_t do
    if j != i then result := j; end;
  end;
  return result;
end;

-- The held input, else the input at the pointer, else the other one
function candidate(c: class_t): input_t;
begin
  if pool[c].hold then return pool[c].held; end;
  if fifo[c][pool[c].pointer].count > 0 then return pool[c].pointer; end;
  return other_input(pool[c].pointer);
end;

function head_len(c: class_t): len_t;
begin
  return fifo[c][candidate(c)].len[0];
end;

-- Under the cap, and the claims with the grant within the store
function fits(c: class_t): boolean;
begin
  if !has_candidate(c) then return false; end;
  return in_use(c) + head_len(c) <= CAP &
         claims(c, in_use(c) + head_len(c), false) <= STORE_CELLS;
end;

-- The first class from the class pointer with a candidate
function turn(): class_t;
var
  result: class_t;
  found: boolean;
begin
  found := false;
  result := class_pointer;
  for step := 0 to NUM_CLASSES-1 do
    if !found & has_candidate((class_pointer + step) % NUM_CLASSES) then
      found := true;
      result := (class_pointer + step) % NUM_CLASSES;
    end;
  end;
  return result;
end;

function minimum_total(): 0..STORE_CELLS * NUM_CLASSES;
var
  total: 0..STORE_CELLS * NUM_CLASSES;
begin
  total := 0;
  for c: class_t do total := total + pool[c].wanted; end;
  return total;
end;

-- Register block check of one write: the minimums sum within the store
function accepted(write: 0..WRITE_CHOICES-1): boolean;
var
  c: class_t;
begin
  if write = 0 then return true; end;
  c := (write - 1) / WRITE_KINDS;
  return minimum_total() - pool[c].wanted + LMAX + (write - 1) % WRITE_KINDS <= STORE_CELLS;
end;

startstate "reset"
begin
  for c: class_t do
    for i: input_t do
      fifo[c][i].count := 0;
      undefine fifo[c][i].len;
      passed[c][i] := 0;
    end;
    pool[c].wanted := LMAX;
    pool[c].applied := LMAX;
    pool[c].used := 0;
    for i: input_t do pool[c].pointer := i; end;
    pool[c].hold := false;
    undefine pool[c].held;
  end;
  presented.valid := false;
  undefine presented.class;
  undefine presented.len;
  raise_step.active := false;
  undefine raise_step.class;
  undefine raise_step.minimum;
  class_pointer := 0;
  raise_wait := 0;
end;

-- One clock cycle. The environment picks this cycle's request, the class
-- of a returned cell and a register write that the register block accepted.
-- Requests are seen by the pools only from the next cycle, so one request
-- per cycle still lets two heads meet whenever a class waits a cycle, and a
-- write is kept out of a cycle with a request or a return to bound the run
-- time.
ruleset request: 0..REQUEST_CHOICES-1; requester: input_t;
        returned: 0..NUM_CLASSES; write: 0..WRITE_CHOICES-1 do
  rule "cycle"
    (write = 0 | (request = 0 & returned = 0)) &
    (request = 0 | fifo[(request - 1) / LMAX][requester].count < FIFO_DEPTH) &
    (returned = 0 | pool[returned - 1].used > 0) &
    accepted(write)
  ==>
  var
    ready: array [class_t] of boolean;
    granted: boolean;
    grant_class: class_t;
    grant_input: input_t;
    grant_len: len_t;
    turn_class: class_t;
    raising: boolean;
    raise_class: class_t;
    spare: 0..STORE_CELLS;
    start: boolean;
    hold: boolean;
    next_pool: array [class_t] of pool_t;
    request_class: class_t;
  begin
    -- Fit of each class's candidate, counting the grant being presented
    for c: class_t do
      ready[c] := fits(c);
    end;

    -- Raise step. The lowest class with a raise waiting starts one when the
    -- claims leave spare cells or its raise is within its settled cells in
    -- use. The step and the cycle after it decide no grant.
    raising := false;
    for c: class_t do
      if !raising & pool[c].wanted > pool[c].applied then
        raising := true;
        raise_class := c;
      end;
    end;
    spare := STORE_CELLS - claims(0, in_use(0), false);
    start := !raise_step.active & raising;
    if start then
      start := spare > 0 | pool[raise_class].wanted <= pool[raise_class].used;
    end;
    hold := (raise_step.active & RAISE_FAULT != 1) | (start & RAISE_FAULT != 2);

    -- A raise that fits waits at most for a step of another class and its own
    if raising & claims(raise_class, in_use(raise_class), false) -
                 larger(in_use(raise_class), pool[raise_class].applied) +
                 larger(in_use(raise_class), pool[raise_class].wanted) <= STORE_CELLS then
      raise_wait := raise_wait + 1;
    else
      raise_wait := 0;
    end;
    assert raise_wait <= 3 "a raise that fits waited past its bound";

    -- One grant per output, round robin over ready classes
    granted := false;
    if !hold then
      for step := 0 to NUM_CLASSES-1 do
        if !granted & ready[(class_pointer + step) % NUM_CLASSES] then
          granted := true;
          grant_class := (class_pointer + step) % NUM_CLASSES;
        end;
      end;
    end;

    -- A head within its class's applied minimum is granted on its turn
    turn_class := turn();
    if !hold & has_candidate(turn_class) &
       in_use(turn_class) + head_len(turn_class) <= pool[turn_class].applied &
       in_use(turn_class) + head_len(turn_class) <= CAP then
      assert granted & grant_class = turn_class "head within its minimum not granted on its turn";
    end;

    -- Hold and pointer
    for c: class_t do
      next_pool[c] := pool[c];
    end;
    if granted then
      grant_input := candidate(grant_class);
      grant_len := fifo[grant_class][grant_input].len[0];
      if pool[grant_class].hold then
        assert grant_input = pool[grant_class].held "held class granted another input";
      end;
      assert in_use(grant_class) + grant_len <= CAP "grant above the cap";
      next_pool[grant_class].pointer := other_input(grant_input);
      next_pool[grant_class].hold := false;
      undefine next_pool[grant_class].held;
      class_pointer := (grant_class + 1) % NUM_CLASSES;
    end;
    -- A hold starts only when the class presents no grant of its own this
    -- cycle, as in the unit.
    for c: class_t do
      if has_candidate(c) & !ready[c] & !pool[c].hold & pending(c) = 0 then
        next_pool[c].hold := true;
        next_pool[c].held := candidate(c);
      end;
    end;

    -- Minimums. A lower one applies at once, also over a step. A step takes
    -- its class's claim plus the spare cells, up to the raise, and applies
    -- it in its second cycle.
    for c: class_t do
      if raise_step.active & raise_step.class = c then
        if pool[c].wanted < raise_step.minimum then
          next_pool[c].applied := pool[c].wanted;
        else
          next_pool[c].applied := raise_step.minimum;
        end;
      elsif pool[c].wanted < pool[c].applied then
        next_pool[c].applied := pool[c].wanted;
      end;
    end;
    if start then
      raise_step.active := true;
      raise_step.class := raise_class;
      if pool[raise_class].wanted <= larger(in_use(raise_class), pool[raise_class].applied) + spare then
        raise_step.minimum := pool[raise_class].wanted;
      else
        raise_step.minimum := larger(in_use(raise_class), pool[raise_class].applied) + spare;
      end;
    else
      raise_step.active := false;
      undefine raise_step.class;
      undefine raise_step.minimum;
    end;

    -- Settled counts take the presented grant and this cycle's return
    for c: class_t do
      next_pool[c].used := pool[c].used + pending(c);
    end;
    if returned != 0 then
      next_pool[returned - 1].used := next_pool[returned - 1].used - 1;
    end;

    -- Checker bookkeeping
    assert hold | granted | !exists c: class_t do ready[c] endexists "ready classes but no grant";
    for c: class_t do
      for i: input_t do
        if granted & grant_class = c & grant_input != i & fifo[c][i].count > 0 then
          passed[c][i] := passed[c][i] + 1;
        end;
      end;
    end;

    -- Request FIFOs: pop the granted head, then push this cycle's request
    if granted then
      alias f: fifo[grant_class][grant_input] do
        for k := 0 to FIFO_DEPTH-1 do
          if k + 1 < f.count then f.len[k] := f.len[k + 1]; end;
        end;
        f.count := f.count - 1;
        undefine f.len[f.count];
      end;
      passed[grant_class][grant_input] := 0;
    end;
    if request != 0 then
      request_class := (request - 1) / LMAX;
      alias f: fifo[request_class][requester] do
        if f.count = 0 then passed[request_class][requester] := 0; end;
        f.len[f.count] := 1 + (request - 1) % LMAX;
        f.count := f.count + 1;
      end;
    end;

    -- Registers
    for c: class_t do
      pool[c] := next_pool[c];
    end;
    if granted then
      presented.valid := true;
      presented.class := grant_class;
      presented.len := grant_len;
    else
      presented.valid := false;
      undefine presented.class;
      undefine presented.len;
    end;

    -- Register writes are seen from the next cycle
    if write != 0 then
      pool[(write - 1) / WRITE_KINDS].wanted := LMAX + (write - 1) % WRITE_KINDS;
    end;
  end;
end;

-- Properties

invariant "claims never exceed the store"
  claims(0, in_use(0), false) <= STORE_CELLS;

invariant "every applied minimum covers the longest packet"
  forall c: class_t do pool[c].applied >= LMAX endforall;

invariant "a head request is passed at most once"
  forall c: class_t do forall i: input_t do passed[c][i] <= 1 endforall endforall;

invariant "a held class waits on a queued request"
  forall c: class_t do pool[c].hold -> fifo[c][pool[c].held].count > 0 endforall;
