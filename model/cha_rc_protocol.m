-- Region cache pipeline and protocol model

const
  NL: 2;
  NW: 1;
  NM: 2;
  NWB: 2;
  NQ: 3;
  CREDITS: 1;
  QD: 2;
  BUDGET: 4;
  STORES: 1;
  ERRORS: false;

  -- Hold a request, replay or recall in S1 while its line is a victim in S2
  -- or S3, not yet in the writeback table
  FIX_VICTIM_WAIT: true;
  -- Forward a fill's tag write to the operation one behind it
  FIX_TAG_BYPASS: true;
  -- Hold an operation in S1 when it would use in S2 a macro that S2 writes in S3
  FIX_MACRO_STALL: true;
  -- Keep a filled entry in the line CAM until its waiters have replayed
  FIX_REPLAY_STATE: true;
  -- Let a fill complete a second load only with the response register empty
  -- and no such fill in S1 to S3
  FIX_SECOND_LIMIT: true;
  -- Send a read-own only once the entry holds its writeback reservation
  FIX_RESERVE_SEND: true;
  -- Hold a recall at S0 while its line has a filled entry, and pick that fill
  FIX_RECALL_BLOCK: true;
  -- Answer a recall of an unsent writeback with its data and cancel it
  FIX_UNSENT_ANSWER: true;
  -- Apply a writeback entry's free to a miss entry allocated in that cycle
  FIX_FREE_SAME_CYCLE: true;
  -- Keep a miss entry until its acknowledge has left
  FIX_ACK_HOLD: true;
  -- Let fills and recalls take turns when both wait
  FIX_TURNS: true;

type
  Line: 1..NL;
  LineOrNone: 0..NL;
  Way: 0..NW-1;
  Version: 0..STORES;
  Tag: 1..NQ;
  TagOrNone: 0..NQ;
  MissIdx: 1..NM;
  MissOrNone: 0..NM;
  WbIdx: 1..NWB;
  WbOrNone: 0..NWB;
  Serial: 0..BUDGET-1;

  ReqOp: enum {LOAD, STORE_FULL, STORE_PART};

  -- Request: in the pipeline, waiting in an entry's list, picked from that
  -- list for a replay or error op, parked, or picked as the parked retry
  ReqState: enum {R_FREE, R_PIPE, R_WAIT, R_LISTED_PIPE, R_PARK, R_RETRY};

  Request: record
    st: ReqState;
    op: ReqOp;
    line: Line;
    serial: Serial;
    entry: MissIdx;
  end;

  -- Miss entry: waiting for its reservation, the writeback table and the
  -- send, sent, both beats in, fill picked, installed with waiters replaying,
  -- ended by an error answer, and done with its acknowledge still to leave
  MissState: enum {M_FREE, M_MISS, M_SENT, M_FILLED, M_PIPE, M_REPLAY, M_ERROR, M_DONE};

  Miss: record
    st: MissState;
    line: Line;
    reserved: boolean;
    wbheld: boolean;
    ackpend: boolean;
    fill: Version;
  end;

  -- Writeback entry: queued, sent, sending data, recalled after the send,
  -- cancelled by a recall
  WbState: enum {W_FREE, W_UNSENT, W_SENT, W_DATA, W_RECALLED, W_CANCEL};

  Writeback: record
    st: WbState;
    line: Line;
    dirty: boolean;
    data: Version;
  end;

  Kind: enum {K_REQ, K_RETRY, K_REPLAY, K_ERROR, K_FILL, K_RECALL};
  Action: enum {A_NONE, A_ERROR, A_LOAD, A_STORE_FULL, A_STORE_PART, A_FILL, A_FILL_VICTIM,
                A_RECALL_DATA, A_RECALL_NODATA, A_RECALL_WB};

  Operation: record
    valid: boolean;
    kind: Kind;
    line: Line;
    req: Tag;
    second: boolean;
    req2: Tag;
    entry: MissIdx;
    reservation: boolean;
    action: Action;
    way: Way;
    data: Version;
    victimLine: Line;
    victimDirty: boolean;
    victimData: Version;
    wb: WbIdx;
    withData: boolean;
    stale: boolean;
    staleTag: LineOrNone;
  end;

  ReqKind: enum {Q_READ_OWN, Q_WRITEBACK, Q_EVICT};

  ReqMsg: record
    kind: ReqKind;
    line: Line;
    entry: MissIdx;
    wb: WbIdx;
  end;

  GrantMsg: record
    entry: MissIdx;
    line: Line;
    data: Version;
    failed: boolean;
  end;

  CompMsg: record
    wb: WbIdx;
    datareq: boolean;
  end;

  UpKind: enum {U_ACK, U_SNP_ACK, U_SNP_ACK_DATA, U_WB_DATA};

  UpMsg: record
    kind: UpKind;
    line: Line;
    data: Version;
  end;

  Answer: record
    line: Line;
    withData: boolean;
    data: Version;
  end;

  Response: record
    req: Tag;
    data: Version;
    failed: boolean;
  end;

  PickKind: enum {P_STALL, P_FILL, P_RECALL, P_REPLAY, P_RETRY, P_NEW};

  HomeState: enum {H_IDLE, H_GRANT, H_RECALL, H_WB_DATA};

  Pending: record
    valid: boolean;
    msg: ReqMsg;
  end;

var
  -- Cache arrays and flops
  tags: array [Way] of LineOrNone;
  valid: array [Way] of boolean;
  dirty: array [Way] of boolean;
  macro: array [Way] of Version;
  plru: Way;

  -- Pipeline registers
  s1: Operation;
  s2: Operation;
  s3: Operation;
  turn: boolean;
  fillsAhead: 0..2;
  held: boolean;
  heldRsp: Response;

  -- Tables
  reqs: array [Tag] of Request;
  miss: array [MissIdx] of Miss;
  wbs: array [WbIdx] of Writeback;
  reserved: 0..NWB;
  answers: array [0..QD-1] of Answer;
  answerCount: 0..QD;
  credit: 0..CREDITS;
  nextTable: boolean;

  -- Channels, home to cache
  recalls: array [0..NL-1] of Line;
  recallCount: 0..NL;
  grants: array [0..QD-1] of GrantMsg;
  grantCount: 0..QD;
  comps: array [0..QD-1] of CompMsg;
  compCount: 0..QD;

  -- Channels, cache to home
  reqch: array [0..CREDITS-1] of ReqMsg;
  reqCount: 0..CREDITS;
  up: array [0..QD-1] of UpMsg;
  upCount: 0..QD;

  -- Home
  home: array [Line] of HomeState;
  owner: array [Line] of boolean;
  memory: array [Line] of Version;
  pend: array [Line] of Pending;

  -- Accelerator and shadow
  issued: 0..BUDGET;
  stores: 0..STORES;
  decided: array [Line] of Version;
  done: array [Line] of Version;
  rest: boolean;

-- Channel queues

procedure pushRecall(x: Line);
begin
  if recallCount = NL then error "recall queue overflow"; endif;
  recalls[recallCount] := x;
  recallCount := recallCount + 1;
end;

procedure popRecall();
begin
  for i: 0..NL-1 do
    if i + 1 < recallCount then recalls[i] := recalls[i + 1]; endif;
  end;
  recallCount := recallCount - 1;
  undefine recalls[recallCount];
end;

procedure popGrant();
begin
  for i: 0..QD-1 do
    if i + 1 < grantCount then grants[i] := grants[i + 1]; endif;
  end;
  grantCount := grantCount - 1;
  undefine grants[grantCount];
end;

procedure popComp();
begin
  for i: 0..QD-1 do
    if i + 1 < compCount then comps[i] := comps[i + 1]; endif;
  end;
  compCount := compCount - 1;
  undefine comps[compCount];
end;

procedure popReq();
begin
  for i: 0..CREDITS-1 do
    if i + 1 < reqCount then reqch[i] := reqch[i + 1]; endif;
  end;
  reqCount := reqCount - 1;
  undefine reqch[reqCount];
end;

procedure pushUp(k: UpKind; x: Line; d: Version);
begin
  if upCount = QD then error "outbound channel overflow"; endif;
  undefine up[upCount];
  up[upCount].kind := k;
  up[upCount].line := x;
  if k = U_SNP_ACK_DATA | k = U_WB_DATA then
    up[upCount].data := d;
  endif;
  upCount := upCount + 1;
end;

procedure popUp();
begin
  for i: 0..QD-1 do
    if i + 1 < upCount then up[i] := up[i + 1]; endif;
  end;
  upCount := upCount - 1;
  undefine up[upCount];
end;

procedure popAnswer();
begin
  for i: 0..QD-1 do
    if i + 1 < answerCount then answers[i] := answers[i + 1]; endif;
  end;
  answerCount := answerCount - 1;
  undefine answers[answerCount];
end;

-- Table helpers

procedure clearOp(var o: Operation);
begin
  undefine o;
  o.valid := false;
end;

procedure freeReq(t: Tag);
begin
  undefine reqs[t];
  reqs[t].st := R_FREE;
end;

procedure freeMiss(m: MissIdx);
begin
  undefine miss[m];
  miss[m].st := M_FREE;
end;

procedure freeWb(e: WbIdx);
begin
  undefine wbs[e];
  wbs[e].st := W_FREE;
end;

function inMissCam(m: MissIdx): boolean;
begin
  switch miss[m].st
  case M_MISS, M_SENT, M_FILLED, M_PIPE:
    return true;
  case M_REPLAY:
    return FIX_REPLAY_STATE;
  else
    return false;
  endswitch;
end;

-- Entry states in which the line is not yet installed
function waitsForLine(m: MissIdx): boolean;
begin
  return miss[m].st = M_MISS | miss[m].st = M_SENT | miss[m].st = M_FILLED |
         miss[m].st = M_PIPE;
end;

function missCam(x: Line): MissOrNone;
begin
  for m: MissIdx do
    if inMissCam(m) then
      if miss[m].line = x then return m; endif;
    endif;
  end;
  return 0;
end;

function wbCam(x: Line): WbOrNone;
begin
  for e: WbIdx do
    if wbs[e].st != W_FREE then
      if wbs[e].line = x then return e; endif;
    endif;
  end;
  return 0;
end;

function freeMissEntry(): MissOrNone;
begin
  for m: MissIdx do
    if miss[m].st = M_FREE then return m; endif;
  end;
  return 0;
end;

function freeWbCount(): 0..NWB;
var n: 0..NWB;
begin
  n := 0;
  for e: WbIdx do
    if wbs[e].st = W_FREE then n := n + 1; endif;
  end;
  return n;
end;

function freeWbEntry(): WbOrNone;
begin
  for e: WbIdx do
    if wbs[e].st = W_FREE then return e; endif;
  end;
  return 0;
end;

function freeTag(): TagOrNone;
begin
  for t: Tag do
    if reqs[t].st = R_FREE then return t; endif;
  end;
  return 0;
end;

function listed(t: Tag): boolean;
begin
  return reqs[t].st = R_WAIT | reqs[t].st = R_LISTED_PIPE;
end;

-- Oldest request in entry m's list that is not in the pipeline, after serial
-- floor when after is set
function nextWaiter(m: MissIdx; after: boolean; floor: Serial): TagOrNone;
var best: TagOrNone;
begin
  best := 0;
  for t: Tag do
    if reqs[t].st = R_WAIT then
      if reqs[t].entry = m & (!after | reqs[t].serial > floor) then
        if best = 0 then
          best := t;
        elsif reqs[t].serial < reqs[best].serial then
          best := t;
        endif;
      endif;
    endif;
  end;
  return best;
end;

function listEmpty(m: MissIdx): boolean;
begin
  for t: Tag do
    if listed(t) then
      if reqs[t].entry = m then return false; endif;
    endif;
  end;
  return true;
end;

function anyParked(): boolean;
begin
  return exists t: Tag do reqs[t].st = R_PARK | reqs[t].st = R_RETRY end;
end;

function parkedLine(x: Line): boolean;
begin
  return exists t: Tag do
    (reqs[t].st = R_PARK | reqs[t].st = R_RETRY) & reqs[t].line = x
  end;
end;

function oldestParked(): TagOrNone;
var best: TagOrNone;
begin
  best := 0;
  for t: Tag do
    if reqs[t].st = R_PARK then
      if best = 0 then
        best := t;
      elsif reqs[t].serial < reqs[best].serial then
        best := t;
      endif;
    endif;
  end;
  return best;
end;

function retryValid(): boolean;
begin
  return oldestParked() != 0 & freeMissEntry() != 0 &
         !(exists t: Tag do reqs[t].st = R_RETRY end);
end;

-- Lowest entry that replays or drains its errors and has a waiter to pick
function replayEntry(): MissOrNone;
begin
  for m: MissIdx do
    if miss[m].st = M_REPLAY | miss[m].st = M_ERROR then
      if nextWaiter(m, false, 0) != 0 then return m; endif;
    endif;
  end;
  return 0;
end;

-- Entry whose grant is in and whose fill has not been picked, for line x
function filledEntry(x: Line): MissOrNone;
begin
  for m: MissIdx do
    if miss[m].st = M_FILLED then
      if miss[m].line = x then return m; endif;
    endif;
  end;
  return 0;
end;

function lowestFilled(): MissOrNone;
begin
  for m: MissIdx do
    if miss[m].st = M_FILLED then return m; endif;
  end;
  return 0;
end;

function recallBlocked(): boolean;
begin
  if recallCount = 0 | !FIX_RECALL_BLOCK then return false; endif;
  return filledEntry(recalls[0]) != 0;
end;

function lineHit(x: Line; o: Operation): 0..NW;
var tg: LineOrNone;
begin
  for w: Way do
    tg := tags[w];
    if o.stale then
      if w = o.way then tg := o.staleTag; endif;
    endif;
    if valid[w] & tg = x then return w + 1; endif;
  end;
  return 0;
end;

function arrayHolds(x: Line): boolean;
begin
  for w: Way do
    if valid[w] & tags[w] = x then return true; endif;
  end;
  return false;
end;

-- Victim way: an invalid way first, otherwise pseudo-LRU
function fillWay(): Way;
begin
  for u: Way do
    if !valid[u] then return u; endif;
  end;
  return plru;
end;

-- S1 stall

-- Way whose macro the operation in S1 would use in S2, plus one
function useInS2(): 0..NW;
var w: 0..NW;
begin
  if !s1.valid then return 0; endif;
  switch s1.kind
  case K_REQ, K_RETRY:
    if s1.kind = K_REQ & parkedLine(s1.line) then return 0; endif;
    if missCam(s1.line) != 0 then return 0; endif;
    return lineHit(s1.line, s1);
  case K_REPLAY:
    if miss[s1.entry].st != M_REPLAY then return 0; endif;
    return lineHit(s1.line, s1);
  case K_FILL:
    return fillWay() + 1;
  case K_RECALL:
    w := lineHit(s1.line, s1);
    if w != 0 then
      if dirty[w - 1] then return w; endif;
    endif;
    return 0;
  else
    return 0;
  endswitch;
end;

function macroHazard(): boolean;
var w: 0..NW;
begin
  if !s2.valid then return false; endif;
  if s2.action != A_STORE_PART & s2.action != A_FILL_VICTIM then return false; endif;
  w := useInS2();
  return w != 0 & w - 1 = s2.way;
end;

function victimConflict(): boolean;
begin
  if !s1.valid then return false; endif;
  if s1.kind = K_FILL | s1.kind = K_ERROR then return false; endif;
  return (s2.valid & s2.action = A_FILL_VICTIM & s2.victimLine = s1.line) |
         (s3.valid & s3.action = A_FILL_VICTIM & s3.victimLine = s1.line);
end;

function s1Stall(): boolean;
begin
  return (FIX_MACRO_STALL & macroHazard()) | (FIX_VICTIM_WAIT & victimConflict());
end;

-- Pick stage

function fillFirst(): boolean;
var recallOk: boolean;
begin
  recallOk := recallCount > 0 & !recallBlocked();
  return lowestFilled() != 0 & (recallBlocked() | !recallOk | !turn | !FIX_TURNS);
end;

function pickKind(): PickKind;
begin
  if s1Stall() then return P_STALL; endif;
  if fillFirst() then return P_FILL; endif;
  if recallCount > 0 & !recallBlocked() then return P_RECALL; endif;
  if replayEntry() != 0 then return P_REPLAY; endif;
  if retryValid() then return P_RETRY; endif;
  return P_NEW;
end;

-- A fill may complete its second waiter when that one is a load
function secondLoad(m: MissIdx): boolean;
var t: TagOrNone;
var u: TagOrNone;
begin
  t := nextWaiter(m, false, 0);
  if t = 0 then return false; endif;
  u := nextWaiter(m, true, reqs[t].serial);
  if u = 0 then return false; endif;
  return reqs[u].op = LOAD;
end;

function secondAllowed(): boolean;
begin
  if !FIX_SECOND_LIMIT then return true; endif;
  return !held & !(s1.valid & s1.second) & !(s2.valid & s2.second) &
         !(s3.valid & s3.second);
end;

-- Responses to the accelerator

procedure respond(t: Tag; value: Version; failed: boolean);
var x: Line;
begin
  if reqs[t].st != R_PIPE then
    error "response to a request that is not in the pipeline";
  endif;
  x := reqs[t].line;
  for u: Tag do
    if u != t & reqs[u].st != R_FREE then
      if reqs[u].line = x & reqs[u].serial < reqs[t].serial then
        error "requests to a line complete out of order";
      endif;
    endif;
  end;
  if failed then
  elsif reqs[t].op = LOAD then
    if value != done[x] then
      error "load returned stale data";
    endif;
  else
    done[x] := value;
  endif;
  freeReq(t);
end;

-- A filled entry whose list is empty frees, or waits for its acknowledge
procedure finishEntry(m: MissIdx);
begin
  if miss[m].ackpend & FIX_ACK_HOLD then
    miss[m].st := M_DONE;
  else
    freeMiss(m);
  endif;
end;

startstate
begin
  for w: Way do
    tags[w] := 0;
    valid[w] := false;
    dirty[w] := false;
    macro[w] := 0;
  end;
  plru := 0;
  clearOp(s1);
  clearOp(s2);
  clearOp(s3);
  turn := false;
  fillsAhead := 0;
  held := false;
  undefine heldRsp;
  for t: Tag do freeReq(t); end;
  for m: MissIdx do freeMiss(m); end;
  for e: WbIdx do freeWb(e); end;
  reserved := 0;
  undefine answers;
  answerCount := 0;
  credit := CREDITS;
  nextTable := false;
  undefine recalls;
  recallCount := 0;
  undefine grants;
  grantCount := 0;
  undefine comps;
  compCount := 0;
  undefine reqch;
  reqCount := 0;
  undefine up;
  upCount := 0;
  for x: Line do
    home[x] := H_IDLE;
    owner[x] := false;
    memory[x] := 0;
    undefine pend[x];
    pend[x].valid := false;
    decided[x] := 0;
    done[x] := 0;
  end;
  issued := 0;
  stores := 0;
  rest := false;
end;

-- One cache clock cycle. The parameters give the request at the head of the
-- crossing FIFO, taken only when the pick stage chooses a new request.
ruleset
  newLine: LineOrNone;
  newOp: ReqOp
do
rule "cycle"
  (newLine = 0 -> newOp = LOAD) &
  (newLine != 0 -> (pickKind() = P_NEW & freeTag() != 0 & issued < BUDGET &
                    (newOp != LOAD -> stores < STORES)))
==>
var
  pick: PickKind;
  stall: boolean;
  reserveOk: boolean;
  mayTakeSecond: boolean;
  next1: Operation;
  next2: Operation;
  o: Operation;
  t: TagOrNone;
  u2: TagOrNone;
  m: MissOrNone;
  e: WbOrNone;
  w: 0..NW;
  x: Line;
  freedLines: array [Line] of boolean;
  allocated: MissOrNone;
  fillBypass: boolean;
  fillWayNow: Way;
  oldTag: LineOrNone;
  wantMiss: MissOrNone;
  wantWb: WbOrNone;
  first: boolean;
  firstRsp: Response;
  second: boolean;
  secondRsp: Response;
  blocked: boolean;
  done1: boolean;
  pickEntry: MissOrNone;
  pickTag: TagOrNone;
  pickSecond: boolean;
  pickError: boolean;
begin
  -- Sample the registered state that S0 and the tables decide on
  pick := pickKind();
  stall := pick = P_STALL;
  reserveOk := freeWbCount() > reserved;
  mayTakeSecond := secondAllowed();
  blocked := recallBlocked();
  pickEntry := 0;
  pickTag := 0;
  pickSecond := false;
  pickError := false;
  if pick = P_FILL then
    if blocked then
      pickEntry := filledEntry(recalls[0]);
    else
      pickEntry := lowestFilled();
    endif;
    pickSecond := secondLoad(pickEntry) & mayTakeSecond;
  elsif pick = P_REPLAY then
    pickEntry := replayEntry();
    pickTag := nextWaiter(pickEntry, false, 0);
    pickError := miss[pickEntry].st = M_ERROR;
  elsif pick = P_RETRY then
    pickTag := oldestParked();
  endif;
  for y: Line do freedLines[y] := false; end;
  allocated := 0;
  fillBypass := false;
  undefine fillWayNow;
  undefine oldTag;
  clearOp(next1);
  clearOp(next2);
  first := false;
  second := false;
  undefine firstRsp;
  undefine secondRsp;

  -- Send one request to the home, alternating between the tables. A writeback
  -- sent in the cycle a recall finds it counts as sent.
  wantMiss := 0;
  for u: MissIdx do
    if wantMiss = 0 & miss[u].st = M_MISS then
      if !miss[u].wbheld & !miss[u].ackpend & (miss[u].reserved | !FIX_RESERVE_SEND) then
        wantMiss := u;
      endif;
    endif;
  end;
  wantWb := 0;
  for u: WbIdx do
    if wantWb = 0 & wbs[u].st = W_UNSENT then wantWb := u; endif;
  end;
  if credit > 0 & (wantMiss != 0 | wantWb != 0) then
    if reqCount = CREDITS then error "request sent without a credit"; endif;
    undefine reqch[reqCount];
    if wantMiss != 0 & (wantWb = 0 | !nextTable) then
      x := miss[wantMiss].line;
      if arrayHolds(x) then error "read-own for a line the cache holds"; endif;
      if wbCam(x) != 0 then error "read-own for a line with a writeback entry"; endif;
      reqch[reqCount].kind := Q_READ_OWN;
      reqch[reqCount].line := x;
      reqch[reqCount].entry := wantMiss;
      miss[wantMiss].st := M_SENT;
      nextTable := true;
    else
      if wbs[wantWb].dirty then
        reqch[reqCount].kind := Q_WRITEBACK;
      else
        reqch[reqCount].kind := Q_EVICT;
      endif;
      reqch[reqCount].line := wbs[wantWb].line;
      reqch[reqCount].wb := wantWb;
      wbs[wantWb].st := W_SENT;
      nextTable := false;
    endif;
    reqCount := reqCount + 1;
    credit := credit - 1;
  endif;

  -- S1: compare, decide, update line state and pseudo-LRU
  if s1.valid & !stall then
    o := s1;
    x := o.line;
    o.action := A_NONE;
    switch o.kind
    case K_REQ, K_RETRY:
      t := o.req;
      m := missCam(x);
      w := lineHit(x, o);
      if o.kind = K_REQ & parkedLine(x) then
        -- Park behind a parked request of the line
        reqs[t].st := R_PARK;
      elsif m != 0 then
        -- Join the line's miss entry behind its waiters
        for u: Tag do
          if listed(u) then
            if reqs[u].entry = m & reqs[u].serial > reqs[t].serial then
              error "request joins a miss entry ahead of a newer one";
            endif;
          endif;
        end;
        reqs[t].st := R_WAIT;
        reqs[t].entry := m;
      elsif w != 0 then
        o.way := w - 1;
        if NW = 2 then plru := 1 - o.way; endif;
        if reqs[t].op = LOAD then
          o.action := A_LOAD;
        else
          decided[x] := decided[x] + 1;
          o.data := decided[x];
          dirty[o.way] := true;
          if reqs[t].op = STORE_FULL then
            o.action := A_STORE_FULL;
          else
            o.action := A_STORE_PART;
          endif;
        endif;
        reqs[t].st := R_PIPE;
      elsif freeMissEntry() != 0 & (o.kind = K_RETRY | !anyParked()) then
        -- Allocate a miss entry; its reservation may come later
        m := freeMissEntry();
        undefine miss[m];
        miss[m].st := M_MISS;
        miss[m].line := x;
        miss[m].reserved := false;
        miss[m].wbheld := wbCam(x) != 0;
        miss[m].ackpend := false;
        reqs[t].st := R_WAIT;
        reqs[t].entry := m;
        allocated := m;
      else
        -- A retry that finds no entry stays at the head of the parked list
        reqs[t].st := R_PARK;
      endif;

    case K_REPLAY:
      t := o.req;
      m := o.entry;
      w := lineHit(x, o);
      if miss[m].st != M_REPLAY then
        -- The entry has missed again, so the replay stays in its list
        reqs[t].st := R_WAIT;
      elsif w != 0 then
        o.way := w - 1;
        if NW = 2 then plru := 1 - o.way; endif;
        if reqs[t].op = LOAD then
          o.action := A_LOAD;
        else
          decided[x] := decided[x] + 1;
          o.data := decided[x];
          dirty[o.way] := true;
          if reqs[t].op = STORE_FULL then
            o.action := A_STORE_FULL;
          else
            o.action := A_STORE_PART;
          endif;
        endif;
        reqs[t].st := R_PIPE;
        undefine reqs[t].entry;
        if listEmpty(m) then finishEntry(m); endif;
      else
        -- Missed again: the entry goes back to a miss with this replay at its head
        miss[m].st := M_MISS;
        miss[m].reserved := false;
        miss[m].wbheld := wbCam(x) != 0;
        reqs[t].st := R_WAIT;
        allocated := m;
      endif;

    case K_ERROR:
      t := o.req;
      m := o.entry;
      o.action := A_ERROR;
      reqs[t].st := R_PIPE;
      undefine reqs[t].entry;
      if listEmpty(m) then freeMiss(m); endif;

    case K_FILL:
      m := o.entry;
      if miss[m].st != M_PIPE then error "fill of an entry that is not picked"; endif;
      o.way := fillWay();
      if NW = 2 then plru := 1 - o.way; endif;
      o.reservation := miss[m].reserved;
      miss[m].reserved := false;
      if valid[o.way] then
        o.action := A_FILL_VICTIM;
        o.victimLine := tags[o.way];
        o.victimDirty := dirty[o.way];
      else
        o.action := A_FILL;
      endif;
      fillBypass := true;
      fillWayNow := o.way;
      oldTag := tags[o.way];
      tags[o.way] := x;
      valid[o.way] := true;
      dirty[o.way] := false;
      o.data := miss[m].fill;

      -- Complete the oldest waiter, and the next one when S0 allowed it
      t := nextWaiter(m, false, 0);
      if t = 0 then error "fill with no waiting request"; endif;
      o.req := t;
      reqs[t].st := R_PIPE;
      undefine reqs[t].entry;
      if reqs[t].op != LOAD then
        decided[x] := decided[x] + 1;
        o.data := decided[x];
        dirty[o.way] := true;
      endif;
      if o.second then
        u2 := nextWaiter(m, true, reqs[t].serial);
        if u2 = 0 then error "second completion without a waiter"; endif;
        if reqs[u2].op != LOAD then error "second completion of a store"; endif;
        o.req2 := u2;
        reqs[u2].st := R_PIPE;
        undefine reqs[u2].entry;
      endif;
      if listEmpty(m) then
        finishEntry(m);
      else
        miss[m].st := M_REPLAY;
      endif;

    case K_RECALL:
      e := wbCam(x);
      m := missCam(x);
      w := lineHit(x, o);
      if w != 0 then
        o.way := w - 1;
        o.withData := dirty[o.way];
        if dirty[o.way] then
          o.action := A_RECALL_DATA;
        else
          o.action := A_RECALL_NODATA;
        endif;
        valid[o.way] := false;
        dirty[o.way] := false;
      elsif e != 0 then
        switch wbs[e].st
        case W_UNSENT:
          if FIX_UNSENT_ANSWER then
            o.action := A_RECALL_WB;
            o.withData := wbs[e].dirty;
            o.wb := e;
            wbs[e].st := W_CANCEL;
          else
            o.action := A_RECALL_NODATA;
            o.withData := false;
          endif;
        case W_SENT:
          o.action := A_RECALL_WB;
          o.withData := wbs[e].dirty;
          o.wb := e;
          wbs[e].st := W_RECALLED;
        else
          error "recall meets a writeback entry the home has already answered";
        endswitch;
      elsif m != 0 then
        if miss[m].st = M_FILLED & !FIX_RECALL_BLOCK then
          -- Without the hold the line is not held yet and is answered so
          o.action := A_RECALL_NODATA;
          o.withData := false;
        elsif miss[m].st = M_FILLED then
          error "recall passes a filled miss entry";
        else
          error "recall of a line whose grant was not acknowledged";
        endif;
      else
        o.action := A_RECALL_NODATA;
        o.withData := false;
      endif;
    endswitch;
    if o.action != A_NONE then next2 := o; endif;
  endif;

  -- S1 holds its operation, and S0 picks nothing
  if stall then next1 := s1; endif;

  -- S2: data access
  if s2.valid then
    o := s2;
    switch o.action
    case A_LOAD:
      o.data := macro[o.way];
    case A_STORE_FULL:
      macro[o.way] := o.data;
    case A_FILL:
      macro[o.way] := o.data;
    case A_FILL_VICTIM:
      o.victimData := macro[o.way];
    case A_RECALL_DATA:
      o.data := macro[o.way];
    else
    endswitch;
    s2 := o;
  endif;

  -- S3: merge and fill writes, responses, recall answers and victims
  if s3.valid then
    o := s3;
    switch o.action
    case A_ERROR:
      first := true;
      firstRsp.req := o.req;
      firstRsp.data := 0;
      firstRsp.failed := true;
    case A_LOAD, A_STORE_FULL, A_STORE_PART:
      if o.action = A_STORE_PART then macro[o.way] := o.data; endif;
      first := true;
      firstRsp.req := o.req;
      firstRsp.data := o.data;
      firstRsp.failed := false;
    case A_FILL, A_FILL_VICTIM:
      -- The victim takes its reservation and a free entry, or the
      -- reservation is given back
      if o.action = A_FILL_VICTIM then
        macro[o.way] := o.data;
        e := freeWbEntry();
        if e = 0 | !o.reservation | reserved = 0 then
          error "victim without a reserved writeback entry";
        endif;
        undefine wbs[e];
        wbs[e].st := W_UNSENT;
        wbs[e].line := o.victimLine;
        wbs[e].dirty := o.victimDirty;
        wbs[e].data := o.victimData;
        reserved := reserved - 1;
      elsif o.reservation then
        reserved := reserved - 1;
      endif;
      first := true;
      firstRsp.req := o.req;
      firstRsp.data := o.data;
      firstRsp.failed := false;
      if o.second then
        second := true;
        secondRsp.req := o.req2;
        secondRsp.data := o.data;
        secondRsp.failed := false;
      endif;
    case A_RECALL_DATA, A_RECALL_NODATA, A_RECALL_WB:
      if answerCount = QD then error "answer buffer overflow"; endif;
      undefine answers[answerCount];
      answers[answerCount].line := o.line;
      answers[answerCount].withData := o.withData;
      if o.action = A_RECALL_WB then
        e := o.wb;
        if o.withData then answers[answerCount].data := wbs[e].data; endif;
        if wbs[e].st = W_CANCEL then
          freeWb(e);
          freedLines[o.line] := true;
        endif;
      elsif o.withData then
        answers[answerCount].data := o.data;
      endif;
      answerCount := answerCount + 1;
    else
    endswitch;
  endif;

  -- One response a cycle; the register holds the one that cannot leave yet
  if held then
    respond(heldRsp.req, heldRsp.data, heldRsp.failed);
    if first then
      if second then error "response register overflow"; endif;
      heldRsp := firstRsp;
    else
      held := false;
      undefine heldRsp;
    endif;
  elsif first then
    respond(firstRsp.req, firstRsp.data, firstRsp.failed);
    if second then
      held := true;
      heldRsp := secondRsp;
    endif;
  endif;

  -- Inbound grant: both beats in the fill buffer, so acknowledge, or end the
  -- entry on an error answer and give its reservation back
  if grantCount > 0 then
    m := grants[0].entry;
    if miss[m].st != M_SENT | miss[m].line != grants[0].line then
      error "grant for a miss entry that did not ask";
    endif;
    if grants[0].failed then
      miss[m].st := M_ERROR;
      if miss[m].reserved then reserved := reserved - 1; endif;
      miss[m].reserved := false;
    else
      miss[m].st := M_FILLED;
      miss[m].fill := grants[0].data;
      miss[m].ackpend := true;
    endif;
    popGrant();
  endif;

  -- Inbound completion or data request for a writeback entry
  if compCount > 0 then
    e := comps[0].wb;
    if comps[0].datareq then
      if wbs[e].st != W_SENT then error "data request for a writeback not waiting"; endif;
      wbs[e].st := W_DATA;
    else
      if wbs[e].st != W_SENT & wbs[e].st != W_RECALLED then
        error "completion for a writeback not waiting";
      endif;
      freedLines[wbs[e].line] := true;
      freeWb(e);
    endif;
    popComp();
  endif;

  -- Outbound answer, acknowledge or writeback data, recall answers first
  if upCount < QD then
    wantMiss := 0;
    for u: MissIdx do
      if wantMiss = 0 & miss[u].st != M_FREE then
        if miss[u].ackpend then wantMiss := u; endif;
      endif;
    end;
    wantWb := 0;
    for u: WbIdx do
      if wantWb = 0 & wbs[u].st = W_DATA then wantWb := u; endif;
    end;
    if answerCount > 0 then
      if answers[0].withData then
        pushUp(U_SNP_ACK_DATA, answers[0].line, answers[0].data);
      else
        pushUp(U_SNP_ACK, answers[0].line, 0);
      endif;
      popAnswer();
    elsif wantMiss != 0 then
      pushUp(U_ACK, miss[wantMiss].line, 0);
      miss[wantMiss].ackpend := false;
      if miss[wantMiss].st = M_DONE then freeMiss(wantMiss); endif;
    elsif wantWb != 0 then
      pushUp(U_WB_DATA, wbs[wantWb].line, wbs[wantWb].data);
      freedLines[wbs[wantWb].line] := true;
      freeWb(wantWb);
    endif;
  endif;

  -- Writeback entries freed in this cycle release the misses of their lines
  for y: Line do
    if freedLines[y] then
      for u: MissIdx do
        if miss[u].st = M_MISS & (FIX_FREE_SAME_CYCLE | u != allocated) then
          if miss[u].line = y then miss[u].wbheld := false; endif;
        endif;
      end;
    endif;
  end;

  -- Reserve for one waiting miss entry a cycle
  if reserveOk then
    done1 := false;
    for u: MissIdx do
      if !done1 & miss[u].st = M_MISS then
        if !miss[u].reserved then
          miss[u].reserved := true;
          reserved := reserved + 1;
          done1 := true;
        endif;
      endif;
    end;
  endif;

  -- S0: pick the next operation
  switch pick
  case P_FILL:
    m := pickEntry;
    if !blocked & recallCount > 0 then
      if fillsAhead < 2 then fillsAhead := fillsAhead + 1; endif;
    endif;
    turn := true;
    miss[m].st := M_PIPE;
    next1.valid := true;
    next1.kind := K_FILL;
    next1.line := miss[m].line;
    next1.entry := m;
    next1.second := pickSecond;
  case P_RECALL:
    turn := false;
    fillsAhead := 0;
    next1.valid := true;
    next1.kind := K_RECALL;
    next1.line := recalls[0];
    next1.second := false;
    popRecall();
  case P_REPLAY:
    m := pickEntry;
    t := pickTag;
    reqs[t].st := R_LISTED_PIPE;
    next1.valid := true;
    if pickError then
      next1.kind := K_ERROR;
    else
      next1.kind := K_REPLAY;
    endif;
    next1.line := reqs[t].line;
    next1.req := t;
    next1.entry := m;
    next1.second := false;
  case P_RETRY:
    t := pickTag;
    reqs[t].st := R_RETRY;
    next1.valid := true;
    next1.kind := K_RETRY;
    next1.line := reqs[t].line;
    next1.req := t;
    next1.second := false;
  case P_NEW:
    if newLine != 0 then
      t := freeTag();
      undefine reqs[t];
      reqs[t].st := R_PIPE;
      reqs[t].op := newOp;
      reqs[t].line := newLine;
      reqs[t].serial := issued;
      issued := issued + 1;
      if newOp != LOAD then stores := stores + 1; endif;
      next1.valid := true;
      next1.kind := K_REQ;
      next1.line := newLine;
      next1.req := t;
      next1.second := false;
    endif;
  else
  endswitch;

  -- The tags read in S0 miss this cycle's fill write unless it is forwarded
  if next1.valid & !stall then
    next1.stale := false;
    if fillBypass & !FIX_TAG_BYPASS then
      next1.stale := true;
      next1.way := fillWayNow;
      next1.staleTag := oldTag;
    endif;
  endif;

  s3 := s2;
  s2 := next2;
  s1 := next1;
end;
end;

-- Home

rule "home takes a request and returns its credit"
  reqCount > 0
==>
var x: Line;
begin
  x := reqch[0].line;
  if pend[x].valid then error "two requests of one line at the home"; endif;
  pend[x].valid := true;
  pend[x].msg := reqch[0];
  popReq();
  if credit = CREDITS then error "credit count overflow"; endif;
  credit := credit + 1;
end;

ruleset x: Line do
rule "home serves a request"
  pend[x].valid & home[x] = H_IDLE & grantCount < QD & compCount < QD
==>
begin
  switch pend[x].msg.kind
  case Q_READ_OWN:
    if owner[x] then error "read-own for a line the cache owns"; endif;
    if memory[x] != done[x] then error "home grants stale data"; endif;
    undefine grants[grantCount];
    grants[grantCount].entry := pend[x].msg.entry;
    grants[grantCount].line := x;
    grants[grantCount].data := memory[x];
    grants[grantCount].failed := false;
    grantCount := grantCount + 1;
    owner[x] := true;
    home[x] := H_GRANT;
  case Q_WRITEBACK:
    undefine comps[compCount];
    comps[compCount].wb := pend[x].msg.wb;
    comps[compCount].datareq := owner[x];
    compCount := compCount + 1;
    if owner[x] then
      owner[x] := false;
      home[x] := H_WB_DATA;
    endif;
  case Q_EVICT:
    if owner[x] & memory[x] != done[x] then error "evict of a dirty line"; endif;
    undefine comps[compCount];
    comps[compCount].wb := pend[x].msg.wb;
    comps[compCount].datareq := false;
    compCount := compCount + 1;
    owner[x] := false;
  endswitch;
  undefine pend[x];
  pend[x].valid := false;
end;

rule "home answers a read-own with an error"
  ERRORS & pend[x].valid & grantCount < QD & pend[x].msg.kind = Q_READ_OWN
==>
begin
  undefine grants[grantCount];
  grants[grantCount].entry := pend[x].msg.entry;
  grants[grantCount].line := x;
  grants[grantCount].failed := true;
  grantCount := grantCount + 1;
  undefine pend[x];
  pend[x].valid := false;
end;

rule "host wants the line, home recalls it"
  home[x] = H_IDLE & owner[x]
==>
begin
  pushRecall(x);
  home[x] := H_RECALL;
end;
end;

rule "home takes an answer"
  upCount > 0
==>
var x: Line;
begin
  x := up[0].line;
  switch up[0].kind
  case U_ACK:
    if home[x] != H_GRANT then error "acknowledge without a grant"; endif;
    home[x] := H_IDLE;
  case U_SNP_ACK, U_SNP_ACK_DATA:
    if home[x] != H_RECALL then error "recall answer without a recall"; endif;
    if up[0].kind = U_SNP_ACK_DATA then
      if up[0].data != done[x] then error "recall returned stale data"; endif;
      memory[x] := up[0].data;
    elsif memory[x] != done[x] then
      error "recall answered without the line's dirty data";
    endif;
    owner[x] := false;
    home[x] := H_IDLE;
  case U_WB_DATA:
    if home[x] != H_WB_DATA then error "writeback data without a data request"; endif;
    if up[0].data != done[x] then error "writeback carries stale data"; endif;
    memory[x] := up[0].data;
    home[x] := H_IDLE;
  endswitch;
  popUp();
end;

-- Properties

function quiet(): boolean;
begin
  return issued = BUDGET & !held &
    (forall t: Tag do reqs[t].st = R_FREE end) &
    (forall m: MissIdx do miss[m].st = M_FREE end) &
    (forall e: WbIdx do wbs[e].st = W_FREE end) &
    !s1.valid & !s2.valid & !s3.valid &
    recallCount = 0 & grantCount = 0 & compCount = 0 & reqCount = 0 &
    upCount = 0 & answerCount = 0 &
    (forall x: Line do home[x] = H_IDLE & !pend[x].valid end);
end;

function reservationHolders(): 0..NM+2;
var n: 0..NM+2;
begin
  n := 0;
  for m: MissIdx do
    if miss[m].st != M_FREE & miss[m].reserved then n := n + 1; endif;
  end;
  if s2.valid & (s2.action = A_FILL | s2.action = A_FILL_VICTIM) & s2.reservation then
    n := n + 1;
  endif;
  if s3.valid & (s3.action = A_FILL | s3.action = A_FILL_VICTIM) & s3.reservation then
    n := n + 1;
  endif;
  return n;
end;

invariant "a line held in the array is owned at the home"
  forall w: Way do
    valid[w] -> owner[tags[w]]
  end;

invariant "a line is in one way at most"
  forall w: Way do
    forall u: Way do
      (w != u & valid[w] & valid[u]) -> tags[w] != tags[u]
    end
  end;

invariant "a line has one miss entry at most"
  forall m: MissIdx do
    forall n: MissIdx do
      (m != n & inMissCam(m) & inMissCam(n)) -> miss[m].line != miss[n].line
    end
  end;

-- An entry that replays holds an installed line by design
invariant "a line is in the array or waits in a miss entry, not both"
  forall m: MissIdx do
    forall w: Way do
      (waitsForLine(m) & valid[w]) -> miss[m].line != tags[w]
    end
  end;

-- A fill that a held recall asked for is not counted
invariant "a recall waits behind one fill at most"
  fillsAhead <= 1;

invariant "every reservation finds a free writeback entry"
  reserved <= freeWbCount();

invariant "the reservation count matches its holders"
  reserved = reservationHolders();

-- Progress: once the requests run out everything must drain, or only this
-- rule's stutter is left and the checker reports a deadlock
rule "everything served"
  quiet()
==>
begin
  rest := !rest;
end;

liveness "quiescence stays reachable"
  quiet();

-- Reachability of the races the properties are meant for. A cover of a
-- feature that a configuration leaves out is met trivially. A recall meets
-- an unsent writeback only while a read-own of a third line holds the credit,
-- which needs two more lines than ways. With as many lines as miss entries
-- and no error answers, or with two requests in flight, no request parks.
-- With two requests in flight, or three and error answers, no miss waits for
-- its reservation. With two ways and three requests no miss can meet a
-- writeback of its own line, and with one way and two lines no acknowledge
-- can still wait when its list empties.

cover "a recall waits for the fill of its line"
  recallBlocked();

cover "a recall takes an unsent writeback"
  NL - NW < 2 | exists e: WbIdx do wbs[e].st = W_CANCEL end;

cover "a recall crosses a sent writeback"
  exists e: WbIdx do wbs[e].st = W_RECALLED end;

cover "a miss waits for a writeback of its line"
  (NW = 2 & BUDGET < 4) | exists m: MissIdx do miss[m].st = M_MISS & miss[m].wbheld end;

cover "a miss waits for its reservation"
  (ERRORS & BUDGET < 4) | NQ < 3 | exists m: MissIdx do miss[m].st = M_MISS & !miss[m].reserved & freeWbCount() <= reserved end;

cover "a request parks"
  (NL = NM & !ERRORS) | NQ < 3 | exists t: Tag do reqs[t].st = R_PARK end;

cover "a parked request retries"
  (NL = NM & !ERRORS) | NQ < 3 | exists t: Tag do reqs[t].st = R_RETRY end;

cover "a waiter replays"
  s1.valid & s1.kind = K_REPLAY;

cover "a replay misses again"
  s1.valid & s1.kind = K_REPLAY & miss[s1.entry].st = M_REPLAY & lineHit(s1.line, s1) = 0;

cover "a fill completes two loads"
  s3.valid & s3.second;

cover "a response waits in the register"
  held;

cover "S1 waits for a victim"
  victimConflict();

cover "S1 waits for a merge"
  macroHazard();

cover "a request gets an error response"
  !ERRORS | s3.valid & s3.action = A_ERROR;

cover "a filled entry waits for its acknowledge to leave"
  NW = 1 | exists m: MissIdx do miss[m].st = M_DONE end;

cover "a dirty victim leaves"
  exists e: WbIdx do wbs[e].st = W_DATA end;
