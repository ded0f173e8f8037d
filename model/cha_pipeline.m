-- Cartmel-HA lookup pipeline model

const
  NL: 3;
  NT: 3;
  FIFO_D: 3;
  BUDGET: 5;

  -- Compare a list insertion with the one of the cycle before
  FIX_INSERT_BYPASS: true;
  -- Forward the last decision's victim to the lookup one cycle behind
  FIX_FORWARD_VICTIM: true;
  -- Check in the decision stage that a parked-on slot is still valid
  FIX_PARK_CHECK: true;
  -- Reserve a freed slot for the head of the allocation FIFO
  FIX_RESERVE: true;
  -- Wake the FIFO head whenever the slot is free, not only on a free
  FIX_LEVEL_WAKE: true;

type
  Line: 1..NL;
  Entry: 1..NT;
  EntryOrNone: 0..NT;
  Op: enum {OP_READ, OP_DROP};

  -- Tracker entry states
  TState: enum {T_FREE, T_WAIT, T_NEED, T_PIPE, T_ACTIVE, T_PARK, T_ALLOC};

  Trk: record
    st: TState;
    line: Line;
    op: Op;
    cam: boolean;
    frees: 0..FIFO_D;
    limit: 0..FIFO_D;
  end;

  ListQ: record
    cnt: 0..NT;
    e: array [0..NT-1] of Entry;
  end;

  Row: record
    valid: boolean;
    line: Line;
  end;

  VState: enum {V_FREE, V_FIND, V_WAIT, V_RECALL};

  Slot: record
    st: VState;
    line: Line;
    waitfor: Entry;
  end;

  Stage: record
    valid: boolean;
    trk: Entry;
    row: Row;
    vbhit: boolean;
  end;

  LastDec: record
    valid: boolean;
    row: Row;
    victim: boolean;
    vline: Line;
  end;

  Insert: record
    valid: boolean;
    line: Line;
    trk: Entry;
  end;

  AllocFifo: record
    cnt: 0..FIFO_D;
    e: array [0..FIFO_D-1] of Entry;
  end;

var
  trk: array [Entry] of Trk;
  lists: array [Line] of ListQ;
  ram: Row;
  vb: Slot;
  c4: Stage;
  c5: Stage;
  last: LastDec;
  previns: Insert;
  fifo: AllocFifo;
  tracked: array [Line] of boolean;
  issued: 0..BUDGET;
  rest: boolean;

-- Lists

procedure listPush(x: Line; t: Entry);
begin
  if lists[x].cnt = NT then
    error "list overflow";
  endif;
  lists[x].e[lists[x].cnt] := t;
  lists[x].cnt := lists[x].cnt + 1;
end;

procedure listPop(x: Line);
begin
  for i: 0..NT-2 do
    if i + 1 < lists[x].cnt then
      lists[x].e[i] := lists[x].e[i + 1];
    endif;
  end;
  lists[x].cnt := lists[x].cnt - 1;
  undefine lists[x].e[lists[x].cnt];
end;

-- Allocation FIFO

procedure fifoPush(t: Entry);
begin
  if fifo.cnt = FIFO_D then
    error "allocation FIFO overflow";
  endif;
  fifo.e[fifo.cnt] := t;
  fifo.cnt := fifo.cnt + 1;
end;

procedure fifoPop();
begin
  for i: 0..FIFO_D-2 do
    if i + 1 < fifo.cnt then
      fifo.e[i] := fifo.e[i + 1];
    endif;
  end;
  fifo.cnt := fifo.cnt - 1;
  undefine fifo.e[fifo.cnt];
end;

function inFifo(t: Entry): boolean;
begin
  for i: 0..FIFO_D-1 do
    if i < fifo.cnt then
      if fifo.e[i] = t then
        return true;
      endif;
    endif;
  end;
  return false;
end;

-- Entries

function freeEntry(): EntryOrNone;
begin
  for t: Entry do
    if trk[t].st = T_FREE then
      return t;
    endif;
  end;
  return 0;
end;

procedure clearEntry(t: Entry);
begin
  undefine trk[t];
  trk[t].st := T_FREE;
  trk[t].cam := false;
end;

startstate
begin
  for t: Entry do
    clearEntry(t);
  end;
  for x: Line do
    lists[x].cnt := 0;
    undefine lists[x].e;
    tracked[x] := false;
  end;
  undefine ram;
  ram.valid := false;
  undefine vb;
  vb.st := V_FREE;
  undefine c4;
  c4.valid := false;
  undefine c5;
  c5.valid := false;
  undefine last;
  last.valid := false;
  undefine previns;
  previns.valid := false;
  fifo.cnt := 0;
  undefine fifo.e;
  issued := 0;
  rest := false;
end;

-- One clock cycle. The parameters are this cycle's inputs: a new request
-- (line and opcode, or none), the transaction that ends (or none), whether the
-- victim tracker's recall finishes, and which waiting head gets the lookup slot.
ruleset
  arrive: 0..NL;
  aop: Op;
  ending: EntryOrNone;
  recallDone: boolean;
  pick: EntryOrNone
do
rule "cycle"
  (arrive = 0 -> aop = OP_READ) &
  (arrive != 0 -> (freeEntry() != 0 & issued < BUDGET)) &
  (ending != 0 -> trk[ending].st = T_ACTIVE) &
  (recallDone -> vb.st = V_RECALL) &
  (pick != 0 -> trk[pick].st = T_NEED) &
  (pick = 0 -> forall t: Entry do trk[t].st != T_NEED end)
==>
var
  dec: Stage;
  row: Row;
  vbhit: boolean;
  x: Line;
  t: Entry;
  freed: boolean;
  freedLine: Line;
  newvictim: boolean;
  vline: Line;
  nt: EntryOrNone;
  hit: boolean;
  nextins: Insert;
  next4: Stage;
  next5: Stage;
  oldvb: Slot;
  wasParked: array [Entry] of boolean;
  oldHead: EntryOrNone;
begin
  oldvb := vb;
  for u: Entry do
    wasParked[u] := trk[u].st = T_PARK;
  end;
  oldHead := 0;
  if fifo.cnt > 0 then
    if trk[fifo.e[0]].st = T_ALLOC then
      oldHead := fifo.e[0];
    endif;
  endif;
  undefine freedLine;
  undefine vline;
  freed := false;
  newvictim := false;

  -- Victim tracker finishes its recall at the end of this cycle
  if recallDone then
    freed := true;
    freedLine := vb.line;
  endif;

  -- Cycle 5: merge the forwarded decision and decide
  if c5.valid then
    dec := c5;
    t := dec.trk;
    x := trk[t].line;
    row := dec.row;
    vbhit := dec.vbhit;
    if last.valid then
      row := last.row;
      if FIX_FORWARD_VICTIM & last.victim & last.vline = x then
        vbhit := true;
      endif;
    endif;

    -- The slot must still hold the line, and not be freed in this cycle
    if vbhit & FIX_PARK_CHECK then
      if oldvb.st = V_FREE | oldvb.line != x | freed then
        vbhit := false;
        trk[t].st := T_NEED;
      endif;
    endif;

    undefine last;
    last.valid := true;
    last.victim := false;

    if trk[t].st = T_NEED then
      -- Replay: nothing decided, the row is unchanged
      last.row := row;
    elsif vbhit then
      trk[t].st := T_PARK;
      last.row := row;
    else
      hit := row.valid & row.line = x;
      if vb.st != V_FREE & vb.line = x then
        error "lookup missed a line in the victim buffer";
      endif;
      if trk[t].op = OP_DROP then
        if hit then
          undefine row;
          row.valid := false;
        endif;
        tracked[x] := false;
        trk[t].st := T_ACTIVE;
        if inFifo(t) then
          error "a dropping request in the allocation FIFO";
        endif;
      elsif hit | !row.valid then
        row.valid := true;
        row.line := x;
        tracked[x] := true;
        trk[t].st := T_ACTIVE;
        if inFifo(t) then
          -- The head needed no slot after all, so hand the reservation on
          if fifo.e[0] != t then
            error "allocation FIFO served out of order";
          endif;
          fifoPop();
          undefine trk[t].frees;
          undefine trk[t].limit;
        endif;
      else
        -- Allocation that makes a victim
        if vb.st = V_FREE & !(freed) &
           (fifo.cnt = 0 | (FIX_RESERVE & fifo.e[0] = t) | !FIX_RESERVE) then
          if FIX_RESERVE & fifo.cnt > 0 & fifo.e[0] != t then
            error "reserved slot taken by another allocation";
          endif;
          if inFifo(t) then
            if fifo.e[0] != t then
              error "allocation FIFO served out of order";
            endif;
            fifoPop();
          endif;
          newvictim := true;
          vline := row.line;
          vb.st := V_FIND;
          vb.line := row.line;
          undefine vb.waitfor;
          row.line := x;
          tracked[x] := true;
          trk[t].st := T_ACTIVE;
          undefine trk[t].frees;
          undefine trk[t].limit;
          last.victim := true;
          last.vline := vline;
        else
          trk[t].st := T_ALLOC;
          if !inFifo(t) then
            fifoPush(t);
            trk[t].frees := 0;
            trk[t].limit := fifo.cnt;
          endif;
        endif;
      endif;
      last.row := row;
    endif;
    ram := last.row;
  else
    undefine last;
    last.valid := false;
  endif;

  -- Victim slot frees at the end of the cycle, after the decision saw it
  if freed then
    undefine vb;
    vb.st := V_FREE;
    tracked[freedLine] := false;
  endif;

  -- Cycle 4: compare the row and the victim buffer as they stood
  undefine next5;
  next5.valid := false;
  if c4.valid then
    next5 := c4;
    next5.vbhit := oldvb.st != V_FREE & oldvb.line = trk[c4.trk].line;
  endif;

  -- Cycle 3: read the row, with this cycle's write bypassed
  undefine next4;
  next4.valid := false;
  if pick != 0 then
    trk[pick].st := T_PIPE;
    next4.valid := true;
    next4.trk := pick;
    next4.row := ram;
    undefine next4.vbhit;
  endif;

  c5 := next5;
  c4 := next4;

  -- Cycle 2: allocate an entry and search the CAM
  undefine nextins;
  nextins.valid := false;
  if arrive != 0 then
    nt := freeEntry();
    issued := issued + 1;
    undefine trk[nt];
    trk[nt].line := arrive;
    trk[nt].op := aop;
    trk[nt].cam := false;
    hit := false;
    for u: Entry do
      if trk[u].cam & trk[u].st != T_FREE & trk[u].line = arrive then
        hit := true;
      endif;
    end;
    if FIX_INSERT_BYPASS & previns.valid & previns.line = arrive then
      hit := true;
    endif;
    if hit then
      trk[nt].st := T_WAIT;
    else
      if lists[arrive].cnt > 0 then
        error "line has two heads";
      endif;
      trk[nt].st := T_NEED;
    endif;
    listPush(arrive, nt);
    nextins.valid := true;
    nextins.line := arrive;
    nextins.trk := nt;
  endif;

  -- The CAM sees an entry from the cycle after its insertion
  if previns.valid then
    trk[previns.trk].cam := true;
  endif;
  previns := nextins;

  -- A transaction ends and its successor becomes the head
  if ending != 0 then
    x := trk[ending].line;
    if lists[x].cnt = 0 | lists[x].e[0] != ending then
      error "ending transaction is not its line's head";
    endif;
    listPop(x);
    if previns.valid & previns.trk = ending then
      previns.valid := false;
    endif;
    clearEntry(ending);
    if lists[x].cnt > 0 then
      if trk[lists[x].e[0]].st != T_WAIT then
        error "successor was already a head";
      endif;
      trk[lists[x].e[0]].st := T_NEED;
    endif;
  endif;

  -- Victim tracker: find the line's decided transaction, wait, recall
  switch oldvb.st
  case V_FIND:
    if vb.st = V_FIND then
      vb.st := V_RECALL;
      for u: Entry do
        if trk[u].st = T_ACTIVE & trk[u].line = vb.line then
          if vb.st = V_WAIT then
            error "two decided transactions on the victim line";
          endif;
          vb.st := V_WAIT;
          vb.waitfor := u;
        endif;
      end;
    endif;
  case V_WAIT:
    if vb.st = V_WAIT then
      if trk[vb.waitfor].st != T_ACTIVE | trk[vb.waitfor].line != vb.line then
        vb.st := V_RECALL;
        undefine vb.waitfor;
      endif;
    endif;
  endswitch;

  -- Wake the request parked on a freed slot, and the FIFO head, from the
  -- state at the start of the cycle
  if freed then
    for u: Entry do
      if wasParked[u] & trk[u].line = freedLine then
        trk[u].st := T_NEED;
      endif;
    end;
    for i: 0..FIFO_D-1 do
      if i < fifo.cnt then
        if trk[fifo.e[i]].frees < FIFO_D then
          trk[fifo.e[i]].frees := trk[fifo.e[i]].frees + 1;
        endif;
      endif;
    end;
    if oldHead != 0 then
      if trk[oldHead].st = T_ALLOC then
        trk[oldHead].st := T_NEED;
      endif;
    endif;
  endif;
  if FIX_LEVEL_WAKE & oldvb.st = V_FREE & oldHead != 0 then
    if trk[oldHead].st = T_ALLOC then
      trk[oldHead].st := T_NEED;
    endif;
  endif;
end;
end;

-- Properties

invariant "no line has two heads"
  forall x: Line do
    forall u: Entry do
      forall w: Entry do
        (u != w & trk[u].st != T_FREE & trk[w].st != T_FREE &
         trk[u].line = x & trk[w].line = x &
         trk[u].st != T_WAIT & trk[w].st != T_WAIT) -> false
      end
    end
  end;

invariant "filter includes every tracked line"
  forall x: Line do
    tracked[x] -> ((ram.valid & ram.line = x) | (vb.st != V_FREE & vb.line = x))
  end;

invariant "a line is in the row or the victim buffer, not both"
  !(ram.valid & vb.st != V_FREE & ram.line = vb.line);

invariant "no parked request misses its wake-up"
  forall u: Entry do
    trk[u].st = T_PARK -> (vb.st != V_FREE & vb.line = trk[u].line)
  end;

invariant "allocation served within its FIFO position"
  forall u: Entry do
    (trk[u].st = T_ALLOC | (trk[u].st = T_NEED & inFifo(u)) | (trk[u].st = T_PIPE & inFifo(u))) ->
      trk[u].frees <= trk[u].limit
  end;

-- Progress: once the requests run out every entry must come free, or the
-- cycle rule only stutters and the checker reports a deadlock
rule "everything served"
  issued = BUDGET & (forall u: Entry do trk[u].st = T_FREE end) & vb.st = V_FREE &
  !c4.valid & !c5.valid
==>
begin
  rest := !rest;
end;

-- Reachability of the cases the properties are meant for

cover "a victim is made"
  vb.st != V_FREE;

cover "the victim tracker waits for a decided transaction"
  vb.st = V_WAIT;

cover "a request parks on the victim"
  exists u: Entry do trk[u].st = T_PARK end;

cover "two allocations wait for the slot"
  fifo.cnt > 1;

cover "a parked request and an allocation wait together"
  fifo.cnt > 0 & exists u: Entry do trk[u].st = T_PARK end;
