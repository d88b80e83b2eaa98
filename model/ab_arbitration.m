-- A/B line arbitration of one venue.
-- Both lines carry the same three packets in order. Each copy can arrive whole, be dropped,
-- be cut by a lock loss after any number of messages, fail its FCS, or fail its FCS with a
-- corrupted sequence number. Lines run at independent speeds, the hold timer can expire at any
-- time while a packet waits, and a line buffer holds two packets. A line is full when both its
-- packets have ended, which stands for the 926 rows of ended packets in the design.

const
  NSEQ: 4;       -- sequence numbers 0 to 3
  NPKT: 3;
  BUF: 2;
  BIG: 7;        -- sequence number seen in a packet whose header was corrupted

type
  seq_t: 0..BIG;
  cnt_t: 0..2;
  pkt_t: 0..NPKT;
  line_t: 0..1;
  slot_t: 0..BUF-1;
  fill_t: 0..BUF;
  kind_t: enum {GOOD, DROP, CUT, BADFCS, BADSEQ};
  verdict_t: enum {PENDING, VGOOD, VBAD};

  entry_t: record
    pkt: 0..NPKT-1;
    kind: kind_t;
    arrived: cnt_t;
    ended: boolean;
    verdict: verdict_t;
  end;

  line_state_t: record
    sent: pkt_t;
    down: boolean;
    fill: fill_t;
    buf: array [slot_t] of entry_t;
  end;

var
  line: array [line_t] of line_state_t;
  expected: seq_t;
  active: boolean;
  active_line: line_t;
  delivered_any: boolean;
  last_delivered: seq_t;
  decided: array [0..NSEQ-1] of boolean;
  gap: array [0..NSEQ-1] of boolean;
  tainted: array [0..NSEQ-1] of boolean;
  carried_good: array [0..NSEQ-1] of boolean;
  lossy_gap: boolean;

function first_of(p: pkt_t): seq_t;
begin
  if p = 0 then return 0; endif;
  if p = 1 then return 2; endif;
  return 3;
end;

function count_of(p: pkt_t): cnt_t;
begin
  if p = 0 then return 2; endif;
  return 1;
end;

function seen_first(e: entry_t): seq_t;
begin
  if e.kind = BADSEQ then return BIG; endif;
  return first_of(e.pkt);
end;

procedure pop(l: line_t);
begin
  for i: 0..BUF-2 do
    line[l].buf[i] := line[l].buf[i+1];
  endfor;
  undefine line[l].buf[BUF-1];
  line[l].fill := line[l].fill - 1;
end;

procedure deliver(s: seq_t);
begin
  assert s < NSEQ "a corrupted sequence number reached decision";
  assert !decided[s] "a sequence number reached decision twice";
  assert !gap[s] "a number reported as a gap reached decision";
  if delivered_any then
    assert s > last_delivered "decision out of order";
  endif;
  decided[s] := true;
  delivered_any := true;
  last_delivered := s;
end;

procedure report_gap(from: seq_t; upto: seq_t);
begin
  for s: 0..NSEQ-1 do
    if s >= from & s < upto then
      assert !decided[s] "a decided number reported as a gap";
      gap[s] := true;
    endif;
  endfor;
end;

-- wire side

ruleset l: line_t; k: kind_t do
  rule "start packet"
    line[l].sent < NPKT & line[l].fill < BUF
    & (line[l].fill = 0 | line[l].buf[line[l].fill-1].ended)
  ==>
  begin
    line[l].down := false;
    if k = GOOD then
      for s: 0..NSEQ-1 do
        if s >= first_of(line[l].sent) & s < first_of(line[l].sent) + count_of(line[l].sent) then
          carried_good[s] := true;
        endif;
      endfor;
    endif;
    if k != DROP then
      line[l].buf[line[l].fill].pkt := line[l].sent;
      line[l].buf[line[l].fill].kind := k;
      line[l].buf[line[l].fill].arrived := 0;
      line[l].buf[line[l].fill].ended := false;
      line[l].buf[line[l].fill].verdict := PENDING;
      line[l].fill := line[l].fill + 1;
    endif;
    line[l].sent := line[l].sent + 1;
  end;
endruleset;

ruleset l: line_t do
  rule "message arrives"
    line[l].fill > 0 & !line[l].buf[line[l].fill-1].ended
    & line[l].buf[line[l].fill-1].arrived < count_of(line[l].buf[line[l].fill-1].pkt)
  ==>
  begin
    line[l].buf[line[l].fill-1].arrived := line[l].buf[line[l].fill-1].arrived + 1;
  end;

  rule "lock lost mid-packet"
    line[l].fill > 0 & !line[l].buf[line[l].fill-1].ended
    & line[l].buf[line[l].fill-1].kind = CUT
  ==>
  begin
    line[l].buf[line[l].fill-1].ended := true;
    line[l].buf[line[l].fill-1].verdict := VBAD;
    line[l].down := true;
  end;

  rule "frame ends with its verdict"
    line[l].fill > 0 & !line[l].buf[line[l].fill-1].ended
    & line[l].buf[line[l].fill-1].kind != CUT
    & line[l].buf[line[l].fill-1].arrived = count_of(line[l].buf[line[l].fill-1].pkt)
  ==>
  begin
    line[l].buf[line[l].fill-1].ended := true;
    if line[l].buf[line[l].fill-1].kind = GOOD then
      line[l].buf[line[l].fill-1].verdict := VGOOD;
    else
      line[l].buf[line[l].fill-1].verdict := VBAD;
    endif;
  end;
endruleset;

-- arbiter

ruleset l: line_t do
  rule "packet cut before its header dropped"
    line[l].fill > 0 & line[l].buf[0].arrived = 0 & line[l].buf[0].ended
  ==>
  begin
    pop(l);
  end;

  rule "duplicate dropped"
    !(active & active_line = l) & line[l].fill > 0 & line[l].buf[0].arrived > 0
    & seen_first(line[l].buf[0]) + count_of(line[l].buf[0].pkt) <= expected
  ==>
  begin
    pop(l);
  end;

  rule "packet covering the expected number accepted"
    !active & line[l].fill > 0 & line[l].buf[0].arrived > 0
    & seen_first(line[l].buf[0]) <= expected
    & expected < seen_first(line[l].buf[0]) + count_of(line[l].buf[0].pkt)
  ==>
  begin
    active := true;
    active_line := l;
  end;

  rule "waiting packet with a bad verdict dropped unseen"
    !(active & active_line = l) & line[l].fill > 0 & line[l].buf[0].arrived > 0
    & seen_first(line[l].buf[0]) > expected
    & line[l].buf[0].verdict = VBAD
  ==>
  begin
    pop(l);
  end;

  rule "other line passed, gap declared and waiting packet accepted"
    !active & line[l].fill > 0 & line[l].buf[0].arrived > 0
    & seen_first(line[l].buf[0]) > expected
    & line[l].buf[0].verdict = VGOOD
    & line[1-l].fill > 0 & line[1-l].buf[0].arrived > 0
    & line[1-l].buf[0].verdict = VGOOD
    & seen_first(line[1-l].buf[0]) >= seen_first(line[l].buf[0])
  ==>
  begin
    report_gap(expected, seen_first(line[l].buf[0]));
    expected := seen_first(line[l].buf[0]);
    active := true;
    active_line := l;
  end;

  rule "other line down, gap declared and waiting packet accepted"
    !active & line[l].fill > 0 & line[l].buf[0].arrived > 0
    & seen_first(line[l].buf[0]) > expected
    & line[l].buf[0].verdict = VGOOD
    & line[1-l].down & line[1-l].fill = 0
  ==>
  begin
    lossy_gap := true;
    report_gap(expected, seen_first(line[l].buf[0]));
    expected := seen_first(line[l].buf[0]);
    active := true;
    active_line := l;
  end;

  rule "hold expires, gap declared"
    !active & line[l].fill > 0 & line[l].buf[0].arrived > 0
    & seen_first(line[l].buf[0]) > expected
    & line[l].buf[0].verdict = VGOOD
  ==>
  begin
    lossy_gap := true;
    report_gap(expected, seen_first(line[l].buf[0]));
    expected := seen_first(line[l].buf[0]);
    active := true;
    active_line := l;
  end;

  rule "own line full, gap declared"
    !active & line[l].fill = BUF & line[l].buf[BUF-1].ended & line[l].buf[0].arrived > 0
    & seen_first(line[l].buf[0]) > expected
    & line[l].buf[0].verdict = VGOOD
  ==>
  begin
    lossy_gap := true;
    report_gap(expected, seen_first(line[l].buf[0]));
    expected := seen_first(line[l].buf[0]);
    active := true;
    active_line := l;
  end;
endruleset;

rule "active packet delivers a message"
  active & expected - seen_first(line[active_line].buf[0]) < line[active_line].buf[0].arrived
==>
begin
  deliver(expected);
  expected := expected + 1;
end;

rule "active packet ends"
  active
  & (expected = seen_first(line[active_line].buf[0]) + count_of(line[active_line].buf[0].pkt)
     | (line[active_line].buf[0].ended
        & expected - seen_first(line[active_line].buf[0]) = line[active_line].buf[0].arrived))
  & line[active_line].buf[0].verdict != PENDING
==>
begin
  if line[active_line].buf[0].verdict = VBAD then
    for s: 0..NSEQ-1 do
      if s >= seen_first(line[active_line].buf[0]) & s < expected then
        tainted[s] := true;
      endif;
    endfor;
  endif;
  pop(active_line);
  active := false;
  undefine active_line;
end;

rule "quiescent"
  line[0].sent = NPKT & line[1].sent = NPKT & line[0].fill = 0 & line[1].fill = 0 & !active
==>
begin
end;

startstate
begin
  for l: line_t do
    line[l].sent := 0;
    line[l].down := false;
    line[l].fill := 0;
    undefine line[l].buf;
  endfor;
  expected := 0;
  active := false;
  undefine active_line;
  delivered_any := false;
  last_delivered := 0;
  for s: 0..NSEQ-1 do
    decided[s] := false;
    gap[s] := false;
    tainted[s] := false;
    carried_good[s] := false;
  endfor;
  lossy_gap := false;
end;

invariant "every number below the expected one was decided or reported"
  forall s: 0..NSEQ-1 do
    s < expected -> (decided[s] | gap[s])
  end;

invariant "a number carried whole by either line is decided unless a gap was forced"
  (line[0].sent = NPKT & line[1].sent = NPKT & line[0].fill = 0 & line[1].fill = 0 & !active
   & !lossy_gap)
  -> forall s: 0..NSEQ-1 do carried_good[s] -> decided[s] end;

invariant "the expected number never passes a corrupted header"
  expected <= NSEQ;
