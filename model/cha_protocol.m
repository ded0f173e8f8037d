-- Cartmel-HA message-level protocol model

const
  NL: 2;
  NR: 2;
  MAXV: 1;
  QD: 2;
  WLD: 7;
  CRED: 1;
  QUIESCE: true;
  FAIL: true;
  WRITE_PARTIAL: true;
  SILENT_DROP: true;
  BUDGET: 4;

  -- Recall the line of a read-own from a quiescing region when it ends
  FIX_QUIESCE_READ_OWN: true;
  -- Hold isolation until the region's outbound channels are empty
  FIX_QUIESCE_OUTBOUND: true;

type
  Line: scalarset(NL);
  Region: 0..NR-1;
  Port: 0..NR;
  Value: 0..MAXV+1;
  WriteCount: 0..MAXV;

  Op: enum {OP_RS, OP_RU, OP_CU, OP_WB, OP_EV, OP_RO, OP_WP, OP_WALK};
  Kind: enum {K_REQ, K_SNP, K_COMP, K_DATAREQ, K_DATA, K_ACK, K_SNPACK, K_SNPACKDATA};
  Grant: enum {G_NONE, G_SHARED, G_UNIQUE, G_OWNED};
  Chan: enum {C_REQ, C_SNP, C_RSPIN, C_RSPOUT, C_DATIN, C_DATOUT};

  Msg: record
    kind: Kind;
    op: Op;
    line: Line;
    vt: boolean;
    grant: Grant;
    val: Value;
  end;

  Queue: record
    cnt: 0..QD;
    m: array [0..QD-1] of Msg;
  end;

  HostState: enum {H_I, H_S, H_E, H_M};
  RegState: enum {R_I, R_O, R_OD};
  Pend: enum {P_NONE, P_RS, P_RU, P_CU, P_WB, P_EV, P_RO, P_WP};

  Entry: record
    valid: boolean;
    line: Line;
    ov: boolean;
    own: Region;
    hp: boolean;
  end;

  WaitEntry: record
    port: Port;
    op: Op;
  end;

  WaitList: record
    cnt: 0..WLD;
    e: array [0..WLD-1] of WaitEntry;
  end;

  SnpState: enum {S_NONE, S_SENT, S_GOTACK, S_GOTDATA, S_DONE};
  Answer: enum {A_NONE, A_DATA, A_COMP, A_DATAREQ};
  DataReq: enum {D_NONE, D_WAIT, D_DONE};

  Txn: record
    active: boolean;
    port: Port;
    op: Op;
    snp: SnpState;
    snpport: Port;
    dirty: boolean;
    slot: Value;
    ans: Answer;
    sent: boolean;
    grant: Grant;
    dreq: DataReq;
    ackwait: boolean;
    cancel: boolean;
  end;

  VState: enum {V_FREE, V_WAIT, V_GO, V_SNP};

  Victim: record
    st: VState;
    e: Entry;
    snp: SnpState;
    snpport: Port;
    dirty: boolean;
    slot: Value;
  end;

  RegionCtl: enum {RC_ISOLATED, RC_ACTIVE, RC_QUIESCING, RC_FAILED};
  WalkState: enum {W_IDLE, W_PENDING, W_DONE};

var
  chan: array [Port] of array [Chan] of Queue;

  hst: array [Line] of HostState;
  hval: array [Line] of Value;
  hpend: array [Line] of Pend;

  rst: array [Region] of array [Line] of RegState;
  rval: array [Region] of array [Line] of Value;
  rpend: array [Region] of array [Line] of Pend;
  cred: array [Region] of 0..CRED;

  sf: Entry;
  vb: Victim;
  wl: array [Line] of WaitList;
  parked: array [Line] of boolean;
  txn: array [Line] of Txn;
  mem: array [Line] of Value;

  ctl: array [Region] of RegionCtl;
  walk: array [Region] of WalkState;
  scrubbed: array [Region] of boolean;
  quiesced: array [Region] of boolean;
  failed: array [Region] of boolean;
  reenabled: array [Region] of boolean;
  issued: 0..BUDGET;

  latest: array [Line] of Value;
  maypoison: array [Line] of boolean;
  wcount: WriteCount;

-- Value checks

function POISON(): Value;
begin
  return MAXV + 1;
end;

function acceptable(l: Line; v: Value): boolean;
begin
  return v = latest[l] | (v = POISON() & maypoison[l]);
end;

-- Channels

function space(p: Port; c: Chan; n: 0..QD): boolean;
begin
  return chan[p][c].cnt + n <= QD;
end;

procedure send(p: Port; c: Chan; msg: Msg);
begin
  if chan[p][c].cnt = QD then
    error "channel overflow";
  endif;
  chan[p][c].m[chan[p][c].cnt] := msg;
  chan[p][c].cnt := chan[p][c].cnt + 1;
end;

procedure pop(p: Port; c: Chan);
begin
  for i: 0..QD-2 do
    if i + 1 < chan[p][c].cnt then
      chan[p][c].m[i] := chan[p][c].m[i + 1];
    endif;
  end;
  chan[p][c].cnt := chan[p][c].cnt - 1;
  undefine chan[p][c].m[chan[p][c].cnt];
end;

procedure flush(p: Port; c: Chan);
begin
  chan[p][c].cnt := 0;
  undefine chan[p][c].m;
end;

procedure sendSnoop(p: Port; l: Line; t: boolean);
var msg: Msg;
begin
  undefine msg;
  msg.kind := K_SNP;
  msg.line := l;
  msg.vt := t;
  send(p, C_SNP, msg);
end;

procedure sendRsp(p: Port; c: Chan; k: Kind; l: Line; t: boolean; g: Grant);
var msg: Msg;
begin
  undefine msg;
  msg.kind := k;
  msg.line := l;
  msg.vt := t;
  if c = C_RSPOUT then
    msg.grant := g;
  endif;
  send(p, c, msg);
end;

procedure sendData(p: Port; c: Chan; l: Line; t: boolean; g: Grant; v: Value);
var msg: Msg;
begin
  undefine msg;
  msg.kind := K_DATA;
  msg.line := l;
  msg.vt := t;
  if c = C_DATOUT then
    msg.grant := g;
  endif;
  msg.val := v;
  send(p, c, msg);
end;

-- Wait lists

procedure wlPush(l: Line; p: Port; o: Op);
begin
  if wl[l].cnt = WLD then
    error "wait list overflow";
  endif;
  wl[l].e[wl[l].cnt].port := p;
  wl[l].e[wl[l].cnt].op := o;
  wl[l].cnt := wl[l].cnt + 1;
end;

procedure wlPop(l: Line);
begin
  for i: 0..WLD-2 do
    if i + 1 < wl[l].cnt then
      wl[l].e[i] := wl[l].e[i + 1];
    endif;
  end;
  wl[l].cnt := wl[l].cnt - 1;
  undefine wl[l].e[wl[l].cnt];
end;

-- Remove a failed region's requests, keep its walk entries
procedure wlDropRegion(l: Line; r: Region);
var kept: WaitList;
begin
  undefine kept;
  kept.cnt := 0;
  for i: 0..WLD-1 do
    if i < wl[l].cnt then
      if wl[l].e[i].port != r | wl[l].e[i].op = OP_WALK then
        kept.e[kept.cnt] := wl[l].e[i];
        kept.cnt := kept.cnt + 1;
      endif;
    endif;
  end;
  if wl[l].cnt > 0 & kept.cnt < wl[l].cnt then
    if wl[l].e[0].port = r & wl[l].e[0].op != OP_WALK then
      parked[l] := false;
    endif;
  endif;
  wl[l] := kept;
end;

function wlHasWalk(r: Region): boolean;
begin
  for l: Line do
    for i: 0..WLD-1 do
      if i < wl[l].cnt then
        if wl[l].e[i].port = r & wl[l].e[i].op = OP_WALK then
          return true;
        endif;
      endif;
    end;
  end;
  return false;
end;

function wlHasRequest(r: Region): boolean;
begin
  for l: Line do
    for i: 0..WLD-1 do
      if i < wl[l].cnt then
        if wl[l].e[i].port = r & wl[l].e[i].op != OP_WALK then
          return true;
        endif;
      endif;
    end;
  end;
  return false;
end;

-- Filter queries

function inSram(l: Line): boolean;
begin
  return sf.valid & sf.line = l;
end;

function inVictim(l: Line): boolean;
begin
  return vb.st != V_FREE & vb.e.line = l;
end;

function hostListed(l: Line): boolean;
begin
  return (inSram(l) & sf.hp) | (inVictim(l) & vb.e.hp);
end;

function regionListed(r: Region; l: Line): boolean;
begin
  return (inSram(l) & sf.ov & sf.own = r) | (inVictim(l) & vb.e.ov & vb.e.own = r);
end;

function namesRegion(r: Region): boolean;
begin
  return (sf.valid & sf.ov & sf.own = r) | (vb.st != V_FREE & vb.e.ov & vb.e.own = r);
end;

function snoopOpen(s: SnpState): boolean;
begin
  return s = S_SENT | s = S_GOTACK | s = S_GOTDATA;
end;

-- A snoop or recall to p for line l that p has not yet seen
function snoopInFlight(p: Port; l: Line): boolean;
begin
  for i: 0..QD-1 do
    if i < chan[p][C_SNP].cnt then
      if chan[p][C_SNP].m[i].line = l then
        return true;
      endif;
    endif;
  end;
  return false;
end;

function waitsOnRegion(r: Region): boolean;
begin
  for l: Line do
    if txn[l].active then
      if snoopOpen(txn[l].snp) & txn[l].snpport = r then
        return true;
      endif;
      if txn[l].port = r & txn[l].op != OP_WALK & (txn[l].dreq = D_WAIT | txn[l].ackwait) then
        return true;
      endif;
    endif;
  end;
  if vb.st = V_SNP & snoopOpen(vb.snp) & vb.snpport = r then
    return true;
  endif;
  return false;
end;

function txnOfRegion(r: Region): boolean;
begin
  for l: Line do
    if txn[l].active & txn[l].port = r then
      return true;
    endif;
  end;
  return false;
end;

-- A read-own from a quiescing region is followed by a recall of its line
function recallAfterEnd(l: Line): boolean;
begin
  if !FIX_QUIESCE_READ_OWN | !txn[l].active then
    return false;
  endif;
  if txn[l].op != OP_RO | txn[l].port = NR | txn[l].cancel then
    return false;
  endif;
  return ctl[txn[l].port] = RC_QUIESCING;
end;

-- Send a recall, or take poison from a failed owner
procedure recallOwner(l: Line; r: Region);
begin
  if ctl[r] = RC_FAILED then
    txn[l].snp := S_DONE;
    txn[l].dirty := true;
    txn[l].slot := POISON();
    if !maypoison[l] then
      error "poison without a lost line";
    endif;
  else
    txn[l].snp := S_SENT;
    txn[l].snpport := r;
    sendSnoop(r, l, false);
  endif;
end;

procedure snoopHost(l: Line);
begin
  txn[l].snp := S_SENT;
  txn[l].snpport := NR;
  sendSnoop(NR, l, false);
end;

-- Decision for the head of line l
procedure decide(l: Line);
var
  head: WaitEntry;
  hit: boolean;
  ov: boolean;
  own: Region;
  hp: boolean;
  keep: boolean;
  track: boolean;
begin
  head := wl[l].e[0];
  wlPop(l);
  hit := inSram(l);
  ov := false;
  hp := false;
  undefine own;
  if hit then
    ov := sf.ov;
    hp := sf.hp;
    if ov then
      own := sf.own;
    endif;
  endif;

  undefine txn[l];
  txn[l].active := true;
  txn[l].port := head.port;
  txn[l].op := head.op;
  txn[l].snp := S_NONE;
  txn[l].dirty := false;
  txn[l].slot := mem[l];
  txn[l].sent := false;
  txn[l].grant := G_NONE;
  txn[l].dreq := D_NONE;
  txn[l].ackwait := false;
  txn[l].cancel := false;
  track := true;

  switch head.op
  case OP_RS, OP_RU:
    if ov then
      recallOwner(l, own);
    endif;
    txn[l].ans := A_DATA;
    txn[l].grant := (head.op = OP_RS) ? G_SHARED : G_UNIQUE;
    ov := false;
    hp := true;
  case OP_CU:
    if hp & !ov then
      txn[l].ans := A_COMP;
    else
      if ov then
        recallOwner(l, own);
      endif;
      txn[l].ans := A_DATA;
    endif;
    txn[l].grant := G_UNIQUE;
    ov := false;
    hp := true;
  case OP_RO:
    if hp then
      snoopHost(l);
    elsif ov then
      recallOwner(l, own);
    endif;
    txn[l].ans := A_DATA;
    txn[l].grant := G_OWNED;
    ov := true;
    own := head.port;
    hp := false;
  case OP_WB:
    if head.port = NR then
      if hp then
        txn[l].ans := A_DATAREQ;
        hp := false;
      else
        txn[l].ans := A_COMP;
      endif;
    else
      if ov & own = head.port then
        txn[l].ans := A_DATAREQ;
        ov := false;
      else
        txn[l].ans := A_COMP;
      endif;
    endif;
    track := false;
  case OP_EV:
    if head.port = NR then
      hp := false;
    elsif ov & own = head.port then
      ov := false;
    endif;
    txn[l].ans := A_COMP;
    track := false;
  case OP_WP:
    if hp then
      snoopHost(l);
    elsif ov then
      recallOwner(l, own);
    endif;
    txn[l].ans := A_DATAREQ;
    ov := false;
    hp := false;
    track := false;
  case OP_WALK:
    if ov & own = head.port then
      recallOwner(l, own);
      ov := false;
    endif;
    txn[l].ans := A_NONE;
    txn[l].sent := true;
    track := false;
  endswitch;

  -- Write the row back, or allocate and make a victim
  keep := ov | hp;
  if hit then
    if keep then
      sf.ov := ov;
      sf.hp := hp;
      if ov then
        sf.own := own;
      else
        undefine sf.own;
      endif;
    else
      undefine sf;
      sf.valid := false;
    endif;
  elsif track then
    if sf.valid then
      if vb.st != V_FREE then
        error "allocation wait needs a third line";
      endif;
      vb.st := (txn[sf.line].active) ? V_WAIT : V_GO;
      vb.e := sf;
      vb.snp := S_NONE;
      vb.dirty := false;
    endif;
    undefine sf;
    sf.valid := true;
    sf.line := l;
    sf.ov := ov;
    sf.hp := hp;
    if ov then
      sf.own := own;
    endif;
  endif;
end;

-- Resolve a region failure
procedure failRegion(r: Region);
begin
  ctl[r] := RC_FAILED;
  walk[r] := W_PENDING;
  scrubbed[r] := false;

  -- Lines the region held or was named for may come back poisoned
  for l: Line do
    if rst[r][l] != R_I | regionListed(r, l) then
      maypoison[l] := true;
    endif;
    rst[r][l] := R_I;
    undefine rval[r][l];
    rpend[r][l] := P_NONE;
  end;
  cred[r] := 0;
  for c: Chan do
    flush(r, c);
  end;

  for l: Line do
    wlDropRegion(l, r);
    if txn[l].active then
      if snoopOpen(txn[l].snp) & txn[l].snpport = r then
        txn[l].snp := S_DONE;
        txn[l].dirty := true;
        txn[l].slot := POISON();
        maypoison[l] := true;
      endif;
      if txn[l].port = r & txn[l].op != OP_WALK then
        switch txn[l].op
        case OP_RO:
          if txn[l].sent then
            txn[l].ackwait := false;
          else
            txn[l].cancel := true;
          endif;
        case OP_WB:
          if txn[l].ans = A_DATAREQ & txn[l].dreq != D_DONE then
            txn[l].slot := POISON();
            txn[l].dirty := true;
            txn[l].dreq := D_DONE;
            maypoison[l] := true;
          endif;
          txn[l].sent := true;
        case OP_EV:
          txn[l].sent := true;
        case OP_WP:
          if txn[l].sent then
            if txn[l].dreq = D_WAIT then
              txn[l].slot := POISON();
              txn[l].dirty := true;
              txn[l].dreq := D_DONE;
              maypoison[l] := true;
            endif;
          else
            txn[l].cancel := true;
          endif;
        else
          error "unexpected region opcode";
        endswitch;
      endif;
    endif;
  end;

  if vb.st = V_SNP & snoopOpen(vb.snp) & vb.snpport = r then
    vb.snp := S_DONE;
    vb.dirty := true;
    vb.slot := POISON();
    maypoison[vb.e.line] := true;
  endif;
end;

startstate
begin
  for p: Port do
    for c: Chan do
      chan[p][c].cnt := 0;
      undefine chan[p][c].m;
    end;
  end;
  for l: Line do
    hst[l] := H_I;
    undefine hval[l];
    hpend[l] := P_NONE;
    for r: Region do
      rst[r][l] := R_I;
      undefine rval[r][l];
      rpend[r][l] := P_NONE;
    end;
    wl[l].cnt := 0;
    undefine wl[l].e;
    parked[l] := false;
    undefine txn[l];
    txn[l].active := false;
    mem[l] := 0;
    latest[l] := 0;
    maypoison[l] := false;
  end;
  wcount := 0;
  for r: Region do
    cred[r] := CRED;
    ctl[r] := RC_ACTIVE;
    walk[r] := W_IDLE;
    scrubbed[r] := false;
    quiesced[r] := false;
    failed[r] := false;
    reenabled[r] := false;
  end;
  issued := 0;
  undefine sf;
  sf.valid := false;
  undefine vb;
  vb.st := V_FREE;
end;

-- Host requests and stores

ruleset l: Line do

  rule "host read-shared"
    hst[l] = H_I & hpend[l] = P_NONE & space(NR, C_REQ, 1) & issued < BUDGET
  ==>
  var msg: Msg;
  begin
    undefine msg;
    msg.kind := K_REQ;
    msg.op := OP_RS;
    msg.line := l;
    send(NR, C_REQ, msg);
    issued := issued + 1;
    hpend[l] := P_RS;
  end;

  rule "host read-unique"
    hst[l] = H_I & hpend[l] = P_NONE & space(NR, C_REQ, 1) & issued < BUDGET
  ==>
  var msg: Msg;
  begin
    undefine msg;
    msg.kind := K_REQ;
    msg.op := OP_RU;
    msg.line := l;
    send(NR, C_REQ, msg);
    issued := issued + 1;
    hpend[l] := P_RU;
  end;

  rule "host clean-unique"
    hst[l] = H_S & hpend[l] = P_NONE & space(NR, C_REQ, 1) & issued < BUDGET
  ==>
  var msg: Msg;
  begin
    undefine msg;
    msg.kind := K_REQ;
    msg.op := OP_CU;
    msg.line := l;
    send(NR, C_REQ, msg);
    issued := issued + 1;
    hpend[l] := P_CU;
  end;

  rule "host writeback"
    hst[l] = H_M & hpend[l] = P_NONE & space(NR, C_REQ, 1) & issued < BUDGET
  ==>
  var msg: Msg;
  begin
    undefine msg;
    msg.kind := K_REQ;
    msg.op := OP_WB;
    msg.line := l;
    send(NR, C_REQ, msg);
    issued := issued + 1;
    hpend[l] := P_WB;
  end;

  rule "host evict"
    (hst[l] = H_S | hst[l] = H_E) & hpend[l] = P_NONE & space(NR, C_REQ, 1) & issued < BUDGET
  ==>
  var msg: Msg;
  begin
    undefine msg;
    msg.kind := K_REQ;
    msg.op := OP_EV;
    msg.line := l;
    send(NR, C_REQ, msg);
    issued := issued + 1;
    hst[l] := H_I;
    undefine hval[l];
    hpend[l] := P_EV;
  end;

  rule "host drops a shared line"
    SILENT_DROP & hst[l] = H_S & hpend[l] = P_NONE
  ==>
  begin
    hst[l] := H_I;
    undefine hval[l];
  end;

  rule "host store"
    (hst[l] = H_E | hst[l] = H_M) & hpend[l] = P_NONE & wcount < MAXV
  ==>
  begin
    wcount := wcount + 1;
    latest[l] := latest[l] + 1;
    maypoison[l] := false;
    hst[l] := H_M;
    hval[l] := latest[l];
  end;

end;

-- Region requests and stores

ruleset r: Region; l: Line do

  rule "region read-own"
    (ctl[r] = RC_ACTIVE | ctl[r] = RC_QUIESCING) & cred[r] > 0 &
    rst[r][l] = R_I & rpend[r][l] = P_NONE & space(r, C_REQ, 1) & issued < BUDGET
  ==>
  var msg: Msg;
  begin
    undefine msg;
    msg.kind := K_REQ;
    msg.op := OP_RO;
    msg.line := l;
    send(r, C_REQ, msg);
    issued := issued + 1;
    cred[r] := cred[r] - 1;
    rpend[r][l] := P_RO;
  end;

  rule "region write-partial"
    WRITE_PARTIAL & (ctl[r] = RC_ACTIVE | ctl[r] = RC_QUIESCING) & cred[r] > 0 &
    rst[r][l] = R_I & rpend[r][l] = P_NONE & wcount < MAXV & space(r, C_REQ, 1) & issued < BUDGET
  ==>
  var msg: Msg;
  begin
    undefine msg;
    msg.kind := K_REQ;
    msg.op := OP_WP;
    msg.line := l;
    send(r, C_REQ, msg);
    issued := issued + 1;
    cred[r] := cred[r] - 1;
    wcount := wcount + 1;
    rpend[r][l] := P_WP;
  end;

  rule "region writeback"
    (ctl[r] = RC_ACTIVE | ctl[r] = RC_QUIESCING) & cred[r] > 0 &
    rst[r][l] = R_OD & rpend[r][l] = P_NONE & space(r, C_REQ, 1) & issued < BUDGET
  ==>
  var msg: Msg;
  begin
    undefine msg;
    msg.kind := K_REQ;
    msg.op := OP_WB;
    msg.line := l;
    send(r, C_REQ, msg);
    issued := issued + 1;
    cred[r] := cred[r] - 1;
    rpend[r][l] := P_WB;
  end;

  rule "region evict"
    (ctl[r] = RC_ACTIVE | ctl[r] = RC_QUIESCING) & cred[r] > 0 &
    rst[r][l] = R_O & rpend[r][l] = P_NONE & space(r, C_REQ, 1) & issued < BUDGET
  ==>
  var msg: Msg;
  begin
    undefine msg;
    msg.kind := K_REQ;
    msg.op := OP_EV;
    msg.line := l;
    send(r, C_REQ, msg);
    issued := issued + 1;
    cred[r] := cred[r] - 1;
    rst[r][l] := R_I;
    undefine rval[r][l];
    rpend[r][l] := P_EV;
  end;

  rule "region store"
    (ctl[r] = RC_ACTIVE | ctl[r] = RC_QUIESCING) &
    rst[r][l] != R_I & rpend[r][l] = P_NONE & wcount < MAXV
  ==>
  begin
    wcount := wcount + 1;
    latest[l] := latest[l] + 1;
    maypoison[l] := false;
    rst[r][l] := R_OD;
    rval[r][l] := latest[l];
  end;

end;

-- Host receives

rule "host takes a snoop"
  chan[NR][C_SNP].cnt > 0 & space(NR, C_RSPIN, 1) & space(NR, C_DATIN, 1)
==>
var msg: Msg; l: Line;
begin
  msg := chan[NR][C_SNP].m[0];
  pop(NR, C_SNP);
  l := msg.line;
  if hst[l] = H_M then
    sendRsp(NR, C_RSPIN, K_SNPACKDATA, l, msg.vt, G_NONE);
    sendData(NR, C_DATIN, l, msg.vt, G_NONE, hval[l]);
  else
    sendRsp(NR, C_RSPIN, K_SNPACK, l, msg.vt, G_NONE);
  endif;
  hst[l] := H_I;
  undefine hval[l];
end;

rule "host takes a response"
  chan[NR][C_RSPOUT].cnt > 0 & space(NR, C_RSPIN, 1) & space(NR, C_DATIN, 1)
==>
var msg: Msg; l: Line;
begin
  msg := chan[NR][C_RSPOUT].m[0];
  pop(NR, C_RSPOUT);
  l := msg.line;
  switch msg.kind
  case K_COMP:
    switch hpend[l]
    case P_CU:
      if hst[l] != H_S | msg.grant != G_UNIQUE then
        error "clean-unique completion without a shared copy";
      endif;
      if !acceptable(l, hval[l]) then
        error "clean-unique keeps a stale copy";
      endif;
      hst[l] := H_E;
      sendRsp(NR, C_RSPIN, K_ACK, l, msg.vt, G_NONE);
    case P_WB:
      if hst[l] != H_I then
        error "stale writeback completion while the host holds dirty data";
      endif;
      if msg.grant != G_NONE then
        error "writeback completion with a grant";
      endif;
    case P_EV:
      if msg.grant != G_NONE then
        error "evict completion with a grant";
      endif;
    else
      error "unexpected completion at the host";
    endswitch;
    hpend[l] := P_NONE;
  case K_DATAREQ:
    if hpend[l] != P_WB | hst[l] != H_M then
      error "unexpected data request at the host";
    endif;
    sendData(NR, C_DATIN, l, msg.vt, G_NONE, hval[l]);
    hst[l] := H_I;
    undefine hval[l];
    hpend[l] := P_NONE;
  else
    error "unexpected response kind at the host";
  endswitch;
end;

rule "host takes data"
  chan[NR][C_DATOUT].cnt > 0 & space(NR, C_RSPIN, 1)
==>
var msg: Msg; l: Line;
begin
  msg := chan[NR][C_DATOUT].m[0];
  pop(NR, C_DATOUT);
  l := msg.line;
  if hst[l] != H_I then
    error "data for a line the host still holds";
  endif;
  switch hpend[l]
  case P_RS:
    if msg.grant != G_SHARED then
      error "read-shared granted wrongly";
    endif;
    hst[l] := H_S;
  case P_RU, P_CU:
    if msg.grant != G_UNIQUE then
      error "unique read granted wrongly";
    endif;
    hst[l] := H_E;
  else
    error "unexpected data at the host";
  endswitch;
  if !acceptable(l, msg.val) then
    error "host read returned stale data";
  endif;
  hval[l] := msg.val;
  hpend[l] := P_NONE;
  sendRsp(NR, C_RSPIN, K_ACK, l, msg.vt, G_NONE);
end;

-- Region receives

ruleset r: Region do

  rule "region takes a recall"
    chan[r][C_SNP].cnt > 0 & space(r, C_RSPIN, 1) & space(r, C_DATIN, 1)
  ==>
  var msg: Msg; l: Line;
  begin
    msg := chan[r][C_SNP].m[0];
    pop(r, C_SNP);
    l := msg.line;
    if rst[r][l] = R_OD then
      sendRsp(r, C_RSPIN, K_SNPACKDATA, l, msg.vt, G_NONE);
      sendData(r, C_DATIN, l, msg.vt, G_NONE, rval[r][l]);
    else
      sendRsp(r, C_RSPIN, K_SNPACK, l, msg.vt, G_NONE);
    endif;
    rst[r][l] := R_I;
    undefine rval[r][l];
  end;

  rule "region takes a response"
    chan[r][C_RSPOUT].cnt > 0 & space(r, C_DATIN, 1)
  ==>
  var msg: Msg; l: Line;
  begin
    msg := chan[r][C_RSPOUT].m[0];
    pop(r, C_RSPOUT);
    l := msg.line;
    switch msg.kind
    case K_COMP:
      switch rpend[r][l]
      case P_WB:
        if rst[r][l] != R_I then
          error "stale writeback completion while the region holds dirty data";
        endif;
      case P_EV:
      else
        error "unexpected completion at a region";
      endswitch;
      if msg.grant != G_NONE then
        error "region completion with a grant";
      endif;
      rpend[r][l] := P_NONE;
    case K_DATAREQ:
      switch rpend[r][l]
      case P_WB:
        if rst[r][l] != R_OD then
          error "data request for a writeback the region no longer holds";
        endif;
        sendData(r, C_DATIN, l, msg.vt, G_NONE, rval[r][l]);
        rst[r][l] := R_I;
        undefine rval[r][l];
      case P_WP:
        sendData(r, C_DATIN, l, msg.vt, G_NONE, 0);
      else
        error "unexpected data request at a region";
      endswitch;
      rpend[r][l] := P_NONE;
    else
      error "unexpected response kind at a region";
    endswitch;
  end;

  rule "region takes data"
    chan[r][C_DATOUT].cnt > 0 & space(r, C_RSPIN, 1)
  ==>
  var msg: Msg; l: Line;
  begin
    msg := chan[r][C_DATOUT].m[0];
    pop(r, C_DATOUT);
    l := msg.line;
    if rpend[r][l] != P_RO | rst[r][l] != R_I | msg.grant != G_OWNED then
      error "unexpected data at a region";
    endif;
    if !acceptable(l, msg.val) then
      error "region read returned stale data";
    endif;
    rst[r][l] := R_O;
    rval[r][l] := msg.val;
    rpend[r][l] := P_NONE;
    sendRsp(r, C_RSPIN, K_ACK, l, msg.vt, G_NONE);
  end;

end;

-- Home: ingress

ruleset p: Port do

  rule "home takes a request"
    chan[p][C_REQ].cnt > 0
  ==>
  var msg: Msg;
  begin
    msg := chan[p][C_REQ].m[0];
    pop(p, C_REQ);
    wlPush(msg.line, p, msg.op);
    if p != NR then
      if ctl[p] = RC_ACTIVE then
        cred[p] := cred[p] + 1;
      endif;
    endif;
  end;

  rule "home takes a response"
    chan[p][C_RSPIN].cnt > 0
  ==>
  var msg: Msg; l: Line;
  begin
    msg := chan[p][C_RSPIN].m[0];
    pop(p, C_RSPIN);
    l := msg.line;
    if msg.vt then
      if vb.st != V_SNP | !snoopOpen(vb.snp) | vb.snpport != p | vb.e.line != l then
        error "response for an idle victim tracker";
      endif;
      switch msg.kind
      case K_SNPACK:
        if vb.snp != S_SENT then
          error "unexpected snoop acknowledge at the victim tracker";
        endif;
        vb.snp := S_DONE;
      case K_SNPACKDATA:
        if vb.snp = S_SENT then
          vb.snp := S_GOTACK;
        elsif vb.snp = S_GOTDATA then
          vb.snp := S_DONE;
        else
          error "unexpected snoop data acknowledge at the victim tracker";
        endif;
      else
        error "unexpected response at the victim tracker";
      endswitch;
    else
      if !txn[l].active then
        error "response for an idle tracker";
      endif;
      switch msg.kind
      case K_ACK:
        if !txn[l].ackwait | txn[l].port != p then
          error "unexpected acknowledge";
        endif;
        txn[l].ackwait := false;
      case K_SNPACK:
        if txn[l].snp != S_SENT | txn[l].snpport != p then
          error "unexpected snoop acknowledge";
        endif;
        txn[l].snp := S_DONE;
      case K_SNPACKDATA:
        if !snoopOpen(txn[l].snp) | txn[l].snpport != p then
          error "unexpected snoop data acknowledge";
        endif;
        if txn[l].snp = S_SENT then
          txn[l].snp := S_GOTACK;
        elsif txn[l].snp = S_GOTDATA then
          txn[l].snp := S_DONE;
        else
          error "unexpected snoop data acknowledge";
        endif;
      else
        error "unexpected response kind at the home";
      endswitch;
    endif;
  end;

  rule "home takes data"
    chan[p][C_DATIN].cnt > 0
  ==>
  var msg: Msg; l: Line; snoopData: boolean; writeData: boolean;
  begin
    msg := chan[p][C_DATIN].m[0];
    pop(p, C_DATIN);
    l := msg.line;
    if msg.vt then
      if vb.st != V_SNP | !snoopOpen(vb.snp) | vb.snpport != p | vb.e.line != l then
        error "data for an idle victim tracker";
      endif;
      if vb.snp = S_SENT then
        vb.snp := S_GOTDATA;
      elsif vb.snp = S_GOTACK then
        vb.snp := S_DONE;
      else
        error "unexpected data at the victim tracker";
      endif;
      vb.dirty := true;
      vb.slot := msg.val;
    else
      if !txn[l].active then
        error "data for an idle tracker";
      endif;
      snoopData := (txn[l].snp = S_SENT | txn[l].snp = S_GOTACK) & txn[l].snpport = p;
      writeData := txn[l].port = p & txn[l].dreq = D_WAIT;
      if snoopData & writeData then
        error "data is ambiguous";
      elsif snoopData then
        if txn[l].snp = S_SENT then
          txn[l].snp := S_GOTDATA;
        else
          txn[l].snp := S_DONE;
        endif;
        txn[l].dirty := true;
        txn[l].slot := msg.val;
      elsif writeData then
        if txn[l].op = OP_WP then
          -- Merge the partial write over the line
          if txn[l].slot = POISON() then
            if !maypoison[l] then
              error "write-partial merged over poison that was never allowed";
            endif;
            latest[l] := latest[l] + 1;
          else
            if txn[l].slot != latest[l] then
              error "write-partial merged over stale data";
            endif;
            latest[l] := latest[l] + 1;
            txn[l].slot := latest[l];
            maypoison[l] := false;
          endif;
        else
          txn[l].slot := msg.val;
        endif;
        txn[l].dirty := true;
        txn[l].dreq := D_DONE;
      else
        error "unexpected data at the home";
      endif;
    endif;
  end;

end;

-- Home: line transactions

ruleset l: Line do

  rule "home decides"
    !txn[l].active & wl[l].cnt > 0 & !parked[l] &
    forall q: Port do space(q, C_SNP, 1) end
  ==>
  begin
    if inVictim(l) then
      parked[l] := true;
    else
      decide(l);
    endif;
  end;

  rule "home answers"
    txn[l].active & !txn[l].sent & (txn[l].snp = S_NONE | txn[l].snp = S_DONE) &
    space(txn[l].port, C_RSPOUT, 1) & space(txn[l].port, C_DATOUT, 1)
  ==>
  var p: Port;
  begin
    p := txn[l].port;
    if txn[l].cancel then
      -- A cancelled read-own or write-partial sends nothing and drops its claim
      if txn[l].op = OP_RO then
        if inSram(l) & sf.ov & sf.own = p then
          if sf.hp then
            error "owner and host both listed";
          endif;
          undefine sf;
          sf.valid := false;
        endif;
        if inVictim(l) & vb.e.ov & vb.e.own = p then
          vb.e.ov := false;
          undefine vb.e.own;
        endif;
      endif;
    else
      switch txn[l].ans
      case A_DATA:
        sendData(p, C_DATOUT, l, false, txn[l].grant, txn[l].slot);
        txn[l].ackwait := true;
      case A_COMP:
        sendRsp(p, C_RSPOUT, K_COMP, l, false, txn[l].grant);
        if txn[l].op = OP_CU then
          txn[l].ackwait := true;
        endif;
      case A_DATAREQ:
        sendRsp(p, C_RSPOUT, K_DATAREQ, l, false, G_NONE);
        txn[l].dreq := D_WAIT;
      endswitch;
    endif;
    txn[l].sent := true;
  end;

  rule "home ends a transaction"
    txn[l].active & txn[l].sent & (txn[l].snp = S_NONE | txn[l].snp = S_DONE) &
    txn[l].dreq != D_WAIT & !txn[l].ackwait
  ==>
  var p: Port;
  begin
    p := txn[l].port;
    if txn[l].dirty then
      mem[l] := txn[l].slot;
    endif;
    if recallAfterEnd(l) then
      wlPush(l, p, OP_WALK);
    endif;
    undefine txn[l];
    txn[l].active := false;
  end;

end;

-- Home: victim tracker

rule "victim tracker sees its line's transaction end"
  vb.st = V_WAIT & !txn[vb.e.line].active
==>
begin
  vb.st := V_GO;
end;

rule "victim tracker snoops"
  vb.st = V_GO & forall q: Port do space(q, C_SNP, 1) end
==>
var l: Line;
begin
  l := vb.e.line;
  vb.st := V_SNP;
  vb.snp := S_NONE;
  if vb.e.ov then
    if ctl[vb.e.own] = RC_FAILED then
      vb.snp := S_DONE;
      vb.dirty := true;
      vb.slot := POISON();
    else
      vb.snp := S_SENT;
      vb.snpport := vb.e.own;
      sendSnoop(vb.e.own, l, true);
    endif;
  elsif vb.e.hp then
    vb.snp := S_SENT;
    vb.snpport := NR;
    sendSnoop(NR, l, true);
  endif;
end;

rule "victim tracker frees its slot"
  vb.st = V_SNP & (vb.snp = S_NONE | vb.snp = S_DONE)
==>
var l: Line;
begin
  l := vb.e.line;
  if vb.dirty then
    mem[l] := vb.slot;
  endif;
  undefine vb;
  vb.st := V_FREE;
  parked[l] := false;
end;

-- Region control

ruleset r: Region do

  rule "software quiesces a region"
    QUIESCE & ctl[r] = RC_ACTIVE & !quiesced[r]
  ==>
  begin
    quiesced[r] := true;
    ctl[r] := RC_QUIESCING;
    walk[r] := W_PENDING;
  end;

  rule "walk reads the set"
    walk[r] = W_PENDING &
    (ctl[r] = RC_FAILED |
     (ctl[r] = RC_QUIESCING & chan[r][C_REQ].cnt = 0 & !wlHasRequest(r) & !txnOfRegion(r)))
  ==>
  begin
    if sf.valid & sf.ov & sf.own = r then
      wlPush(sf.line, r, OP_WALK);
    endif;
    walk[r] := W_DONE;
  end;

  rule "region isolated"
    ctl[r] = RC_QUIESCING & walk[r] = W_DONE & !wlHasWalk(r) & !wlHasRequest(r) &
    !txnOfRegion(r) & chan[r][C_REQ].cnt = 0 & !waitsOnRegion(r) &
    !(vb.st != V_FREE & vb.e.ov & vb.e.own = r) &
    (FIX_QUIESCE_OUTBOUND ->
      (chan[r][C_SNP].cnt = 0 & chan[r][C_RSPOUT].cnt = 0 & chan[r][C_DATOUT].cnt = 0))
  ==>
  begin
    for l: Line do
      if rst[r][l] != R_I then
        error "region isolated while it holds a line";
      endif;
      if rpend[r][l] != P_NONE then
        error "region isolated with a request unanswered";
      endif;
    end;
    if namesRegion(r) then
      error "region isolated while the filter names it";
    endif;
    ctl[r] := RC_ISOLATED;
    walk[r] := W_IDLE;
  end;

  rule "region times out"
    FAIL & (ctl[r] = RC_ACTIVE | ctl[r] = RC_QUIESCING) & waitsOnRegion(r) & !failed[r]
  ==>
  begin
    failed[r] := true;
    failRegion(r);
  end;

  rule "scrub ends"
    ctl[r] = RC_FAILED & walk[r] = W_DONE & !wlHasWalk(r) & !waitsOnRegion(r) &
    !(vb.st != V_FREE & vb.e.ov & vb.e.own = r)
  ==>
  begin
    if namesRegion(r) then
      error "scrub ended while the filter names the region";
    endif;
    walk[r] := W_IDLE;
    scrubbed[r] := true;
  end;

  rule "software enables a region"
    (ctl[r] = RC_ISOLATED | (ctl[r] = RC_FAILED & scrubbed[r])) & !reenabled[r]
  ==>
  begin
    reenabled[r] := true;
    -- Inbound messages of the old epoch are dropped at the port, outbound
    -- ones carry no epoch and stay
    flush(r, C_REQ);
    flush(r, C_RSPIN);
    flush(r, C_DATIN);
    for l: Line do
      if rst[r][l] != R_I | rpend[r][l] != P_NONE then
        error "region enabled with state left over";
      endif;
    end;
    ctl[r] := RC_ACTIVE;
    scrubbed[r] := false;
    cred[r] := CRED;
  end;

end;

-- Properties

invariant "at most one owner"
  forall l: Line do
    ((hst[l] = H_E | hst[l] = H_M) ->
      forall r: Region do rst[r][l] = R_I end) &
    (hst[l] = H_S -> forall r: Region do rst[r][l] = R_I end) &
    forall r: Region do
      rst[r][l] != R_I -> forall q: Region do q = r | rst[q][l] = R_I end
    end
  end;

invariant "filter includes every held line"
  forall l: Line do
    ((hst[l] != H_I & hpend[l] != P_WB) -> (hostListed(l) | snoopInFlight(NR, l))) &
    forall r: Region do
      ((rst[r][l] != R_I & rpend[r][l] != P_WB) -> (regionListed(r, l) | snoopInFlight(r, l)))
    end
  end;

invariant "held data is current"
  forall l: Line do
    (hst[l] != H_I -> acceptable(l, hval[l])) &
    forall r: Region do
      rst[r][l] != R_I -> acceptable(l, rval[r][l])
    end
  end;

invariant "filter row is well formed"
  (sf.valid -> (sf.ov != sf.hp)) &
  (vb.st != V_FREE -> !(vb.e.ov & vb.e.hp)) &
  !(sf.valid & vb.st != V_FREE & sf.line = vb.e.line);

invariant "isolated region is empty"
  forall r: Region do
    ctl[r] = RC_ISOLATED -> (!namesRegion(r) & forall l: Line do rst[r][l] = R_I end)
  end;

-- Progress: every rule but this one changes the state and is bounded, so a
-- run that cannot reach a settled state ends where no rule is enabled, which
-- the checker reports as a deadlock

function settled(): boolean;
begin
  for l: Line do
    if hpend[l] != P_NONE | txn[l].active | wl[l].cnt > 0 then
      return false;
    endif;
    for r: Region do
      if rpend[r][l] != P_NONE then
        return false;
      endif;
    end;
  end;
  for p: Port do
    for c: Chan do
      if chan[p][c].cnt > 0 then
        return false;
      endif;
    end;
  end;
  for r: Region do
    if ctl[r] = RC_QUIESCING | (ctl[r] = RC_FAILED & !scrubbed[r]) then
      return false;
    endif;
  end;
  return vb.st = V_FREE;
end;

rule "everything answered"
  settled()
==>
begin
end;

-- Reachability of the cases the properties are meant for. A cover of a
-- feature that the configuration leaves out is met trivially.

cover "a victim is made"
  NL = 1 | vb.st != V_FREE;

cover "a request parks on the victim"
  NL = 1 | exists l: Line do parked[l] end;

cover "a host writeback crosses a snoop"
  exists l: Line do hpend[l] = P_WB & hst[l] = H_I end;

cover "a clean-unique crosses a snoop"
  exists l: Line do hpend[l] = P_CU & hst[l] = H_I end;

cover "a region writeback crosses a recall"
  exists r: Region do exists l: Line do rpend[r][l] = P_WB & rst[r][l] = R_I end end;

cover "a write-partial is merged"
  !WRITE_PARTIAL | exists l: Line do txn[l].active & txn[l].op = OP_WP & txn[l].dreq = D_DONE end;

cover "the host holds poisoned data"
  !FAIL | exists l: Line do hst[l] != H_I & hval[l] = POISON() end;

cover "a region is isolated after a quiesce"
  !QUIESCE | exists r: Region do ctl[r] = RC_ISOLATED end;

cover "a region fails"
  !FAIL | exists r: Region do ctl[r] = RC_FAILED end;

cover "a decided request of a failed region is cancelled"
  !FAIL | NL = 1 | exists l: Line do txn[l].active & txn[l].cancel end;

cover "the scrub poisons a line"
  !FAIL | exists l: Line do
    txn[l].active & txn[l].op = OP_WALK & txn[l].dirty & txn[l].slot = POISON()
  end;

cover "a victim is written back poisoned"
  !FAIL | NL = 1 | (vb.st = V_SNP & vb.dirty & vb.slot = POISON());
