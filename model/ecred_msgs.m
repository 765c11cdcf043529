-- Egress credit and resequencing messages, two inputs to one output

const
  SEQ_MOD: 4;
  SEQ_HALF: 2;
  -- Packets per input. Six wrap the 2-bit sequence number, and the checker
  -- tells packets apart by their number, which never wraps.
  PACKETS: 6;
  LMAX: 2;
  IBUF_CELLS: 2;
  POOL_CELLS: 2;
  REQ_DEPTH: 2;

type
  input_t: scalarset(2);
  plane_t: scalarset(2);
  number_t: 0..PACKETS-1;
  count_t: 0..PACKETS;
  seq_t: 0..SEQ_MOD-1;
  len_t: 1..LMAX;
  cells_t: 0..POOL_CELLS;

  copy_t: record
    number: number_t;
    len: len_t;
    plane: plane_t;
    sent: 0..LMAX-1;
    reserved: boolean;
    granted: boolean;
  end;

  input_state_t: record
    count: 0..IBUF_CELLS;
    copies: array [0..IBUF_CELLS-1] of copy_t;
    dispatched: count_t;
    requested: count_t;
    outstanding: 0..REQ_DEPTH;
    frontier: seq_t;
  end;

  request_t: record
    len: len_t;
    plane: plane_t;
  end;

  request_fifo_t: record
    count: 0..REQ_DEPTH;
    entries: array [0..REQ_DEPTH-1] of request_t;
  end;

  cell_t: record
    number: number_t;
    len: len_t;
    first: boolean;
    last: boolean;
  end;

  link_t: record
    count: cells_t;
    cells: array [0..POOL_CELLS-1] of cell_t;
  end;

  packet_t: record
    number: number_t;
    len: len_t;
  end;

  context_t: record
    assembling: boolean;
    number: number_t;
    got: 0..LMAX;
    done_count: cells_t;
    done: array [0..POOL_CELLS-1] of packet_t;
  end;

  readout_t: record
    active: boolean;
    plane: plane_t;
    left: 0..LMAX;
  end;

var
  ingress: array [input_t] of input_state_t;
  grants_in_flight: array [input_t] of 0..REQ_DEPTH;

  fifo: array [input_t] of request_fifo_t;
  pool_used: cells_t;
  plane_reserved: array [plane_t] of cells_t;
  rr_pointer: input_t;
  rr_hold: boolean;
  returns_in_flight: array [plane_t] of cells_t;

  link: array [plane_t] of array [input_t] of link_t;

  store_cells: cells_t;
  context: array [plane_t] of array [input_t] of context_t;
  expected: array [input_t] of seq_t;
  readout: readout_t;
  delivered: array [input_t] of count_t;

-- Helpers

function seq_of(number: number_t): seq_t;
begin
  return number % SEQ_MOD;
end;

function credited(frontier: seq_t; seq: seq_t): boolean;
var
  distance: seq_t;
begin
  distance := (frontier + SEQ_MOD - seq) % SEQ_MOD;
  return distance >= 1 & distance <= SEQ_HALF;
end;

function ibuf_cells(i: input_t): 0..IBUF_CELLS;
var
  total: 0..IBUF_CELLS;
begin
  total := 0;
  for k := 0 to IBUF_CELLS-1 do
    if k < ingress[i].count then
      total := total + ingress[i].copies[k].len - ingress[i].copies[k].sent;
    end;
  end;
  return total;
end;

function voq_head(i: input_t; p: plane_t): 0..IBUF_CELLS;
var
  found: 0..IBUF_CELLS;
begin
  found := IBUF_CELLS;
  for k := IBUF_CELLS-1 to 0 by -1 do
    if k < ingress[i].count then
      if ingress[i].copies[k].plane = p then
        found := k;
      end;
    end;
  end;
  return found;
end;

function find_copy(i: input_t; number: count_t): 0..IBUF_CELLS;
var
  found: 0..IBUF_CELLS;
begin
  found := IBUF_CELLS;
  for k := 0 to IBUF_CELLS-1 do
    if k < ingress[i].count then
      if ingress[i].copies[k].number = number then
        found := k;
      end;
    end;
  end;
  return found;
end;

procedure remove_copy(i: input_t; index: 0..IBUF_CELLS-1);
begin
  for k := 0 to IBUF_CELLS-2 do
    if k >= index & k + 1 < ingress[i].count then
      ingress[i].copies[k] := ingress[i].copies[k + 1];
    end;
  end;
  ingress[i].count := ingress[i].count - 1;
  undefine ingress[i].copies[ingress[i].count];
end;

procedure pop_request(i: input_t);
begin
  for k := 0 to REQ_DEPTH-2 do
    if k + 1 < fifo[i].count then
      fifo[i].entries[k] := fifo[i].entries[k + 1];
    end;
  end;
  fifo[i].count := fifo[i].count - 1;
  undefine fifo[i].entries[fifo[i].count];
end;

-- Checker only: the pool has granted the oldest copy not yet reserved.
procedure mark_reserved(i: input_t);
var
  done: boolean;
begin
  done := false;
  for k := 0 to IBUF_CELLS-1 do
    if !done & k < ingress[i].count then
      if !ingress[i].copies[k].reserved then
        ingress[i].copies[k].reserved := true;
        done := true;
      end;
    end;
  end;
  assert done "granted copy is not in the input buffer";
end;

function other_input(i: input_t): input_t;
var
  result: input_t;
begin
  for j: input_t do
    if j != i then
      result := j;
    end;
  end;
  return result;
end;

-- The pool picks the held input, else the input whose head request uses a
-- short plane, else the input at the pointer. With two planes and LMAX = 2,
-- a short plane is simply the one with fewer reserved cells.
function grant_candidate(): input_t;
var
  first: input_t;
  second: input_t;
begin
  first := rr_pointer;
  second := other_input(rr_pointer);
  if rr_hold | fifo[second].count = 0 then
    return first;
  end;
  if fifo[first].count = 0 then
    return second;
  end;
  if plane_reserved[fifo[second].entries[0].plane] <
     plane_reserved[fifo[first].entries[0].plane] then
    return second;
  end;
  return first;
end;

function store_cells_of_plane(p: plane_t): cells_t;
var
  total: 0..POOL_CELLS * 4;
begin
  total := 0;
  for i: input_t do
    if context[p][i].assembling then
      total := total + context[p][i].got;
    end;
    for k := 0 to POOL_CELLS-1 do
      if k < context[p][i].done_count then
        total := total + context[p][i].done[k].len;
      end;
    end;
  end;
  if readout.active then
    if readout.plane = p then
      total := total + readout.left;
    end;
  end;
  return total;
end;

-- Cells that hold a reservation on plane p: granted copies still at an
-- input, cells on the plane, cells in the egress store and returns on
-- their way back.
function owned_cells(p: plane_t): 0..POOL_CELLS * 8;
var
  total: 0..POOL_CELLS * 8;
begin
  total := store_cells_of_plane(p) + returns_in_flight[p];
  for i: input_t do
    total := total + link[p][i].count;
    for k := 0 to IBUF_CELLS-1 do
      if k < ingress[i].count then
        if ingress[i].copies[k].reserved & ingress[i].copies[k].plane = p then
          total := total + ingress[i].copies[k].len - ingress[i].copies[k].sent;
        end;
      end;
    end;
  end;
  return total;
end;

function reserved_total(): 0..POOL_CELLS * 2;
var
  total: 0..POOL_CELLS * 2;
begin
  total := 0;
  for p: plane_t do
    total := total + plane_reserved[p];
  end;
  return total;
end;

function all_idle(): boolean;
begin
  for i: input_t do
    if ingress[i].count != 0 | fifo[i].count != 0 | grants_in_flight[i] != 0 then
      return false;
    end;
  end;
  for p: plane_t do
    if returns_in_flight[p] != 0 then
      return false;
    end;
    for i: input_t do
      if link[p][i].count != 0 | context[p][i].done_count != 0 |
         context[p][i].assembling then
        return false;
      end;
    end;
  end;
  return !readout.active & store_cells = 0 & pool_used = 0;
end;

startstate "reset"
begin
  for i: input_t do
    ingress[i].count := 0;
    undefine ingress[i].copies;
    ingress[i].dispatched := 0;
    ingress[i].requested := 0;
    ingress[i].outstanding := 0;
    ingress[i].frontier := 0;
    grants_in_flight[i] := 0;
    fifo[i].count := 0;
    undefine fifo[i].entries;
    expected[i] := 0;
    delivered[i] := 0;
  end;
  pool_used := 0;
  for p: plane_t do
    plane_reserved[p] := 0;
    returns_in_flight[p] := 0;
    for i: input_t do
      link[p][i].count := 0;
      undefine link[p][i].cells;
      context[p][i].assembling := false;
      undefine context[p][i].number;
      undefine context[p][i].got;
      context[p][i].done_count := 0;
      undefine context[p][i].done;
    end;
  end;
  for i: input_t do
    rr_pointer := i;
  end;
  rr_hold := false;
  store_cells := 0;
  readout.active := false;
  undefine readout.plane;
  undefine readout.left;
end;

-- Ingress and dispatch

-- The dispatcher's plane choice is left free: every plane is tried.
ruleset i: input_t; p: plane_t; len: len_t do
  rule "packet arrives and is dispatched"
    ingress[i].dispatched < PACKETS &
    ibuf_cells(i) + len <= IBUF_CELLS
  ==>
  begin
    alias in: ingress[i] do
      in.copies[in.count].number := in.dispatched;
      in.copies[in.count].len := len;
      in.copies[in.count].plane := p;
      in.copies[in.count].sent := 0;
      in.copies[in.count].reserved := false;
      in.copies[in.count].granted := false;
      in.count := in.count + 1;
      in.dispatched := in.dispatched + 1;
    end;
  end;
end;

-- Requests walk the flow in sequence order

ruleset i: input_t do
  rule "input requests egress space"
    ingress[i].outstanding < REQ_DEPTH &
    ingress[i].requested != ingress[i].dispatched
  ==>
  var
    index: 0..IBUF_CELLS;
  begin
    alias in: ingress[i] do
      index := find_copy(i, in.requested);
      assert index < IBUF_CELLS "requested copy is not in the input buffer";
      assert fifo[i].count < REQ_DEPTH "request FIFO overflow";
      fifo[i].entries[fifo[i].count].len := in.copies[index].len;
      fifo[i].entries[fifo[i].count].plane := in.copies[index].plane;
      fifo[i].count := fifo[i].count + 1;
      in.outstanding := in.outstanding + 1;
      in.requested := in.requested + 1;
    end;
  end;
end;

-- Pool arbitration

rule "pool grants or holds"
  exists i: input_t do fifo[i].count > 0 endexists &
  !(rr_hold & fifo[rr_pointer].entries[0].len > POOL_CELLS - pool_used)
==>
var
  winner: input_t;
  request: request_t;
begin
  winner := grant_candidate();
  request := fifo[winner].entries[0];
  if request.len <= POOL_CELLS - pool_used then
    pool_used := pool_used + request.len;
    plane_reserved[request.plane] := plane_reserved[request.plane] + request.len;
    pop_request(winner);
    mark_reserved(winner);
    assert grants_in_flight[winner] < REQ_DEPTH "grant strobes overflow";
    grants_in_flight[winner] := grants_in_flight[winner] + 1;
    rr_pointer := other_input(winner);
    rr_hold := false;
  else
    rr_pointer := winner;
    rr_hold := true;
  end;
end;

ruleset i: input_t do
  rule "input takes a grant"
    grants_in_flight[i] > 0
  ==>
  var
    index: 0..IBUF_CELLS;
  begin
    alias in: ingress[i] do
      grants_in_flight[i] := grants_in_flight[i] - 1;
      assert in.outstanding > 0 "grant with no request outstanding";
      in.outstanding := in.outstanding - 1;
      index := find_copy(i, in.requested - in.outstanding - 1);
      assert index < IBUF_CELLS "granted copy is not in the input buffer";
      assert in.copies[index].reserved "grant strobe for a copy the pool did not grant";
      assert !in.copies[index].granted "copy granted twice";
      assert seq_of(in.copies[index].number) = in.frontier "grant out of sequence order";
      in.copies[index].granted := true;
      in.frontier := (in.frontier + 1) % SEQ_MOD;
    end;
  end;
end;

-- Input scheduler sends the credited head of a VOQ, one cell at a time

ruleset i: input_t; p: plane_t do
  rule "input sends a cell to its plane"
    voq_head(i, p) < IBUF_CELLS &
    credited(ingress[i].frontier, seq_of(ingress[i].copies[voq_head(i, p)].number))
  ==>
  var
    index: 0..IBUF_CELLS;
    cell: cell_t;
  begin
    index := voq_head(i, p);
    alias copy: ingress[i].copies[index] do
      assert copy.granted "ungranted copy seen as credited";
      cell.number := copy.number;
      cell.len := copy.len;
      cell.first := copy.sent = 0;
      cell.last := copy.sent + 1 = copy.len;
      assert link[p][i].count < POOL_CELLS "more cells on a plane than reserved";
      link[p][i].cells[link[p][i].count] := cell;
      link[p][i].count := link[p][i].count + 1;
      if cell.last then
        remove_copy(i, index);
      else
        copy.sent := copy.sent + 1;
      end;
    end;
  end;
end;

-- Plane delivers to the egress store and reassembly

ruleset p: plane_t; i: input_t do
  rule "plane delivers a cell"
    link[p][i].count > 0
  ==>
  var
    cell: cell_t;
  begin
    cell := link[p][i].cells[0];
    for k := 0 to POOL_CELLS-2 do
      if k + 1 < link[p][i].count then
        link[p][i].cells[k] := link[p][i].cells[k + 1];
      end;
    end;
    link[p][i].count := link[p][i].count - 1;
    undefine link[p][i].cells[link[p][i].count];

    assert store_cells < POOL_CELLS "egress store overflow";
    store_cells := store_cells + 1;

    alias ctx: context[p][i] do
      if cell.first then
        assert !ctx.assembling "first cell while a packet is open";
        ctx.assembling := true;
        ctx.number := cell.number;
        ctx.got := 1;
      else
        assert ctx.assembling "middle cell with no packet open";
        assert ctx.number = cell.number "cell of another packet";
        ctx.got := ctx.got + 1;
      end;
      if cell.last then
        assert ctx.got = cell.len "packet closed short";
        assert ctx.done_count < POOL_CELLS "completed list overflow";
        ctx.done[ctx.done_count].number := ctx.number;
        ctx.done[ctx.done_count].len := cell.len;
        ctx.done_count := ctx.done_count + 1;
        ctx.assembling := false;
        undefine ctx.number;
        undefine ctx.got;
      end;
    end;
  end;
end;

-- Resequencer releases only the expected sequence number

ruleset i: input_t; p: plane_t do
  rule "resequencer starts a packet"
    !readout.active &
    context[p][i].done_count > 0 &
    seq_of(context[p][i].done[0].number) = expected[i]
  ==>
  var
    packet: packet_t;
  begin
    packet := context[p][i].done[0];
    for q: plane_t do
      if q != p & context[q][i].done_count > 0 then
        assert seq_of(context[q][i].done[0].number) != expected[i]
          "two heads carry the expected sequence number";
      end;
    end;
    assert packet.number = delivered[i] "packet out of flow order, lost or duplicated";
    delivered[i] := delivered[i] + 1;
    expected[i] := (expected[i] + 1) % SEQ_MOD;

    alias ctx: context[p][i] do
      for k := 0 to POOL_CELLS-2 do
        if k + 1 < ctx.done_count then
          ctx.done[k] := ctx.done[k + 1];
        end;
      end;
      ctx.done_count := ctx.done_count - 1;
      undefine ctx.done[ctx.done_count];
    end;
    readout.active := true;
    readout.plane := p;
    readout.left := packet.len;
  end;
end;

rule "egress reads a cell and returns its credit"
  readout.active
==>
begin
  store_cells := store_cells - 1;
  returns_in_flight[readout.plane] := returns_in_flight[readout.plane] + 1;
  readout.left := readout.left - 1;
  if readout.left = 0 then
    readout.active := false;
    undefine readout.plane;
    undefine readout.left;
  end;
end;

ruleset p: plane_t do
  rule "pool takes a returned cell"
    returns_in_flight[p] > 0
  ==>
  begin
    assert pool_used > 0 "return with no cell in use";
    assert plane_reserved[p] > 0 "return on a plane with no reservation";
    returns_in_flight[p] := returns_in_flight[p] - 1;
    pool_used := pool_used - 1;
    plane_reserved[p] := plane_reserved[p] - 1;
  end;
end;

-- Properties

invariant "every reserved cell is accounted for"
  forall p: plane_t do plane_reserved[p] = owned_cells(p) endforall;

invariant "pool in use is the sum over planes"
  pool_used = reserved_total();

invariant "egress store never above the pool"
  store_cells <= pool_used & pool_used <= POOL_CELLS;

invariant "a granted VOQ head is credited"
  forall i: input_t do forall p: plane_t do
    voq_head(i, p) < IBUF_CELLS ->
      (ingress[i].copies[voq_head(i, p)].granted =
       credited(ingress[i].frontier, seq_of(ingress[i].copies[voq_head(i, p)].number)))
  endforall endforall;

-- The checker runs with deadlock detection on stuck states, so every state
-- but the last one must have a way forward.
rule "every packet delivered"
  all_idle() &
  forall i: input_t do delivered[i] = PACKETS endforall
==>
begin
end;
