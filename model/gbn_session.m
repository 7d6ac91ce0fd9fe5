-- Two-ended go-back-n session with negotiation

const
  SEQ_MOD: 8;
  WINDOW: 2;
  FRAMES: 2;
  FRAMES_LATER: 1;
  SEQ_START: 7;
  RETX_LIMIT: 1;
  CHAN_DEPTH: 3;
  BACK_DEPTH: 2;
  FAULTS: 1;
  RENEGS: 2;
  SESSIONS: 2;
  SESSION_MOD: 2;
  TAG_MOD: 2;
  HAILING: 0;
  BOTTOM_LEVEL: 1;
  TOP_LEVEL: 2;
  LAST_STEP: 2;
  CAUSE_SESSION: 1;
  CAUSE_PARAMS: 2;
  AB: 0;
  BA: 1;

type
  seq_t: 0..SEQ_MOD-1;
  frame_t: 0..FRAMES;
  level_t: 0..TOP_LEVEL;
  step_t: 0..LAST_STEP;
  tag_t: 0..TAG_MOD-1;
  cause_t: CAUSE_SESSION..CAUSE_PARAMS;
  session_t: 0..SESSION_MOD-1;
  epoch_t: 0..SESSIONS;
  dir_t: 0..1;
  depth_t: 0..CHAN_DEPTH;

  kind_t: enum {
    HAIL, HAIL_REPLY, PROPOSAL, ACCEPT, REJECT, CONFIRM, TEARDOWN, PLCW, FRAME
  };

  -- Fields that a kind does not use stay undefined. The param of an accept
  -- or confirm is a ghost, because the words carry only the tag.
  msg_t: record
    kind: kind_t;
    level: level_t;
    session: session_t;
    mark: boolean;
    tag: tag_t;
    param: level_t;
    cause: cause_t;
    seq: seq_t;
    nr: seq_t;
    flag: boolean;
    ghost_frame: frame_t;
    ghost_nr: frame_t;
    ghost_epoch: epoch_t;
  end;

  chan_t: record
    count: depth_t;
    slot: array [0..CHAN_DEPTH-1] of msg_t;
  end;

  caller_state_t: enum {A_IDLE, A_HAIL, A_PROPOSE, A_SWITCH, A_RUN};
  responder_state_t: enum {B_IDLE, B_WAIT, B_SWITCH, B_RUN};

  caller_t: record
    state: caller_state_t;
    level: level_t;
    prev: level_t;
    prev_run: boolean;
    prop: level_t;
    base: level_t;
    step: step_t;
    no_up: boolean;
    tag: tag_t;
    heard: boolean;
    confirming: boolean;
    session: session_t;
    next_session: session_t;
    epoch: epoch_t;
    na: frame_t;
    ns: frame_t;
    vs: frame_t;
    rc: 0..RETX_LIMIT;
    pending: boolean;
    hold: boolean;
    hold_vr: seq_t;
  end;

  responder_t: record
    state: responder_state_t;
    level: level_t;
    prev: level_t;
    prev_run: boolean;
    tag: tag_t;
    heard: boolean;
    confirming: boolean;
    session: session_t;
    epoch: epoch_t;
    vr: frame_t;
    nr: frame_t;
    gap_open: boolean;
    flag_pending: boolean;
    plcw_req: boolean;
  end;

var
  a: caller_t;
  b: responder_t;
  chan: array [dir_t] of chan_t;
  reach: array [dir_t] of level_t;
  refused: level_t;
  faults: 0..FAULTS;
  renegs: 0..RENEGS;
  next_epoch: epoch_t;
  delivered: array [epoch_t] of frame_t;
  sent_retx: 0..RETX_LIMIT;
  -- Ghost of a renegotiation switch that reverted in this session
  reverted: boolean;
  idle: boolean;

-- Channel helpers

function limit(d: dir_t): depth_t;
begin
  if d = AB then return CHAN_DEPTH; else return BACK_DEPTH; end;
end;

procedure send(d: dir_t; m: msg_t);
begin
  -- A full channel drops the word, as a coalesced control slot would
  if chan[d].count < limit(d) then
    chan[d].slot[chan[d].count] := m;
    chan[d].count := chan[d].count + 1;
  end;
end;

procedure pop(d: dir_t);
begin
  for i: 0..CHAN_DEPTH-2 do
    chan[d].slot[i] := chan[d].slot[i+1];
  end;
  undefine chan[d].slot[CHAN_DEPTH-1];
  chan[d].count := chan[d].count - 1;
end;

function word(k: kind_t; lvl: level_t; s: session_t): msg_t;
var m: msg_t;
begin
  undefine m;
  m.kind := k;
  m.level := lvl;
  m.session := s;
  return m;
end;

-- Long timers expire only with nothing in flight
function quiet(): boolean;
begin
  return chan[AB].count = 0 & chan[BA].count = 0;
end;

-- A level works in a direction up to the most robust level that fails
function works(l: level_t; d: dir_t): boolean;
begin
  return l <= reach[d];
end;

-- Later sessions carry fewer frames
function frames_of(e: epoch_t): frame_t;
begin
  if e = 1 then return FRAMES; else return FRAMES_LATER; end;
end;

-- SEQ traffic flows only on committed parameters
function a_sending(): boolean;
begin
  return a.state = A_RUN | a.state = A_PROPOSE & a.prev_run;
end;

function a_renegotiating(): boolean;
begin
  return a.state = A_PROPOSE & a.prev_run;
end;

-- Hail reply without the new-session mark: waiting at the hailing parameters
function waiting(s: session_t): msg_t;
var m: msg_t;
begin
  m := word(HAIL_REPLY, HAILING, s);
  m.mark := false;
  return m;
end;

function a_in_session(): boolean;
begin
  return a.state = A_PROPOSE | a.state = A_SWITCH | a.state = A_RUN;
end;

function b_in_session(): boolean;
begin
  return b.state = B_WAIT | b.state = B_SWITCH | b.state = B_RUN;
end;

-- No valid block heard: the peer sends nothing on this level or the level fails
function a_silent(): boolean;
begin
  return b.state = B_IDLE | b.level != a.level | !works(a.level, BA);
end;

function b_silent(): boolean;
begin
  return a.state = A_IDLE | a.level != b.level | !works(b.level, AB);
end;

function dist(x: seq_t; y: seq_t): seq_t;
begin
  return (x + SEQ_MOD - y) % SEQ_MOD;
end;

-- Sessions start at SEQ_START here, so that few frames reach the wrap
function seq(f: frame_t): seq_t;
begin
  return (f + SEQ_START) % SEQ_MOD;
end;

-- Level of each proposal step, with the bottom of the ladder held at step 1
function step_level(base: level_t; s: step_t): level_t;
begin
  if s = 0 then
    return base;
  elsif s = 1 & base > BOTTOM_LEVEL then
    return base - 1;
  elsif s = 1 then
    return base;
  else
    return HAILING;
  end;
end;

function bump(s: step_t): step_t;
begin
  if s = LAST_STEP then return s; else return s + 1; end;
end;

-- Parameters the caller returns to if the switch in hand fails
function a_committed(): boolean;
begin
  return a.state = A_RUN | (a.state = A_PROPOSE | a.state = A_SWITCH) & a.prev_run;
end;

function a_committed_level(): level_t;
begin
  if a.state = A_SWITCH then return a.prev; else return a.level; end;
end;

-- Caller actions

procedure a_clear_sender();
begin
  a.na := 0;
  a.ns := 0;
  a.vs := 0;
  a.rc := 0;
  a.pending := false;
  a.hold := false;
  undefine a.hold_vr;
  sent_retx := 0;
end;

procedure a_end();
begin
  a.state := A_IDLE;
  a.level := HAILING;
  undefine a.prev;
  undefine a.prev_run;
  undefine a.prop;
  undefine a.base;
  undefine a.step;
  undefine a.no_up;
  undefine a.tag;
  undefine a.heard;
  undefine a.confirming;
  undefine a.session;
  undefine a.epoch;
  a_clear_sender();
end;

-- A word from the peer ends the session. It must never end one that both
-- sides still hold committed on the same parameters.
procedure a_end_by_peer();
begin
  assert !(a_committed() & b.state = B_RUN & b.epoch = a.epoch &
           b.level = a_committed_level())
    "session given up while both sides hold it";
  a_end();
end;

procedure a_teardown();
begin
  send(AB, word(TEARDOWN, a.level, a.session));
  a_end();
end;

procedure a_propose(p: level_t);
var m: msg_t;
begin
  a.prop := p;
  a.state := A_PROPOSE;
  undefine a.prev;
  undefine a.heard;
  m := word(PROPOSAL, a.level, a.session);
  m.tag := a.tag;
  m.param := p;
  send(AB, m);
end;

procedure a_new_proposal(p: level_t);
begin
  a.tag := (a.tag + 1) % TAG_MOD;
  a.confirming := false;
  a_propose(p);
end;

-- Propose again from the hailing parameters
procedure a_repropose();
begin
  a.level := HAILING;
  a.prev_run := false;
  a_new_proposal(step_level(a.base, a.step));
end;

procedure a_back_to_committed();
begin
  a.state := A_RUN;
  a.confirming := false;
  undefine a.prev_run;
  undefine a.prop;
  undefine a.prev;
  undefine a.heard;
end;

procedure a_confirm();
var m: msg_t;
begin
  m := word(CONFIRM, a.level, a.session);
  m.tag := a.tag;
  m.param := a.level;
  send(AB, m);
end;

procedure a_go_back(resume: frame_t);
begin
  if a.rc = RETX_LIMIT then
    assert sent_retx = RETX_LIMIT "limit reached without sent retransmissions";
    a_teardown();
  else
    a.ns := resume;
    a.pending := true;
  end;
end;

-- Responder actions

procedure b_clear_receiver();
begin
  b.vr := 0;
  b.nr := 0;
  b.gap_open := false;
  b.flag_pending := false;
  b.plcw_req := false;
end;

procedure b_end();
begin
  b.state := B_IDLE;
  b.level := HAILING;
  undefine b.prev;
  undefine b.prev_run;
  undefine b.tag;
  undefine b.heard;
  undefine b.confirming;
  undefine b.session;
  undefine b.epoch;
  b_clear_receiver();
end;

procedure b_confirm();
var m: msg_t;
begin
  m := word(CONFIRM, b.level, b.session);
  m.tag := b.tag;
  m.param := b.level;
  send(BA, m);
end;

procedure b_reject(c: cause_t; s: session_t; t: tag_t);
var m: msg_t;
begin
  m := word(REJECT, b.level, s);
  m.cause := c;
  m.tag := t;
  send(BA, m);
end;

-- Channel faults

ruleset d: dir_t do
  rule "lose word"
    chan[d].count > 0 & faults > 0
  ==>
  begin
    faults := faults - 1;
    pop(d);
  end;
end;

rule "undecodable at responder"
  chan[AB].count > 0 &
  (chan[AB].slot[0].level != b.level | !works(b.level, AB))
==>
begin
  pop(AB);
end;

rule "undecodable at caller"
  chan[BA].count > 0 &
  (chan[BA].slot[0].level != a.level | !works(a.level, BA))
==>
begin
  pop(BA);
end;

-- Caller session control

-- Hail only after a silent recovery time, so that no word of an earlier
-- exchange is still on its way
rule "caller starts new session"
  a.state = A_IDLE & next_epoch < SESSIONS &
  chan[AB].count = 0 & chan[BA].count = 0
==>
var m: msg_t;
begin
  next_epoch := next_epoch + 1;
  a.epoch := next_epoch;
  a.session := a.next_session;
  a.next_session := (a.next_session + 1) % SESSION_MOD;
  a.base := TOP_LEVEL;
  a.step := 0;
  a.no_up := false;
  a.tag := 0;
  reverted := false;
  a.level := HAILING;
  a.state := A_HAIL;
  a_clear_sender();
  m := word(HAIL, HAILING, a.session);
  m.mark := true;
  m.ghost_epoch := a.epoch;
  send(AB, m);
end;

rule "caller repeats hail"
  a.state = A_HAIL & chan[AB].count = 0 & chan[BA].count = 0
==>
var m: msg_t;
begin
  m := word(HAIL, HAILING, a.session);
  m.mark := true;
  m.ghost_epoch := a.epoch;
  send(AB, m);
end;

-- A renegotiation proposal is sent once and ends at its deadline
rule "caller repeats proposal"
  a.state = A_PROPOSE & !a.prev_run & chan[AB].count = 0 & chan[BA].count = 0
==>
begin
  a_propose(a.prop);
end;

-- Keep confirming as it was, so that the invariant below sees a
-- renegotiation started during the confirm phase. The budget gives the
-- first session one renegotiation, and a second one after a revert.
ruleset up: boolean do
  rule "caller renegotiates"
    a.state = A_RUN & !a.confirming & a.level != HAILING &
    a.epoch = 1 & (renegs = RENEGS | renegs > 0 & reverted) &
    (up & a.level < TOP_LEVEL & !a.no_up | !up & a.level > BOTTOM_LEVEL)
  ==>
  begin
    renegs := renegs - 1;
    a.prev_run := true;
    a.tag := (a.tag + 1) % TAG_MOD;
    if up then a_propose(a.level + 1); else a_propose(a.level - 1); end;
  end;
end;

-- The deadline may pass before the answer arrives, so it waits for nothing
rule "caller drops renegotiation"
  a_renegotiating()
==>
begin
  a_back_to_committed();
end;

rule "caller hears lead-in"
  a.state = A_SWITCH & !a.heard & !a_silent()
==>
begin
  a.heard := true;
  a_confirm();
end;

rule "caller repeats confirm"
  (a.state = A_SWITCH & a.heard | a.state = A_RUN & a.confirming) &
  chan[AB].count = 0
==>
begin
  a_confirm();
end;

rule "caller switch deadline"
  (a.state = A_SWITCH | a.state = A_RUN & a.confirming) & quiet()
==>
begin
  if a.state = A_RUN then
    a.confirming := false;
  elsif a.prev_run then
    -- A renegotiation that reverts keeps the step and levels, and forbids up
    a.level := a.prev;
    a.no_up := true;
    reverted := true;
    a_back_to_committed();
  else
    if a.level != HAILING then a.step := bump(a.step); end;
    a_repropose();
  end;
end;

rule "caller recovers to hailing parameters"
  a_in_session() & (a_silent() | faults > 0) & quiet()
==>
begin
  if !a_silent() then faults := faults - 1; end;
  if a.level != HAILING then a.step := bump(a.step); end;
  a_repropose();
end;

-- The watchdog time covers every step of the proposal ladder, so that
-- negotiation ends by the watchdog only once the ladder is used up
function ladder_used(): boolean;
begin
  return !a_in_session() | a.step = LAST_STEP;
end;

rule "caller watchdog"
  (a.state = A_HAIL |
   (a.state = A_PROPOSE | a.state = A_SWITCH) & ladder_used()) & quiet()
==>
begin
  a_teardown();
end;

rule "caller reset"
  faults > 0 & a.state != A_IDLE
==>
begin
  faults := faults - 1;
  a_end();
  a.next_session := 0;
end;

-- Caller go-back-n sender

rule "caller sends frame"
  a_sending() & chan[AB].count < CHAN_DEPTH &
  (a.ns < a.vs | a.vs < a.na + WINDOW & a.vs < frames_of(a.epoch))
==>
var m: msg_t;
begin
  m := word(FRAME, a.level, a.session);
  m.seq := seq(a.ns);
  m.ghost_frame := a.ns;
  m.ghost_epoch := a.epoch;
  send(AB, m);
  if a.pending then
    a.pending := false;
    a.rc := a.rc + 1;
    sent_retx := sent_retx + 1;
  end;
  if a.ns = a.vs then a.vs := a.vs + 1; end;
  a.ns := a.ns + 1;
end;

-- The timeout may still race a PLCW, but never a frame on its way
rule "caller sender timeout"
  a_sending() & a.na < a.vs & !a.pending & chan[AB].count = 0
==>
begin
  a.hold := false;
  undefine a.hold_vr;
  a_go_back(a.na);
end;

-- Caller receive

rule "caller receives"
  chan[BA].count > 0 & chan[BA].slot[0].level = a.level &
  works(a.level, BA)
==>
var m: msg_t;
    acked: frame_t;
    resume: frame_t;
begin
  m := chan[BA].slot[0];
  pop(BA);

  if a.state = A_IDLE then
    -- not listening outside a session

  elsif a.state = A_HAIL then
    if m.kind = HAIL_REPLY & m.session = a.session & m.mark then
      a.prev_run := false;
      a_new_proposal(step_level(a.base, a.step));
    else
      -- words of the peer's old session
    end;

  elsif m.session != a.session then
    error "caller in session hears another session";

  elsif m.kind = PLCW then
    assert m.ghost_epoch = a.epoch "PLCW from another epoch";
    assert dist(m.nr, seq(a.na)) <= a.vs - a.na "N(R) outside window";
    assert dist(m.seq, seq(a.na)) <= a.vs - a.na "V(R) outside window";
    acked := a.na + dist(m.nr, seq(a.na));
    resume := a.na + dist(m.seq, seq(a.na));
    assert acked = m.ghost_nr "N(R) misread";
    assert resume = m.ghost_frame "V(R) misread";
    assert delivered[a.epoch] >= acked "release before delivery";

    if acked > a.na then
      if a.hold then
        if dist(a.hold_vr, seq(a.na)) < acked - a.na then
          a.hold := false;
          undefine a.hold_vr;
        end;
      end;
      a.na := acked;
      a.rc := 0;
      sent_retx := 0;
      if a.ns < a.na then
        a.ns := a.na;
        a.pending := false;
      end;
    end;

    if m.flag & !(a.hold & a.hold_vr = m.seq) & resume < a.vs then
      a.hold := true;
      a.hold_vr := m.seq;
      a_go_back(resume);
    end;

  elsif m.kind = HAIL_REPLY then
    -- The responder waits at the hailing parameters, so propose again
    if a.state != A_PROPOSE & !m.mark then
      a_repropose();
    end;

  elsif m.kind = ACCEPT then
    if a.state = A_PROPOSE & m.tag = a.tag then
      assert m.param = a.prop "accept names another proposal";
      a.prev := a.level;
      a.level := a.prop;
      a.heard := false;
      a.state := A_SWITCH;
    else
      -- answer to a proposal that is no longer outstanding
    end;

  elsif m.kind = REJECT then
    if m.cause = CAUSE_SESSION then
      a_end_by_peer();
    elsif a.state = A_PROPOSE & m.tag = a.tag then
      if a.prev_run then
        a_back_to_committed();
      elsif a.step != LAST_STEP then
        a.step := bump(a.step);
        a_repropose();
      else
        a_end_by_peer();
      end;
    else
      -- answer to a proposal that is no longer outstanding
    end;

  elsif m.kind = CONFIRM then
    if a.state = A_SWITCH & m.tag = a.tag then
      assert m.param = a.level "confirm names another level";
      if !a.heard then
        a.heard := true;
        a_confirm();
      end;
      -- A renegotiation commit makes its levels the session's levels
      if a.prev_run then
        a.base := a.level;
        a.step := 0;
      end;
      a.state := A_RUN;
      a.confirming := true;
      undefine a.prop;
      undefine a.prev;
      undefine a.prev_run;
      undefine a.heard;
    elsif a.state = A_RUN & m.tag = a.tag then
      -- repeated confirm of the switch just decided
      assert m.param = a.level "confirm names another level";
    else
      -- confirm of a switch no longer in hand
    end;

  elsif m.kind = TEARDOWN then
    a_end_by_peer();

  else
    error "unexpected word at caller";
  end;
end;

-- Responder session control

rule "responder hears lead-in"
  b.state = B_SWITCH & !b.heard & !b_silent()
==>
begin
  b.heard := true;
  b_confirm();
end;

rule "responder repeats confirm"
  (b.state = B_SWITCH & b.heard | b.state = B_RUN & b.confirming) &
  chan[BA].count = 0
==>
begin
  b_confirm();
end;

rule "responder switch deadline"
  (b.state = B_SWITCH | b.state = B_RUN & b.confirming) & quiet()
==>
begin
  if b.state = B_SWITCH then
    b.level := b.prev;
    if b.prev_run then b.state := B_RUN; else b.state := B_WAIT; end;
    undefine b.prev;
    undefine b.prev_run;
    undefine b.heard;
  end;
  b.confirming := false;
  undefine b.tag;
end;

rule "responder recovers to hailing parameters"
  b_in_session() & !(b.state = B_WAIT & b.level = HAILING) &
  (b_silent() | faults > 0) & quiet()
==>
begin
  if !b_silent() then faults := faults - 1; end;
  b.level := HAILING;
  b.state := B_WAIT;
  send(BA, waiting(b.session));
  b.confirming := false;
  undefine b.prev;
  undefine b.prev_run;
  undefine b.tag;
  undefine b.heard;
end;

rule "responder repeats hail reply"
  b.state = B_WAIT & quiet()
==>
begin
  send(BA, waiting(b.session));
end;

rule "responder watchdog"
  (b.state = B_WAIT | b.state = B_SWITCH) & ladder_used() & quiet()
==>
begin
  send(BA, word(TEARDOWN, b.level, b.session));
  b_end();
end;

rule "responder reset"
  faults > 0 & b.state != B_IDLE
==>
begin
  faults := faults - 1;
  b_end();
end;

-- Responder go-back-n receiver

rule "responder delivers frame"
  b_in_session() & b.nr < b.vr
==>
begin
  b.nr := b.nr + 1;
  delivered[b.epoch] := b.nr;
  b.plcw_req := true;
end;

ruleset k: frame_t do
  rule "responder double error"
    b_in_session() & faults > 0 & b.nr <= k & k < b.vr
  ==>
  begin
    faults := faults - 1;
    b.vr := k;
    b.gap_open := false;
    b.flag_pending := true;
    b.plcw_req := true;
  end;
end;

rule "responder PLCW timer"
  b_in_session() & !b.plcw_req & quiet()
==>
begin
  if b.gap_open then b.flag_pending := true; end;
  b.plcw_req := true;
end;

rule "responder sends PLCW"
  b_in_session() & b.plcw_req & chan[BA].count < BACK_DEPTH
==>
var m: msg_t;
begin
  m := word(PLCW, b.level, b.session);
  m.nr := seq(b.nr);
  m.seq := seq(b.vr);
  m.flag := b.flag_pending;
  m.ghost_nr := b.nr;
  m.ghost_frame := b.vr;
  m.ghost_epoch := b.epoch;
  send(BA, m);
  b.plcw_req := false;
  b.flag_pending := false;
end;

-- Responder receive

rule "responder receives"
  chan[AB].count > 0 & chan[AB].slot[0].level = b.level &
  works(b.level, AB)
==>
var m: msg_t;
    r: msg_t;
    ahead: seq_t;
begin
  m := chan[AB].slot[0];
  pop(AB);

  if m.kind = HAIL then
    -- A marked hail ends whatever session the responder holds
    assert m.mark "unmarked hail";
    b_end();
    b.state := B_WAIT;
    b.session := m.session;
    b.epoch := m.ghost_epoch;
    b.confirming := false;
    r := word(HAIL_REPLY, HAILING, b.session);
    r.mark := true;
    send(BA, r);

  elsif b.state = B_IDLE then
    if m.kind = PROPOSAL then
      b_reject(CAUSE_SESSION, m.session, m.tag);
    else
      -- no session to match
    end;

  elsif m.session != b.session then
    if m.kind = PROPOSAL then
      b_reject(CAUSE_SESSION, m.session, m.tag);
    elsif m.kind = TEARDOWN then
      -- ends a session this side never joined
    else
      error "responder in session hears another session";
    end;

  elsif m.kind = FRAME then
    if m.seq = seq(b.vr) then
      assert m.ghost_epoch = b.epoch "stale session frame accepted";
      assert m.ghost_frame = b.vr "frame accepted out of order";
      b.vr := b.vr + 1;
      b.gap_open := false;
      b.plcw_req := true;
    else
      ahead := dist(m.seq, seq(b.vr));
      if ahead < SEQ_MOD / 2 then
        assert m.ghost_frame > b.vr "repeat taken for gap";
        if !b.gap_open then
          b.gap_open := true;
          b.flag_pending := true;
          b.plcw_req := true;
        end;
      else
        assert m.ghost_frame < b.vr "gap taken for repeat";
        b.plcw_req := true;
      end;
    end;

  elsif m.kind = PROPOSAL & refused != HAILING & m.param = refused then
    -- Parameters this responder does not support leave its state as it is
    b_reject(CAUSE_PARAMS, b.session, m.tag);

  elsif m.kind = PROPOSAL then
    r := word(ACCEPT, b.level, b.session);
    r.tag := m.tag;
    r.param := m.param;
    send(BA, r);
    -- A switch that is not committed keeps its revert target
    if b.state != B_SWITCH then
      b.prev := b.level;
      b.prev_run := b.state = B_RUN;
    end;
    b.level := m.param;
    b.tag := m.tag;
    b.heard := false;
    b.confirming := false;
    b.state := B_SWITCH;

  elsif m.kind = CONFIRM then
    if b.state = B_SWITCH then
      if m.tag = b.tag then
        assert m.param = b.level "confirm names another level";
        if !b.heard then
          b_confirm();
        end;
        b.state := B_RUN;
        b.confirming := true;
        undefine b.prev;
        undefine b.prev_run;
        undefine b.heard;
      end;
    elsif b.state = B_RUN & b.confirming then
      if m.tag = b.tag then
        -- repeated confirm of the switch just decided
        assert m.param = b.level "confirm names another level";
      end;
    else
      -- confirm of a switch no longer in hand
    end;

  elsif m.kind = TEARDOWN then
    b_end();

  else
    error "unexpected word at responder";
  end;
end;

-- End of run

-- The run has ended: idle between two states, so that the default deadlock
-- check, which rejects a state that only loops to itself, passes
rule "run complete"
  a.state = A_IDLE & b.state = B_IDLE & next_epoch = SESSIONS
==>
begin
  idle := !idle;
end;

-- Levels from a chosen one up fail in one direction or both, and the
-- responder may refuse one level of the ladder (none when refused is the
-- hailing level)
ruleset weak: 0..2 do
ruleset failing: 1..TOP_LEVEL+1 do
ruleset refuse: level_t do
  startstate "link quality"
  begin
    undefine a;
    undefine b;
    undefine chan;
    chan[AB].count := 0;
    chan[BA].count := 0;
    for d: dir_t do
      if weak = d | weak = 2 then
        reach[d] := failing - 1;
      else
        reach[d] := TOP_LEVEL;
      end;
    end;
    refused := refuse;
    faults := FAULTS;
    renegs := RENEGS;
    next_epoch := 0;
    for e: epoch_t do delivered[e] := 0; end;
    sent_retx := 0;
    reverted := false;
    idle := false;
    a.next_session := 0;
    a_end();
    b_end();
  end;
end; end; end;

invariant "window bound"
  a.state = A_IDLE | a.na <= a.ns & a.ns <= a.vs & a.vs <= a.na + WINDOW

invariant "receiver order"
  b.state = B_IDLE | b.nr <= b.vr

invariant "ack never passes V(S)"
  !(a_in_session() & b_in_session() & a.epoch = b.epoch) | b.vr <= a.vs

invariant "committed parameters work both ways"
  (a.state != A_RUN | works(a.level, AB) & works(a.level, BA)) &
  (b.state != B_RUN | works(b.level, AB) & works(b.level, BA))

invariant "renegotiation only from ladder parameters"
  !a_renegotiating() | a.level != HAILING & !a.confirming

invariant "no renegotiation up after a revert"
  !(a_renegotiating() & reverted & a.prop > a.level)

liveness "run settles"
  a.state = A_IDLE & next_epoch = SESSIONS |
  a.state = A_RUN & b.state = B_RUN & a.epoch = b.epoch &
  a.level = b.level & a.na = frames_of(a.epoch)
