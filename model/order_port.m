-- Sequence allocation on one order port.
-- Two sessions share the port. Each accepts up to two orders (one sequence unit each) in
-- immediate or abortable mode and one session host frame (two units). Every order carries its
-- trigger verdict state (good, bad or pending), and a pending state can turn good or bad at any
-- time. A frame gets its sequence range when it starts. The next frame may start behind a frame
-- that can no longer be aborted (a host frame, or an order stamped good before it started) while
-- that frame's last block still waits to commit, and behind any other order only once its last
-- block has committed. An aborted order returns its range, except an abortable order aborted
-- while its verdict is still pending: it keeps its range and holds its session until its verdict
-- comes, and is then sent again with the same range, or dropped and its range returned. A
-- session host frame whose descriptor names the other order port is refused.

const
  NORD: 2;       -- orders per session
  QDEPTH: 2;     -- session queue entries modelled
  WINDOW: 3;     -- peer window in sequence units
  HOSTLEN: 2;
  MAXSEQ: 4;     -- NORD + HOSTLEN
  PIPE: 2;       -- frames started and not yet committed

type
  sess_t: scalarset(2);
  seq_t: 0..MAXSEQ;
  ord_t: 0..NORD;
  qfill_t: 0..QDEPTH;
  qslot_t: 0..QDEPTH-1;
  len_t: 0..HOSTLEN;
  pfill_t: 0..PIPE;
  pslot_t: 0..PIPE-1;
  kind_t: enum {ORDER, HOSTSESS};
  phase_t: enum {BODY, LASTBLOCK};
  mode_t: enum {IMMEDIATE, ABORTABLE};
  vstate_t: enum {PENDING, GOOD, BAD};
  hostbuf_t: enum {EMPTY, WAITING, RESERVED, DONE};

  order_t: record
    id: ord_t;
    mode: mode_t;
    released: boolean;
    vstate: vstate_t;
  end;

  frame_t: record
    kind: kind_t;
    sess: sess_t;
    seq: seq_t;
    len: len_t;
    order: order_t;
    phase: phase_t;
    final: boolean;        -- can no longer be aborted, so the next frame may allocate
  end;

  session_t: record
    accepted: ord_t;
    fill: qfill_t;
    queue: array [qslot_t] of order_t;
    snd_nxt: seq_t;
    snd_una: seq_t;
    reserved: seq_t;       -- units accepted but not started, plus aborted units not yet released
    aborted_hold: seq_t;
    host: hostbuf_t;
    host_other_port: boolean;
    rcv_nxt: seq_t;        -- exchange side
    last_id: ord_t;        -- last order id the exchange received
    waiting: boolean;      -- an order kept after an abort on a pending verdict
    wseq: seq_t;
    wlen: len_t;
    worder: order_t;
  end;

var
  sess: array [sess_t] of session_t;
  pipe_fill: pfill_t;
  pipe: array [pslot_t] of frame_t;

function in_flight(s: sess_t): seq_t;
begin
  return sess[s].snd_nxt - sess[s].snd_una + sess[s].reserved;
end;

function head_ready(s: sess_t): boolean;
begin
  return sess[s].fill > 0 & sess[s].queue[0].released;
end;

function can_start(): boolean;
begin
  if pipe_fill = 0 then
    return true;
  endif;
  return pipe_fill < PIPE & pipe[pipe_fill-1].phase = LASTBLOCK & pipe[pipe_fill-1].final;
end;

-- risk stage

ruleset s: sess_t; m: mode_t; v: vstate_t do
  rule "order accepted"
    sess[s].accepted < NORD & sess[s].fill < QDEPTH & in_flight(s) + 1 <= WINDOW
  ==>
  begin
    sess[s].queue[sess[s].fill].id := sess[s].accepted + 1;
    sess[s].queue[sess[s].fill].mode := m;
    sess[s].queue[sess[s].fill].released := (m = IMMEDIATE | v = GOOD);
    sess[s].queue[sess[s].fill].vstate := v;
    sess[s].fill := sess[s].fill + 1;
    sess[s].accepted := sess[s].accepted + 1;
    sess[s].reserved := sess[s].reserved + 1;
  end;
endruleset;

-- verdicts

ruleset s: sess_t; q: qslot_t; v: vstate_t do
  rule "verdict of a queued order"
    q < sess[s].fill & sess[s].queue[q].vstate = PENDING & v != PENDING
  ==>
  begin
    sess[s].queue[q].vstate := v;
    if v = GOOD then
      sess[s].queue[q].released := true;
    endif;
  end;
endruleset;

ruleset p: pslot_t; v: vstate_t do
  rule "verdict of an order in flight"
    p < pipe_fill & pipe[p].kind = ORDER & pipe[p].order.vstate = PENDING & v != PENDING
  ==>
  begin
    pipe[p].order.vstate := v;
  end;
endruleset;

ruleset s: sess_t; v: vstate_t do
  rule "verdict of a kept order"
    sess[s].waiting & sess[s].worder.vstate = PENDING & v != PENDING
  ==>
  begin
    sess[s].worder.vstate := v;
  end;
endruleset;

ruleset s: sess_t; q: qslot_t do
  rule "abortable order released"
    q < sess[s].fill & !sess[s].queue[q].released & sess[s].queue[q].vstate != BAD
  ==>
  begin
    sess[s].queue[q].released := true;
  end;
endruleset;

-- host frames

ruleset s: sess_t; other: boolean do
  rule "host frame stored whole"
    sess[s].host = EMPTY
  ==>
  begin
    sess[s].host := WAITING;
    sess[s].host_other_port := other;
  end;
endruleset;

ruleset s: sess_t do
  rule "host frame reserved"
    sess[s].host = WAITING & !sess[s].host_other_port & in_flight(s) + HOSTLEN <= WINDOW
  ==>
  begin
    sess[s].host := RESERVED;
    sess[s].reserved := sess[s].reserved + HOSTLEN;
  end;

  -- a frame that does not fit is refused and its buffer freed, so it can never hold
  -- the buffer that a retransmission needs
  rule "host frame refused"
    sess[s].host = WAITING & (sess[s].host_other_port | in_flight(s) + HOSTLEN > WINDOW)
  ==>
  begin
    sess[s].host := DONE;
    undefine sess[s].host_other_port;
  end;

  rule "exchange acknowledges"
    sess[s].snd_una < sess[s].rcv_nxt
  ==>
  begin
    sess[s].snd_una := sess[s].rcv_nxt;
  end;

  rule "host releases an aborted reservation"
    sess[s].aborted_hold > 0
  ==>
  begin
    sess[s].aborted_hold := sess[s].aborted_hold - 1;
    sess[s].reserved := sess[s].reserved - 1;
  end;

  rule "abortable order dropped on a bad verdict"
    sess[s].fill > 0 & !sess[s].queue[0].released & sess[s].queue[0].vstate = BAD
  ==>
  begin
    for q: 0..QDEPTH-2 do
      sess[s].queue[q] := sess[s].queue[q+1];
    endfor;
    undefine sess[s].queue[QDEPTH-1];
    sess[s].fill := sess[s].fill - 1;
    sess[s].reserved := sess[s].reserved - 1;
  end;
endruleset;


-- port scheduler

procedure start(k: kind_t; s: sess_t; len: len_t; o: order_t);
begin
  assert sess[s].snd_nxt + len - sess[s].snd_una <= WINDOW "a byte beyond the peer window";
  pipe[pipe_fill].kind := k;
  pipe[pipe_fill].phase := BODY;
  pipe[pipe_fill].sess := s;
  pipe[pipe_fill].seq := sess[s].snd_nxt;
  pipe[pipe_fill].len := len;
  sess[s].snd_nxt := sess[s].snd_nxt + len;
  sess[s].reserved := sess[s].reserved - len;
  if k = ORDER then
    pipe[pipe_fill].order := o;
    pipe[pipe_fill].final := (o.vstate = GOOD);
  else
    pipe[pipe_fill].final := true;
  endif;
  pipe_fill := pipe_fill + 1;
end;

ruleset s: sess_t do
  rule "order starts"
    can_start() & head_ready(s) & !sess[s].waiting
  ==>
  var o: order_t;
  begin
    o := sess[s].queue[0];
    for q: 0..QDEPTH-2 do
      sess[s].queue[q] := sess[s].queue[q+1];
    endfor;
    undefine sess[s].queue[QDEPTH-1];
    sess[s].fill := sess[s].fill - 1;
    start(ORDER, s, 1, o);
  end;

  rule "session host frame starts"
    can_start() & sess[s].host = RESERVED & !sess[s].waiting
    & forall t: sess_t do !head_ready(t) end
  ==>
  var o: order_t;
  begin
    sess[s].host := DONE;
    undefine sess[s].host_other_port;
    undefine o;
    start(HOSTSESS, s, HOSTLEN, o);
  end;
endruleset;

-- a kept order is sent again with its own range, which it still holds
ruleset s: sess_t do
  rule "kept order sent again"
    can_start() & sess[s].waiting & sess[s].worder.vstate = GOOD
  ==>
  begin
    pipe[pipe_fill].kind := ORDER;
    pipe[pipe_fill].phase := BODY;
    pipe[pipe_fill].sess := s;
    pipe[pipe_fill].seq := sess[s].wseq;
    pipe[pipe_fill].len := sess[s].wlen;
    pipe[pipe_fill].order := sess[s].worder;
    pipe[pipe_fill].final := true;
    pipe_fill := pipe_fill + 1;
    sess[s].waiting := false;
    undefine sess[s].wseq;
    undefine sess[s].wlen;
    undefine sess[s].worder;
  end;

  rule "kept order dropped"
    sess[s].waiting & sess[s].worder.vstate = BAD
  ==>
  begin
    assert sess[s].snd_nxt = sess[s].wseq + sess[s].wlen "kept range returned after a later allocation";
    sess[s].snd_nxt := sess[s].wseq;
    sess[s].reserved := sess[s].reserved + sess[s].wlen;
    sess[s].aborted_hold := sess[s].aborted_hold + sess[s].wlen;
    sess[s].waiting := false;
    undefine sess[s].wseq;
    undefine sess[s].wlen;
    undefine sess[s].worder;
  end;
endruleset;

rule "body sent"
  pipe_fill > 0 & pipe[pipe_fill-1].phase = BODY
==>
begin
  pipe[pipe_fill-1].phase := LASTBLOCK;
end;

-- commit of the block that carries the last FCS byte, oldest frame first

procedure retire();
begin
  for p: 0..PIPE-2 do
    pipe[p] := pipe[p+1];
  endfor;
  undefine pipe[PIPE-1];
  pipe_fill := pipe_fill - 1;
end;

function aborts(f: frame_t): boolean;
begin
  if f.kind != ORDER then
    return false;
  endif;
  if f.order.mode = ABORTABLE then
    return f.order.vstate != GOOD;
  endif;
  return f.order.vstate = BAD;
end;

rule "last block committed"
  pipe_fill > 0 & pipe[0].phase = LASTBLOCK & !aborts(pipe[0])
==>
var s: sess_t;
begin
  s := pipe[0].sess;
  assert pipe[0].seq = sess[s].rcv_nxt "hole or overlap in the session sequence";
  sess[s].rcv_nxt := sess[s].rcv_nxt + pipe[0].len;
  if pipe[0].kind = ORDER then
    assert pipe[0].order.id > sess[s].last_id "session orders out of trigger order";
    assert !(pipe[0].order.mode = ABORTABLE & pipe[0].order.vstate != GOOD)
      "an abortable order left whole without a good verdict";
    sess[s].last_id := pipe[0].order.id;
  endif;
  retire();
end;

rule "last block aborted"
  pipe_fill > 0 & pipe[0].phase = LASTBLOCK & aborts(pipe[0])
==>
var s: sess_t;
begin
  s := pipe[0].sess;
  assert pipe_fill = 1 "a frame allocated behind a frame that was then aborted";
  assert sess[s].snd_nxt = pipe[0].seq + pipe[0].len "range returned after a later allocation";
  if pipe[0].order.mode = ABORTABLE & pipe[0].order.vstate = PENDING then
    assert !sess[s].waiting "a second kept order in one session";
    sess[s].waiting := true;
    sess[s].wseq := pipe[0].seq;
    sess[s].wlen := pipe[0].len;
    sess[s].worder := pipe[0].order;
  else
    sess[s].snd_nxt := pipe[0].seq;
    sess[s].reserved := sess[s].reserved + pipe[0].len;
    sess[s].aborted_hold := sess[s].aborted_hold + pipe[0].len;
  endif;
  retire();
end;

rule "quiescent"
  pipe_fill = 0
  & forall s: sess_t do
      sess[s].accepted = NORD & sess[s].fill = 0 & sess[s].host = DONE & !sess[s].waiting
      & sess[s].aborted_hold = 0 & sess[s].snd_una = sess[s].rcv_nxt
    end
==>
begin
end;

startstate
begin
  for s: sess_t do
    sess[s].accepted := 0;
    sess[s].fill := 0;
    undefine sess[s].queue;
    sess[s].snd_nxt := 0;
    sess[s].snd_una := 0;
    sess[s].reserved := 0;
    sess[s].aborted_hold := 0;
    sess[s].host := EMPTY;
    undefine sess[s].host_other_port;
    sess[s].rcv_nxt := 0;
    sess[s].last_id := 0;
    sess[s].waiting := false;
    undefine sess[s].wseq;
    undefine sess[s].wlen;
    undefine sess[s].worder;
  endfor;
  pipe_fill := 0;
  undefine pipe;
end;

invariant "the exchange never acknowledges beyond what was sent"
  forall s: sess_t do sess[s].snd_una <= sess[s].snd_nxt end;

invariant "sent data never exceeds the peer window"
  forall s: sess_t do sess[s].snd_nxt - sess[s].snd_una <= WINDOW end;
