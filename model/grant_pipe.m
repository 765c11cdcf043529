-- Egress credit grant pipeline of one output, cycle by cycle

const
  NUM_INPUTS: 2;
  NUM_CLASSES: 2;
  LMAX: 2;
  STORE_CELLS: 5;
  FIFO_DEPTH: 1;
  -- Request choices: none, or class and length
  REQUEST_CHOICES: 1 + NUM_CLASSES * LMAX;
  -- Size writes: none, or class and a size in [LMAX, STORE_CELLS - LMAX]
  SIZE_VALUES: STORE_CELLS - 2 * LMAX + 1;
  WRITE_CHOICES: 1 + NUM_CLASSES * SIZE_VALUES;

type
  input_t: scalarset(NUM_INPUTS);
  class_t: 0..NUM_CLASSES-1;
  len_t: 1..LMAX;
  cells_t: 0..STORE_CELLS;
  size_t: LMAX..STORE_CELLS;

  fifo_t: record
    count: 0..FIFO_DEPTH;
    len: array [0..FIFO_DEPTH-1] of len_t;
  end;

  -- used holds the settled count. The grant being presented on the strobe
  -- is added one cycle later, and the fit check counts it meanwhile.
  pool_t: record
    configured: size_t;
    applied: size_t;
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

var
  fifo: array [class_t] of array [input_t] of fifo_t;
  pool: array [class_t] of pool_t;
  presented: grant_t;
  class_pointer: class_t;
  -- Checker only: grants that passed each waiting head request
  passed: array [class_t] of array [input_t] of 0..NUM_INPUTS;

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

function limit(c: class_t): size_t;
begin
  if pool[c].configured < pool[c].applied then
    return pool[c].configured;
  end;
  return pool[c].applied;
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

-- Signed: a shrunk pool can be above its limit
function fits(c: class_t): boolean;
begin
  if !has_candidate(c) then return false; end;
  return in_use(c) + fifo[c][candidate(c)].len[0] <= limit(c);
end;

function reserved_total(): 0..(STORE_CELLS + LMAX) * NUM_CLASSES;
var
  total: 0..(STORE_CELLS + LMAX) * NUM_CLASSES;
begin
  total := 0;
  for c: class_t do total := total + in_use(c); end;
  return total;
end;

function configured_total(): 0..STORE_CELLS * NUM_CLASSES;
var
  total: 0..STORE_CELLS * NUM_CLASSES;
begin
  total := 0;
  for c: class_t do total := total + pool[c].configured; end;
  return total;
end;

-- A pool above its applied size counts what it holds, otherwise its size
function claimed_total(): 0..(STORE_CELLS + LMAX) * NUM_CLASSES;
var
  total: 0..(STORE_CELLS + LMAX) * NUM_CLASSES;
begin
  total := 0;
  for c: class_t do
    if in_use(c) > pool[c].applied then
      total := total + in_use(c);
    else
      total := total + pool[c].applied;
    end;
  end;
  return total;
end;

startstate "reset"
begin
  for c: class_t do
    for i: input_t do
      fifo[c][i].count := 0;
      undefine fifo[c][i].len;
      passed[c][i] := 0;
    end;
    pool[c].used := 0;
    for i: input_t do pool[c].pointer := i; end;
    pool[c].hold := false;
    undefine pool[c].held;
  end;
  pool[0].configured := STORE_CELLS - LMAX;
  pool[0].applied := STORE_CELLS - LMAX;
  pool[1].configured := LMAX;
  pool[1].applied := LMAX;
  presented.valid := false;
  undefine presented.class;
  undefine presented.len;
  class_pointer := 0;
end;

-- One clock cycle. The environment picks this cycle's request, the class
-- of a returned cell and a size write that the register block accepted.
-- Requests are seen by the pools only from the next cycle, so one request
-- per cycle still lets two heads meet whenever a pool waits a cycle, and a
-- size write is kept out of a cycle with a request to bound the run time.
ruleset request: 0..REQUEST_CHOICES-1; requester: input_t;
        returned: 0..NUM_CLASSES; write: 0..WRITE_CHOICES-1 do
  rule "cycle"
    (write = 0 | request = 0) &
    (request = 0 | fifo[(request - 1) / LMAX][requester].count < FIFO_DEPTH) &
    (returned = 0 | pool[returned - 1].used > 0) &
    (write = 0 |
     configured_total() - pool[(write - 1) / SIZE_VALUES].configured +
       LMAX + (write - 1) % SIZE_VALUES <= STORE_CELLS)
  ==>
  var
    ready: array [class_t] of boolean;
    granted: boolean;
    grant_class: class_t;
    grant_input: input_t;
    grant_len: len_t;
    all_within: boolean;
    next_pool: array [class_t] of pool_t;
    request_class: class_t;
  begin
    -- Fit of each pool's candidate, counting the grant being presented
    for c: class_t do
      ready[c] := fits(c);
    end;

    -- One grant per output, round robin over ready classes
    granted := false;
    for step := 0 to NUM_CLASSES-1 do
      if !granted & ready[(class_pointer + step) % NUM_CLASSES] then
        granted := true;
        grant_class := (class_pointer + step) % NUM_CLASSES;
      end;
    end;

    -- Hold and pointer
    for c: class_t do
      next_pool[c] := pool[c];
    end;
    if granted then
      grant_input := candidate(grant_class);
      grant_len := fifo[grant_class][grant_input].len[0];
      if pool[grant_class].hold then
        assert grant_input = pool[grant_class].held "held pool granted another input";
      end;
      next_pool[grant_class].pointer := other_input(grant_input);
      next_pool[grant_class].hold := false;
      undefine next_pool[grant_class].held;
      class_pointer := (grant_class + 1) % NUM_CLASSES;
    end;
    -- A hold starts only when the pool presents no grant of its own this
    -- cycle, as in the unit.
    for c: class_t do
      if has_candidate(c) & !ready[c] & !pool[c].hold & pending(c) = 0 then
        next_pool[c].hold := true;
        next_pool[c].held := candidate(c);
      end;
    end;

    -- Settled counts take the presented grant and this cycle's return
    for c: class_t do
      next_pool[c].used := pool[c].used + pending(c);
    end;
    if returned != 0 then
      next_pool[returned - 1].used := next_pool[returned - 1].used - 1;
    end;

    -- A decrease applies at once, and the fit check above already used
    -- it. An increase waits until every pool, with its presented grant, is
    -- within its configured size.
    all_within := forall c: class_t do in_use(c) <= pool[c].configured endforall;
    for c: class_t do
      if pool[c].configured <= pool[c].applied | all_within then
        next_pool[c].applied := pool[c].configured;
      end;
    end;

    -- Checker bookkeeping
    assert granted | !exists c: class_t do ready[c] endexists "ready pools but no grant";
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
      assert in_use(grant_class) <= pool[grant_class].applied
        "grant leaves a pool above its applied size";
    else
      presented.valid := false;
      undefine presented.class;
      undefine presented.len;
    end;

    -- Register block writes are seen from the next cycle
    if write != 0 then
      pool[(write - 1) / SIZE_VALUES].configured := LMAX + (write - 1) % SIZE_VALUES;
    end;
  end;
end;

-- Properties

invariant "reserved cells never exceed the store"
  reserved_total() <= STORE_CELLS;

invariant "claimed cells never exceed the store"
  claimed_total() <= STORE_CELLS;

invariant "configured sizes fit the store"
  configured_total() <= STORE_CELLS;

invariant "a head request is passed at most once"
  forall c: class_t do forall i: input_t do passed[c][i] <= 1 endforall endforall;

invariant "a held pool waits on a queued request"
  forall c: class_t do pool[c].hold -> fifo[c][pool[c].held].count > 0 endforall;

-- A held pool grants no other input (asserted in the cycle rule), so its
-- cells in use only fall as cells return. Because every limit covers the
-- longest packet, the held request then fits, and with two classes in
-- round robin it is granted within two cycles.
invariant "every pool can hold the longest packet"
  forall c: class_t do limit(c) >= LMAX endforall;
