-- Scan packet protocol at packet level: tester, lossy pad link, head, one node.
-- The tester streams CONFIG, patterns and FLUSH without waiting, learns of a loss
-- only from later returns, and recovers as the interface specification says. The
-- node compares what its chains unload against the tester's expected data, with the
-- last shifts of each pattern compared in the next packet (the response lag).

const
  NPAT: 3;        -- captured patterns 0 .. NPAT-1; pattern NPAT is the final unload
  QMAX: 2;        -- packets on the pad link at once
  OMAX: 5;        -- packets the tester has sent and not yet matched
  MAXERR: 2;      -- corrupted packets per run

type
  pat_t: 0..NPAT;
  op_t: enum { OP_CONFIG, OP_PATTERN, OP_FLUSH, OP_STATUS };
  kind_t: enum { T_NONE, T_UNKNOWN, T_STIM, T_RESP };
  token_t: record
    kind: kind_t;
    pat: pat_t;
  end;
  pkt_t: record
    op: op_t;
    pat: pat_t;
    discard: boolean;
    exp_a: token_t;
    exp_b: token_t;
    hdr_bad: boolean;
    crc_bad: boolean;
    geom: 0..1;
  end;
  ret_t: record
    op: op_t;
    pat: pat_t;
    commit: boolean;
    problem: boolean;
    unconf: boolean;
  end;
  sent_t: record
    op: op_t;
    pat: pat_t;
  end;
  mode_t: enum { M_SEND, M_PROBE, M_CONFIG, M_DONE };

var
  -- pad link and return path, both in order
  link: array [0..QMAX-1] of pkt_t;
  link_n: 0..QMAX;
  back: array [0..OMAX-1] of ret_t;
  back_n: 0..OMAX;
  errors: 0..MAXERR;

  -- head
  configured: boolean;
  resync: boolean;
  dropped: boolean;

  -- node; the head starts configured with an older geometry
  geom: 0..1;
  chain: token_t;
  pend_b: token_t;
  sticky_fail: boolean;
  done_a: array [pat_t] of boolean;
  done_b: array [pat_t] of boolean;

  -- tester
  mode: mode_t;
  next_pat: 0..NPAT+2;    -- NPAT+1 is FLUSH, NPAT+2 is the end of the script
  next_discard: boolean;
  prev: token_t;          -- last pattern sent, as RESP or NONE
  prev_discard: boolean;
  prevprev: token_t;
  outstanding: array [0..OMAX-1] of sent_t;
  out_n: 0..OMAX;
  first_bad: 0..NPAT+2;   -- earliest script item not confirmed since the last restart
  probe_sent: boolean;
  config_lost: boolean;

procedure clear_token(var t: token_t);
begin
  t.kind := T_NONE;
  undefine t.pat;
end;

procedure set_token(var t: token_t; k: kind_t; p: pat_t);
begin
  t.kind := k;
  t.pat := p;
end;

function same(a: token_t; b: token_t): boolean;
begin
  if a.kind != b.kind then return false; endif;
  if a.kind = T_NONE | a.kind = T_UNKNOWN then return true; endif;
  return a.pat = b.pat;
end;

procedure send(p: pkt_t);
begin
  assert link_n < QMAX "link overflow";
  assert out_n < OMAX "outstanding overflow";
  link[link_n] := p;
  link_n := link_n + 1;
  outstanding[out_n].op := p.op;
  outstanding[out_n].pat := p.pat;
  out_n := out_n + 1;
end;

procedure pop_link();
begin
  for i: 0..QMAX-2 do
    link[i] := link[i+1];
  endfor;
  undefine link[QMAX-1];
  link_n := link_n - 1;
end;

procedure give_back(op: op_t; p: pat_t; commit: boolean);
begin
  assert back_n < OMAX "return overflow";
  back[back_n].op := op;
  back[back_n].pat := p;
  back[back_n].commit := commit;
  back[back_n].problem := !commit | resync | !configured | dropped;
  back[back_n].unconf := !configured;
  back_n := back_n + 1;
  dropped := false;
end;

-- a compare: expected NONE masks it out; anything else must match
procedure compare(got: token_t; expect: token_t; var fail: boolean);
begin
  if expect.kind != T_NONE & !same(got, expect) then
    fail := true;
  endif;
end;

-- node: one forwarded PATTERN with its commit known at the trailer
procedure node_pattern(p: pkt_t; commit: boolean);
var unload: token_t; fail: boolean;
begin
  unload := chain;
  fail := false;
  if !p.discard then
    compare(unload, p.exp_a, fail);
    if pend_b.kind != T_NONE then
      compare(pend_b, p.exp_b, fail);
    endif;
  endif;
  -- chains shifted whatever the trailer says; under the wrong geometry they
  -- hold bits of no pattern
  if p.geom != geom then
    set_token(chain, T_UNKNOWN, 0);
    undefine chain.pat;
    clear_token(pend_b);
  elsif commit then
    if !p.discard then
      if fail then sticky_fail := true; endif;
      if unload.kind = T_RESP & same(unload, p.exp_a) then done_a[unload.pat] := true; endif;
      if pend_b.kind = T_RESP & same(pend_b, p.exp_b) then done_b[pend_b.pat] := true; endif;
      pend_b := unload;
    else
      clear_token(pend_b);
    endif;
    if p.pat < NPAT then
      set_token(chain, T_RESP, p.pat);
    else
      set_token(chain, T_STIM, p.pat);
    endif;
  else
    clear_token(pend_b);
    set_token(chain, T_STIM, p.pat);
  endif;
end;

procedure node_flush(p: pkt_t; commit: boolean);
var fail: boolean;
begin
  fail := false;
  if pend_b.kind != T_NONE then
    compare(pend_b, p.exp_b, fail);
  endif;
  if commit then
    if fail then sticky_fail := true; endif;
    if pend_b.kind = T_RESP & same(pend_b, p.exp_b) then done_b[pend_b.pat] := true; endif;
  endif;
  clear_token(pend_b);
end;

-- tester: next script item with its expected data
procedure tester_send_next();
var p: pkt_t;
begin
  undefine p;
  p.hdr_bad := false;
  p.crc_bad := false;
  p.discard := false;
  p.geom := 1;
  clear_token(p.exp_a);
  clear_token(p.exp_b);
  if next_pat <= NPAT then
    p.op := OP_PATTERN;
    p.pat := next_pat;
    p.discard := next_discard;
    if !next_discard then
      p.exp_a := prev;
      if !prev_discard then p.exp_b := prevprev; endif;
    endif;
    prevprev := prev;
    if next_pat < NPAT then
      set_token(prev, T_RESP, next_pat);
    else
      clear_token(prev);
    endif;
    prev_discard := next_discard;
    next_discard := false;
  else
    p.op := OP_FLUSH;
    p.pat := 0;
    if !prev_discard then p.exp_b := prevprev; endif;
  endif;
  next_pat := next_pat + 1;
  send(p);
end;

procedure tester_problem(item: 0..NPAT+2);
begin
  if item < first_bad then first_bad := item; endif;
  if mode = M_SEND then
    mode := M_PROBE;
    probe_sent := false;
  endif;
end;

procedure tester_restart();
var from: 0..NPAT+2;
begin
  if first_bad >= 2 then from := first_bad - 2; else from := 0; endif;
  if from > NPAT then from := NPAT; endif;
  next_pat := from;
  next_discard := true;
  clear_token(prev);
  clear_token(prevprev);
  prev_discard := true;
  first_bad := NPAT + 2;
  mode := M_SEND;
end;

function item_of(op: op_t; p: pat_t): 0..NPAT+2;
begin
  if op = OP_FLUSH then return NPAT + 1; endif;
  return p;
end;

startstate
begin
  undefine link;
  link_n := 0;
  undefine back;
  back_n := 0;
  errors := 0;
  configured := true;
  geom := 0;
  resync := false;
  dropped := false;
  set_token(chain, T_UNKNOWN, 0);
  undefine chain.pat;
  clear_token(pend_b);
  sticky_fail := false;
  for i: pat_t do done_a[i] := false; done_b[i] := false; endfor;
  mode := M_CONFIG;
  next_pat := 0;
  next_discard := true;
  clear_token(prev);
  clear_token(prevprev);
  prev_discard := true;
  undefine outstanding;
  out_n := 0;
  first_bad := 0;
  probe_sent := false;
  config_lost := false;
end;

-- tester sends the configuration (at start and after losing it)
rule "tester config"
  mode = M_CONFIG & link_n < QMAX & out_n < OMAX
==>
var p: pkt_t;
begin
  undefine p;
  p.op := OP_CONFIG;
  p.pat := 0;
  p.discard := false;
  clear_token(p.exp_a);
  clear_token(p.exp_b);
  p.hdr_bad := false;
  p.crc_bad := false;
  p.geom := 1;
  send(p);
  -- stream on at once: the chains hold unknown data, so the set starts over
  first_bad := 0;
  tester_restart();
end;

rule "tester streams"
  mode = M_SEND & next_pat <= NPAT + 1 & link_n < QMAX & out_n < OMAX
==>
begin
  tester_send_next();
end;

rule "tester probes"
  mode = M_PROBE & !probe_sent & link_n < QMAX & out_n < OMAX
==>
var p: pkt_t;
begin
  undefine p;
  p.op := OP_STATUS;
  p.pat := 0;
  p.discard := false;
  clear_token(p.exp_a);
  clear_token(p.exp_b);
  p.hdr_bad := false;
  p.crc_bad := false;
  p.geom := 1;
  send(p);
  probe_sent := true;
end;

-- the pad link corrupts a packet's header or payload
ruleset i: 0..QMAX-1 do
  rule "corrupt header"
    i < link_n & errors < MAXERR & !link[i].hdr_bad & !link[i].crc_bad
  ==>
  begin
    link[i].hdr_bad := true;
    errors := errors + 1;
  end;

  rule "corrupt payload"
    i < link_n & errors < MAXERR & !link[i].hdr_bad & !link[i].crc_bad
  ==>
  begin
    link[i].crc_bad := true;
    errors := errors + 1;
  end;
endruleset;

-- head and node take the oldest packet
rule "head"
  link_n > 0 & back_n < OMAX
==>
var p: pkt_t; commit: boolean;
begin
  p := link[0];
  pop_link();
  commit := !p.crc_bad;
  if p.hdr_bad then
    -- the opcode cannot be trusted, so a CONFIG may have been lost
    configured := false;
    resync := true;
    dropped := true;
  else
    switch p.op
    case OP_CONFIG:
      if commit then
        configured := true;
        resync := false;
        geom := p.geom;
        clear_token(pend_b);
        give_back(p.op, p.pat, true);
      else
        configured := false;
        dropped := true;
      endif;
    case OP_STATUS:
      give_back(p.op, p.pat, commit);
    case OP_PATTERN:
      if !configured | (resync & !p.discard) then
        dropped := true;
      else
        if p.discard then resync := false; endif;
        if !commit then resync := true; endif;
        node_pattern(p, commit);
        give_back(p.op, p.pat, commit);
      endif;
    case OP_FLUSH:
      if !configured | resync then
        dropped := true;
      else
        if !commit then resync := true; endif;
        node_flush(p, commit);
        give_back(p.op, p.pat, commit);
      endif;
    endswitch;
  endif;
end;

-- tester reads the oldest return and matches it with what it sent
rule "tester reads"
  back_n > 0
==>
var r: ret_t; matched: boolean;
begin
  r := back[0];
  for i: 0..OMAX-2 do back[i] := back[i+1]; endfor;
  undefine back[OMAX-1];
  back_n := back_n - 1;

  -- sent items ahead of the match never came back: they were dropped
  matched := false;
  while !matched do
    assert out_n > 0 "a return that the tester did not send";
    if outstanding[0].op = r.op & (r.op != OP_PATTERN | outstanding[0].pat = r.pat) then
      matched := true;
    else
      if outstanding[0].op = OP_PATTERN | outstanding[0].op = OP_FLUSH then
        tester_problem(item_of(outstanding[0].op, outstanding[0].pat));
      elsif outstanding[0].op = OP_CONFIG then
        config_lost := true;
        tester_problem(0);
      endif;
    endif;
    for i: 0..OMAX-2 do outstanding[i] := outstanding[i+1]; endfor;
    undefine outstanding[OMAX-1];
    out_n := out_n - 1;
  endwhile;

  switch r.op
  case OP_CONFIG:
  case OP_STATUS:
    if mode = M_PROBE & probe_sent then
      if r.unconf | config_lost then
        config_lost := false;
        mode := M_CONFIG;
      else
        tester_restart();
      endif;
    endif;
  else
    if r.problem then
      tester_problem(item_of(r.op, r.pat));
    endif;
  endswitch;
end;

-- nothing in flight and still waiting: the tester times out, so all it waits for was dropped
rule "tester timeout"
  link_n = 0 & back_n = 0 & out_n > 0
==>
begin
  for i: 0..OMAX-1 do
    if i < out_n & (outstanding[i].op = OP_PATTERN | outstanding[i].op = OP_FLUSH) then
      tester_problem(item_of(outstanding[i].op, outstanding[i].pat));
    endif;
  endfor;
  undefine outstanding;
  out_n := 0;
  if mode = M_PROBE then
    probe_sent := false;
  endif;
end;

rule "tester finishes"
  mode = M_SEND & next_pat = NPAT + 2 & out_n = 0 & link_n = 0 & back_n = 0
==>
begin
  mode := M_DONE;
end;

invariant "no false fail"
  !sticky_fail;

invariant "every response compared when done"
  mode = M_DONE -> forall p: 0..NPAT-1 do done_a[p] & done_b[p] endforall;

rule "done"
  mode = M_DONE
==>
begin
end;
