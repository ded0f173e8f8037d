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

  -- Put a victim's line in the writeback CAM when the fill decides, not when
  -- its data arrives
  FIX_VICTIM_CAM: true;
  -- Forward a fill's tag write to the operation one behind it
  FIX_TAG_BYPASS: true;
  -- Hold an access in the data stage behind a write of its macro
  FIX_MACRO_STALL: true;
  -- Queue a request behind older requests to its line that wait to replay
  FIX_REPLAY_ORDER: true;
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
  MissIdx: 1..NM;
  MissOrNone: 0..NM;
  WbIdx: 1..NWB;
  WbOrNone: 0..NWB;
  Serial: 0..BUDGET-1;

  ReqOp: enum {LOAD, STORE_FULL, STORE_PART};
  ReqState: enum {R_FREE, R_PIPE, R_MISS, R_REPLAY, R_PARK};

  Request: record
    st: ReqState;
    op: ReqOp;
    line: Line;
    serial: Serial;
    entry: MissIdx;
    failed: boolean;
  end;

  -- Miss entry: reserved and waiting to send, sent, both beats in, fill
  -- picked, out of the line CAM until the fill writes its data, and filled
  -- with its acknowledge still waiting for the home port
  MissState: enum {M_FREE, M_WAIT, M_SENT, M_FILLED, M_PIPE, M_DONE, M_ACK};

  Miss: record
    st: MissState;
    line: Line;
    wbheld: boolean;
    ackpend: boolean;
    fill: Version;
    failed: boolean;
  end;

  -- Writeback entry: claimed by a fill with its data still to come, ready to
  -- send, sent, sending data, recalled after the send, cancelled by a recall
  WbState: enum {W_FREE, W_CLAIMED, W_UNSENT, W_SENT, W_DATA, W_RECALLED, W_CANCEL};

  Writeback: record
    st: WbState;
    line: Line;
    dirty: boolean;
    data: Version;
  end;

  Kind: enum {K_REQ, K_FILL, K_RECALL};
  Action: enum {A_NONE, A_ERROR, A_LOAD, A_STORE_FULL, A_STORE_PART, A_FILL, A_FILL_VICTIM,
                A_RECALL_DATA, A_RECALL_NODATA, A_RECALL_WB};

  Operation: record
    valid: boolean;
    kind: Kind;
    line: Line;
    req: Tag;
    entry: MissIdx;
    action: Action;
    way: Way;
    data: Version;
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

  PickKind: enum {P_STALL, P_FILL, P_RECALL, P_REPLAY, P_NEW};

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
  force: MissOrNone;

  -- Tables
  reqs: array [Tag] of Request;
  miss: array [MissIdx] of Miss;
  fillq: array [0..NM-1] of MissIdx;
  fillCount: 0..NM;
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

procedure pushRecallFront(x: Line);
begin
  if recallCount = NL then error "recall queue overflow"; endif;
  for i := NL-1 to 1 by -1 do
    if i <= recallCount then recalls[i] := recalls[i - 1]; endif;
  end;
  recalls[0] := x;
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

procedure popFill();
begin
  for i: 0..NM-1 do
    if i + 1 < fillCount then fillq[i] := fillq[i + 1]; endif;
  end;
  fillCount := fillCount - 1;
  undefine fillq[fillCount];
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
  return miss[m].st != M_FREE & miss[m].st != M_DONE & miss[m].st != M_ACK;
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
    -- A claimed entry is seen only once its data has arrived
    if wbs[e].st != W_FREE & (FIX_VICTIM_CAM | wbs[e].st != W_CLAIMED) then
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

function freeTag(): 0..NQ;
begin
  for t: Tag do
    if reqs[t].st = R_FREE then return t; endif;
  end;
  return 0;
end;

function resourcesFree(): boolean;
begin
  return freeMissEntry() != 0 & freeWbCount() > reserved;
end;

-- Oldest request waiting on miss entry m
function oldestWaiter(m: MissIdx): 0..NQ;
var best: 0..NQ;
begin
  best := 0;
  for t: Tag do
    if reqs[t].st = R_MISS then
      if reqs[t].entry = m then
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

function oldestReplay(): 0..NQ;
var best: 0..NQ;
begin
  best := 0;
  for t: Tag do
    if reqs[t].st = R_REPLAY then
      if best = 0 then
        best := t;
      elsif reqs[t].serial < reqs[best].serial then
        best := t;
      endif;
    endif;
  end;
  return best;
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

-- Pick stage

function macroConflict(): boolean;
begin
  if !FIX_MACRO_STALL | !s2.valid | !s3.valid then return false; endif;
  if s3.action != A_STORE_PART & s3.action != A_FILL_VICTIM then return false; endif;
  if s2.action = A_ERROR | s2.action = A_RECALL_NODATA | s2.action = A_RECALL_WB then
    return false;
  endif;
  return s2.way = s3.way;
end;

function pickKind(): PickKind;
var fillReady: boolean;
begin
  if macroConflict() then return P_STALL; endif;
  if force != 0 then
    if miss[force].st = M_FILLED then return P_FILL; endif;
  endif;
  fillReady := fillCount > 0;
  if fillReady & recallCount > 0 then
    if turn & FIX_TURNS then return P_RECALL; else return P_FILL; endif;
  endif;
  if fillReady then return P_FILL; endif;
  if recallCount > 0 then return P_RECALL; endif;
  if oldestReplay() != 0 then return P_REPLAY; endif;
  return P_NEW;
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
  force := 0;
  for t: Tag do freeReq(t); end;
  for m: MissIdx do freeMiss(m); end;
  undefine fillq;
  fillCount := 0;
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
  next1: Operation;
  next2: Operation;
  next3: Operation;
  o: Operation;
  t: 0..NQ;
  m: MissOrNone;
  e: WbOrNone;
  w: 0..NW;
  x: Line;
  freedLines: array [Line] of boolean;
  allocated: MissOrNone;
  fillBypass: boolean;
  fillWay: Way;
  oldTag: LineOrNone;
  wantMiss: MissOrNone;
  wantWb: WbOrNone;
begin
  pick := pickKind();
  stall := pick = P_STALL;
  for y: Line do freedLines[y] := false; end;
  allocated := 0;
  fillBypass := false;
  undefine fillWay;
  undefine oldTag;
  clearOp(next1);
  clearOp(next2);
  clearOp(next3);

  -- Send one request to the home, alternating between the tables. A writeback
  -- sent in the cycle a recall finds it counts as sent.
  wantMiss := 0;
  for u: MissIdx do
    if wantMiss = 0 & miss[u].st = M_WAIT then
      if !miss[u].wbheld then wantMiss := u; endif;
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
      for u: WbIdx do
        if wbs[u].st != W_FREE then
          if wbs[u].line = x then error "read-own for a line with a writeback entry"; endif;
        endif;
      end;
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
    case K_REQ:
      t := o.req;
      m := missCam(x);
      if reqs[t].failed then
        o.action := A_ERROR;
      elsif m != 0 then
        -- Join the line's miss entry behind its waiters
        for u: Tag do
          if reqs[u].st = R_MISS then
            if reqs[u].entry = m & reqs[u].serial > reqs[t].serial then
              error "request joins a miss entry ahead of a newer one";
            endif;
          endif;
        end;
        reqs[t].st := R_MISS;
        reqs[t].entry := m;
      else
        -- Wait behind older requests to the line that wait to replay
        for u: Tag do
          if FIX_REPLAY_ORDER & u != t &
             (reqs[u].st = R_REPLAY | reqs[u].st = R_PARK) then
            if reqs[u].line = x & reqs[u].serial < reqs[t].serial &
               reqs[t].st = R_PIPE then
              reqs[t].st := reqs[u].st;
            endif;
          endif;
        end;
        if reqs[t].st = R_PIPE then
          w := lineHit(x, o);
          if w != 0 then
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
          elsif resourcesFree() then
            -- Allocate a miss entry and reserve a writeback entry for its victim
            m := freeMissEntry();
            undefine miss[m];
            miss[m].st := M_WAIT;
            miss[m].line := x;
            miss[m].wbheld := wbCam(x) != 0;
            miss[m].ackpend := false;
            miss[m].failed := false;
            reserved := reserved + 1;
            reqs[t].st := R_MISS;
            reqs[t].entry := m;
            allocated := m;
          else
            reqs[t].st := R_PARK;
          endif;
        endif;
      endif;

    case K_FILL:
      m := o.entry;
      if miss[m].st != M_PIPE then error "fill of an entry that is not picked"; endif;
      if miss[m].failed then
        -- An error answer installs nothing, and every waiter gets an error
        reserved := reserved - 1;
        t := oldestWaiter(m);
        if t = 0 then error "fill with no waiting request"; endif;
        o.req := t;
        o.action := A_ERROR;
        reqs[t].st := R_PIPE;
        for u: Tag do
          if reqs[u].st = R_MISS then
            if reqs[u].entry = m then
              reqs[u].st := R_REPLAY;
              reqs[u].failed := true;
            endif;
          endif;
        end;
        miss[m].st := M_DONE;
      else
      -- Victim way: an invalid way first, otherwise pseudo-LRU
      w := 0;
      for u: Way do
        if w = 0 & !valid[u] then w := u + 1; endif;
      end;
      if w = 0 then w := plru + 1; endif;
      o.way := w - 1;
      if NW = 2 then plru := 1 - o.way; endif;
      if valid[o.way] then
        o.action := A_FILL_VICTIM;
        e := freeWbEntry();
        if e = 0 | reserved = 0 then error "victim without a reserved writeback entry"; endif;
        o.wb := e;
        undefine wbs[e];
        wbs[e].st := W_CLAIMED;
        wbs[e].line := tags[o.way];
        wbs[e].dirty := dirty[o.way];
      else
        o.action := A_FILL;
      endif;
      reserved := reserved - 1;
      fillBypass := true;
      fillWay := o.way;
      oldTag := tags[o.way];
      tags[o.way] := x;
      valid[o.way] := true;
      dirty[o.way] := false;
      o.data := miss[m].fill;

      -- The fill completes the oldest waiter, the others replay
      t := oldestWaiter(m);
      if t = 0 then error "fill with no waiting request"; endif;
      o.req := t;
      reqs[t].st := R_PIPE;
      if reqs[t].op != LOAD then
        decided[x] := decided[x] + 1;
        o.data := decided[x];
        dirty[o.way] := true;
      endif;
      for u: Tag do
        if reqs[u].st = R_MISS then
          if reqs[u].entry = m then reqs[u].st := R_REPLAY; endif;
        endif;
      end;
      miss[m].st := M_DONE;
      endif;

    case K_RECALL:
      e := wbCam(x);
      m := missCam(x);
      w := lineHit(x, o);
      if e != 0 then
        switch wbs[e].st
        case W_CLAIMED, W_UNSENT:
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
        if miss[m].st = M_FILLED | miss[m].st = M_PIPE then
          -- The fill goes next and the recall waits for its next turn
          if miss[m].st = M_FILLED then force := m; endif;
          pushRecallFront(x);
          turn := true;
          o.action := A_NONE;
        else
          error "recall of a line whose grant was not acknowledged";
        endif;
      elsif w != 0 then
        o.way := w - 1;
        o.withData := dirty[o.way];
        if dirty[o.way] then
          o.action := A_RECALL_DATA;
        else
          o.action := A_RECALL_NODATA;
        endif;
        valid[o.way] := false;
        dirty[o.way] := false;
      else
        o.action := A_RECALL_NODATA;
        o.withData := false;
      endif;
    endswitch;
    if o.action != A_NONE then next2 := o; endif;
  endif;

  -- S2: data access, unless it waits for the write in S3
  if stall then
    next2 := s2;
    next1 := s1;
  elsif s2.valid then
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
    next3 := o;
  endif;

  -- S3: merge and fill writes, responses and recall answers
  if s3.valid then
    o := s3;
    switch o.action
    case A_ERROR:
      if o.kind = K_FILL then freeMiss(o.entry); endif;
      respond(o.req, 0, true);
    case A_LOAD:
      respond(o.req, o.data, false);
    case A_STORE_FULL:
      respond(o.req, o.data, false);
    case A_STORE_PART:
      macro[o.way] := o.data;
      respond(o.req, o.data, false);
    case A_FILL, A_FILL_VICTIM:
      if o.action = A_FILL_VICTIM then
        macro[o.way] := o.data;
        e := o.wb;
        wbs[e].data := o.victimData;
        if wbs[e].st = W_CLAIMED then wbs[e].st := W_UNSENT; endif;
      endif;
      if miss[o.entry].ackpend & FIX_ACK_HOLD then
        miss[o.entry].st := M_ACK;
      else
        freeMiss(o.entry);
      endif;
      respond(o.req, o.data, false);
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

  -- Inbound grant: both beats in the fill buffer, so acknowledge
  if grantCount > 0 then
    m := grants[0].entry;
    if miss[m].st != M_SENT | miss[m].line != grants[0].line then
      error "grant for a miss entry that did not ask";
    endif;
    miss[m].st := M_FILLED;
    miss[m].failed := grants[0].failed;
    if !grants[0].failed then
      miss[m].fill := grants[0].data;
      miss[m].ackpend := true;
    endif;
    fillq[fillCount] := m;
    fillCount := fillCount + 1;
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
      if miss[wantMiss].st = M_ACK then freeMiss(wantMiss); endif;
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
        if miss[u].st = M_WAIT & (FIX_FREE_SAME_CYCLE | u != allocated) then
          if miss[u].line = y then miss[u].wbheld := false; endif;
        endif;
      end;
    endif;
  end;

  -- S0: pick the next operation
  switch pick
  case P_FILL:
    m := 0;
    if force != 0 then
      if miss[force].st = M_FILLED then m := force; endif;
    endif;
    if m = 0 then m := fillq[0]; endif;
    for i: 0..NM-1 do
      if i < fillCount then
        if fillq[i] = m then
          for k: 0..NM-1 do
            if k >= i & k + 1 < fillCount then fillq[k] := fillq[k + 1]; endif;
          end;
        endif;
      endif;
    end;
    fillCount := fillCount - 1;
    undefine fillq[fillCount];
    if recallCount > 0 then
      turn := true;
      if m != force & fillsAhead < 2 then fillsAhead := fillsAhead + 1; endif;
    endif;
    force := 0;
    miss[m].st := M_PIPE;
    next1.valid := true;
    next1.kind := K_FILL;
    next1.line := miss[m].line;
    next1.entry := m;
  case P_RECALL:
    if fillCount > 0 then turn := false; endif;
    fillsAhead := 0;
    next1.valid := true;
    next1.kind := K_RECALL;
    next1.line := recalls[0];
    popRecall();
  case P_REPLAY:
    t := oldestReplay();
    reqs[t].st := R_PIPE;
    undefine reqs[t].entry;
    next1.valid := true;
    next1.kind := K_REQ;
    next1.line := reqs[t].line;
    next1.req := t;
  case P_NEW:
    if newLine != 0 then
      t := freeTag();
      undefine reqs[t];
      reqs[t].st := R_PIPE;
      reqs[t].op := newOp;
      reqs[t].line := newLine;
      reqs[t].serial := issued;
      reqs[t].failed := false;
      issued := issued + 1;
      if newOp != LOAD then stores := stores + 1; endif;
      next1.valid := true;
      next1.kind := K_REQ;
      next1.line := newLine;
      next1.req := t;
    endif;
  else
  endswitch;

  -- The tags read in S0 miss this cycle's fill write unless it is forwarded
  if next1.valid & !stall then
    next1.stale := false;
    if fillBypass & !FIX_TAG_BYPASS then
      next1.stale := true;
      next1.way := fillWay;
      next1.staleTag := oldTag;
    endif;
  endif;

  -- Requests waiting for a miss entry or a reservation replay once both are free
  if resourcesFree() then
    for u: Tag do
      if reqs[u].st = R_PARK then reqs[u].st := R_REPLAY; endif;
    end;
  endif;

  s1 := next1;
  s2 := next2;
  s3 := next3;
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
  return issued = BUDGET &
    (forall t: Tag do reqs[t].st = R_FREE end) &
    (forall m: MissIdx do miss[m].st = M_FREE end) &
    (forall e: WbIdx do wbs[e].st = W_FREE end) &
    !s1.valid & !s2.valid & !s3.valid &
    recallCount = 0 & grantCount = 0 & compCount = 0 & reqCount = 0 &
    upCount = 0 & answerCount = 0 &
    (forall x: Line do home[x] = H_IDLE & !pend[x].valid end);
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

invariant "a line is in the array or a miss entry, not both"
  forall m: MissIdx do
    forall w: Way do
      (inMissCam(m) & valid[w]) -> miss[m].line != tags[w]
    end
  end;

-- A fill that a bounced recall asked for is not counted
invariant "a recall waits behind one fill at most"
  fillsAhead <= 1;

invariant "every reservation finds a free writeback entry"
  reserved <= freeWbCount();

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
-- feature that a configuration leaves out is met trivially. With two ways and
-- three requests no miss can meet a writeback of its own line, and with one
-- way and two lines no acknowledge can still wait when its fill op ends.

cover "a recall meets a filled miss entry"
  s1.valid & s1.kind = K_RECALL & missCam(s1.line) != 0;

cover "a recall takes an unsent writeback"
  exists e: WbIdx do wbs[e].st = W_CANCEL end;

cover "a recall crosses a sent writeback"
  exists e: WbIdx do wbs[e].st = W_RECALLED end;

cover "a miss waits for a writeback of its line"
  (NW = 2 & BUDGET < 4) | exists m: MissIdx do miss[m].st = M_WAIT & miss[m].wbheld end;

cover "a request waits for a miss entry"
  exists t: Tag do reqs[t].st = R_PARK end;

cover "a waiter replays"
  exists t: Tag do reqs[t].st = R_REPLAY end;

cover "the data stage waits for a merge"
  macroConflict();

cover "a request gets an error response"
  !ERRORS | s3.valid & s3.action = A_ERROR;

cover "a filled entry waits for its acknowledge to leave"
  NW = 1 | exists m: MissIdx do miss[m].st = M_ACK end;

cover "a dirty victim leaves"
  exists e: WbIdx do wbs[e].st = W_DATA end;
