-- ============================================================================
-- nkr_link.m  Tree port link protocol model
-- ============================================================================
--
-- Port 0 is the upper end of a tree port and port 1 the lower end. chan[p]
-- holds the units that port p has sent and its partner has not yet taken,
-- oldest first. A unit is a frame or a control beat. INIT-ACK is sent as
-- STATUS here, because the two carry the same fields and are handled alike.

-- ============================================================================
-- Sizes and options
-- ============================================================================

const
  EPOCH_RULE : 2;      -- 0 cleared register, 1 echo, 2 echo and quiet time
  DATA_0     : true;   -- port 0 sends frames
  DATA_1     : false;  -- port 1 sends frames
  RESETS     : true;   -- core resets of either port
  CORRUPT    : true;   -- frames corrupted as well as lost
  SEQ_N      : 4;
  WIN        : 2;
  CRED       : 2;
  CRED_N     : 3;
  EPOCH_N    : 2;
  CAP        : 1;
  VCS        : 1;
  GID_N      : 6;

  -- progress check
  SIM_CYCLES : 40;
  REPLAY_T   : 6;
  STATUS_T   : 4;

  NONE       : EPOCH_N;
  HELD_VC    : 0;

type
  port_t   : 0..1;
  seq_t    : 0..SEQ_N-1;
  dist_t   : 0..WIN;
  slot_t   : 0..WIN-1;
  cred_t   : 0..CRED_N-1;
  occ_t    : 0..CRED;
  epoch_t  : 0..EPOCH_N;
  vc_t     : 0..VCS-1;
  gid_t    : 0..GID_N-1;
  gid_n_t  : 0..GID_N;
  count_t  : 0..CAP;
  pos_t    : 0..CAP-1;

  phase_t  : enum { QUIET, LISTEN, ACTIVE };
  kind_t   : enum { HELLO, INIT, STATUS, NACK, FRAME };

  limit_t  : array [vc_t] of cred_t;

  beat_t : record
    kind   : kind_t;
    bad    : boolean;
    src    : epoch_t;
    dst    : epoch_t;
    ack    : seq_t;
    limit  : limit_t;
    seq    : seq_t;
    vc     : vc_t;
    -- checker only
    g_src  : gid_t;
    g_dst  : gid_t;
    old    : array [port_t] of boolean;
  end;

  chan_t : record
    n : count_t;
    q : array [pos_t] of beat_t;
  end;

  port_rec_t : record
    phase     : phase_t;
    epoch     : epoch_t;
    partner   : epoch_t;
    got_ack   : boolean;
    news      : boolean;
    -- transmit
    base      : seq_t;
    out       : dist_t;
    resend    : dist_t;
    buf       : array [slot_t] of vc_t;
    used      : limit_t;
    limit     : limit_t;
    -- receive
    expect    : seq_t;
    nack_pend : boolean;
    owe_nack  : boolean;
    occ       : array [vc_t] of occ_t;
    freed     : limit_t;
    -- checker only
    g_inc     : gid_t;
    g_rec     : gid_t;
  end;

  sys_t : record
    port : array [port_t] of port_rec_t;
    chan : array [port_t] of chan_t;
  end;

var
  sys : sys_t;

-- ============================================================================
-- Helpers
-- ============================================================================

function sends_data(p : port_t) : boolean;
begin
  return (p = 0 & DATA_0) | (p = 1 & DATA_1);
end;

function link_up(var s : sys_t; p : port_t) : boolean;
begin
  return s.port[p].phase = ACTIVE & s.port[p].partner != NONE
    & s.port[p].got_ack;
end;

function room(var s : sys_t; p : port_t) : boolean;
begin
  return s.chan[p].n < CAP;
end;

function avail(var s : sys_t; p : port_t; v : vc_t) : cred_t;
begin
  return (s.port[p].limit[v] + CRED_N - s.port[p].used[v]) % CRED_N;
end;

function old_in(var s : sys_t; c : port_t; r : port_t) : boolean;
begin
  for i : pos_t do
    if i < s.chan[c].n then
      if s.chan[c].q[i].old[r] then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function quiet_wire(var s : sys_t) : boolean;
begin
  return s.chan[0].n = 0 & s.chan[1].n = 0;
end;

function next_epoch(echo : epoch_t) : epoch_t;
begin
  if echo = NONE then
    return 0;
  endif;
  return (echo + 1) % EPOCH_N;
end;

-- Both ends hold each other's current incarnation.
function same_session(var s : sys_t; t : port_t; r : port_t) : boolean;
begin
  if isundefined(s.port[t].g_rec) | isundefined(s.port[r].g_rec) then
    return false;
  endif;
  return s.port[t].g_rec = s.port[r].g_inc & s.port[r].g_rec = s.port[t].g_inc;
end;

-- Frames of one channel sent after the receiver's next expected one.
function unaccepted(var s : sys_t; t : port_t; r : port_t; v : vc_t) : cred_t;
var
  d : seq_t;
  k : cred_t;
begin
  d := (s.port[r].expect + SEQ_N - s.port[t].base) % SEQ_N;
  k := 0;
  for i : slot_t do
    if i >= d & i < s.port[t].out then
      if s.port[t].buf[i] = v then
        k := k + 1;
      endif;
    endif;
  endfor;
  return k;
end;

-- ============================================================================
-- Checker incarnation numbers
-- ============================================================================

-- A number is reused once nothing refers to it, and numbers are renamed in
-- order of first appearance so that a state is stored once.
function referenced(var s : sys_t; g : gid_t) : boolean;
begin
  for p : port_t do
    if !isundefined(s.port[p].g_inc) then
      if s.port[p].g_inc = g then
        return true;
      endif;
    endif;
    if !isundefined(s.port[p].g_rec) then
      if s.port[p].g_rec = g then
        return true;
      endif;
    endif;
  endfor;
  for c : port_t do
    for i : pos_t do
      if i < s.chan[c].n then
        if !isundefined(s.chan[c].q[i].g_src) then
          if s.chan[c].q[i].g_src = g then
            return true;
          endif;
        endif;
        if !isundefined(s.chan[c].q[i].g_dst) then
          if s.chan[c].q[i].g_dst = g then
            return true;
          endif;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

function fresh_gid(var s : sys_t) : gid_t;
begin
  for g : gid_t do
    if !referenced(s, g) then
      return g;
    endif;
  endfor;
  error "checker incarnation numbers exhausted";
  return 0;
end;

procedure rename(var map : array [gid_t] of gid_t; var used : gid_n_t;
                 var g : gid_t);
begin
  if !isundefined(g) then
    if isundefined(map[g]) then
      map[g] := used;
      used := used + 1;
    endif;
  endif;
end;

procedure canon(var s : sys_t);
var
  map  : array [gid_t] of gid_t;
  used : gid_n_t;
begin
  undefine map;
  used := 0;
  for p : port_t do
    rename(map, used, s.port[p].g_inc);
    rename(map, used, s.port[p].g_rec);
  endfor;
  for c : port_t do
    for i : pos_t do
      if i < s.chan[c].n then
        rename(map, used, s.chan[c].q[i].g_src);
        rename(map, used, s.chan[c].q[i].g_dst);
      endif;
    endfor;
  endfor;
  for p : port_t do
    if !isundefined(s.port[p].g_inc) then
      s.port[p].g_inc := map[s.port[p].g_inc];
    endif;
    if !isundefined(s.port[p].g_rec) then
      s.port[p].g_rec := map[s.port[p].g_rec];
    endif;
  endfor;
  for c : port_t do
    for i : pos_t do
      if i < s.chan[c].n then
        if !isundefined(s.chan[c].q[i].g_src) then
          s.chan[c].q[i].g_src := map[s.chan[c].q[i].g_src];
        endif;
        if !isundefined(s.chan[c].q[i].g_dst) then
          s.chan[c].q[i].g_dst := map[s.chan[c].q[i].g_dst];
        endif;
      endif;
    endfor;
  endfor;
end;

-- ============================================================================
-- Channel
-- ============================================================================

-- Fields a kind does not carry stay undefined.
function header(var s : sys_t; p : port_t; k : kind_t) : beat_t;
var
  b : beat_t;
begin
  undefine b;
  b.kind := k;
  b.bad := false;
  if k != HELLO then
    b.src := s.port[p].epoch;
    b.dst := s.port[p].partner;
    b.g_src := s.port[p].g_inc;
    if s.port[p].partner != NONE then
      b.g_dst := s.port[p].g_rec;
      b.ack := s.port[p].expect;
      for v : vc_t do
        b.limit[v] := (s.port[p].freed[v] + CRED) % CRED_N;
      endfor;
    endif;
  else
    b.dst := NONE;
  endif;
  return b;
end;

-- A unit sent while units of the partner's previous life are still in
-- flight towards this port may carry an echo older than the partner's reset.
procedure push(var s : sys_t; p : port_t; b : beat_t);
var
  nb : beat_t;
begin
  nb := b;
  nb.old[p] := false;
  nb.old[1 - p] := EPOCH_RULE = 2 & old_in(s, 1 - p, 1 - p);
  s.chan[p].q[s.chan[p].n] := nb;
  s.chan[p].n := s.chan[p].n + 1;
  if nb.kind != HELLO then
    s.port[p].news := false;
  endif;
end;

procedure pop(var s : sys_t; c : port_t);
begin
  for j : pos_t do
    if j + 1 < s.chan[c].n then
      s.chan[c].q[j] := s.chan[c].q[j + 1];
    endif;
  endfor;
  s.chan[c].n := s.chan[c].n - 1;
  undefine s.chan[c].q[s.chan[c].n];
end;

-- ============================================================================
-- Port state
-- ============================================================================

procedure clear_session(var s : sys_t; p : port_t);
begin
  s.port[p].got_ack := false;
  s.port[p].base := 0;
  s.port[p].out := 0;
  s.port[p].resend := 0;
  undefine s.port[p].buf;
  s.port[p].expect := 0;
  s.port[p].nack_pend := false;
  s.port[p].owe_nack := false;
  for v : vc_t do
    s.port[p].used[v] := 0;
    s.port[p].limit[v] := CRED;
    s.port[p].occ[v] := 0;
    s.port[p].freed[v] := 0;
  endfor;
end;

procedure reset_port(var s : sys_t; p : port_t);
begin
  clear_session(s, p);
  s.port[p].news := false;
  s.port[p].partner := NONE;
  undefine s.port[p].g_rec;
  undefine s.port[p].g_inc;
  s.port[p].g_inc := fresh_gid(s);
  if EPOCH_RULE = 0 then
    s.port[p].phase := ACTIVE;
    s.port[p].epoch := 0;
  elsif EPOCH_RULE = 1 then
    s.port[p].phase := LISTEN;
    s.port[p].epoch := NONE;
  else
    s.port[p].phase := QUIET;
    s.port[p].epoch := NONE;
  endif;
end;

-- ============================================================================
-- Receive
-- ============================================================================

procedure take_ack(var s : sys_t; p : port_t; a : seq_t);
var
  d : seq_t;
begin
  d := (a + SEQ_N - s.port[p].base) % SEQ_N;
  if d > s.port[p].out then
    error "acknowledgement outside the window";
  endif;
  for i : slot_t do
    if i + d < s.port[p].out then
      s.port[p].buf[i] := s.port[p].buf[i + d];
    endif;
  endfor;
  for i : slot_t do
    if i + d >= s.port[p].out & i < s.port[p].out then
      undefine s.port[p].buf[i];
    endif;
  endfor;
  s.port[p].base := a;
  s.port[p].out := s.port[p].out - d;
  if s.port[p].resend < d then
    s.port[p].resend := 0;
  else
    s.port[p].resend := s.port[p].resend - d;
  endif;
end;

procedure take_limits(var s : sys_t; p : port_t; l : limit_t);
begin
  for v : vc_t do
    if (l[v] + CRED_N - s.port[p].used[v]) % CRED_N > CRED then
      error "credit limit above the receive buffer";
    endif;
    s.port[p].limit[v] := l[v];
  endfor;
end;

procedure take_frame(var s : sys_t; p : port_t; b : beat_t);
var
  d : seq_t;
begin
  d := (b.seq + SEQ_N - s.port[p].expect) % SEQ_N;
  if d = 0 then
    if s.port[p].occ[b.vc] = CRED then
      error "receive buffer overflow";
    endif;
    s.port[p].occ[b.vc] := s.port[p].occ[b.vc] + 1;
    s.port[p].expect := (s.port[p].expect + 1) % SEQ_N;
    s.port[p].nack_pend := false;
    s.port[p].owe_nack := false;
    s.port[p].news := true;
  elsif d < WIN then
    if !s.port[p].nack_pend then
      s.port[p].nack_pend := true;
      s.port[p].owe_nack := true;
    endif;
  elsif d >= SEQ_N - WIN then
    s.port[p].news := true;
  else
    error "sequence number outside the window";
  endif;
end;

procedure receive(var s : sys_t; p : port_t; b : beat_t);
begin
  switch s.port[p].phase
  case QUIET:
    -- dropped

  case LISTEN:
    if !b.bad then
      s.port[p].epoch := next_epoch(b.dst);
      s.port[p].phase := ACTIVE;
    endif;

  case ACTIVE:
    if b.bad then
      if b.kind != FRAME then
        error "corrupt control beat in the model";
      endif;
      if !s.port[p].nack_pend & s.port[p].partner != NONE then
        s.port[p].nack_pend := true;
        s.port[p].owe_nack := true;
      endif;
      return;
    endif;

    -- A HELLO is answered, so that the partner learns its echo.
    if b.kind = HELLO then
      s.port[p].news := true;
      return;
    endif;

    -- new partner epoch
    if b.kind = INIT then
      if b.src != s.port[p].partner then
        clear_session(s, p);
        s.port[p].partner := b.src;
        s.port[p].g_rec := b.g_src;
      endif;
      s.port[p].news := true;
    endif;

    -- session check
    if s.port[p].partner = NONE | b.src != s.port[p].partner then
      return;
    endif;
    if b.dst != s.port[p].epoch then
      return;
    endif;
    if b.g_src != s.port[p].g_rec | b.g_dst != s.port[p].g_inc then
      error "unit of another session taken";
    endif;
    s.port[p].got_ack := true;

    take_ack(s, p, b.ack);
    take_limits(s, p, b.limit);
    switch b.kind
    case NACK:
      s.port[p].resend := 0;
    case FRAME:
      take_frame(s, p, b);
    case INIT, STATUS:
    else
      error "unexpected unit";
    endswitch;
  endswitch;
end;

-- ============================================================================
-- Actions
-- ============================================================================

function can_quiet_end(var s : sys_t; p : port_t) : boolean;
begin
  return s.port[p].phase = QUIET & !old_in(s, 0, p) & !old_in(s, 1, p);
end;

function can_hello(var s : sys_t; p : port_t) : boolean;
begin
  return s.port[p].phase = LISTEN & s.chan[p].n = 0;
end;

function can_init(var s : sys_t; p : port_t) : boolean;
begin
  return s.port[p].phase = ACTIVE & !s.port[p].got_ack & room(s, p);
end;

-- Sent at once after news, and repeated when the status timer expires.
-- The timer is longer than a unit's flight, so it expires only while
-- nothing of this port is in flight.
function can_status(var s : sys_t; p : port_t; idle : boolean) : boolean;
begin
  return s.port[p].phase = ACTIVE & s.port[p].partner != NONE & room(s, p)
    & (s.port[p].news | (idle & s.chan[p].n = 0));
end;

function can_nack(var s : sys_t; p : port_t) : boolean;
begin
  return s.port[p].owe_nack & room(s, p);
end;

function can_new_frame(var s : sys_t; p : port_t; v : vc_t) : boolean;
begin
  return sends_data(p) & link_up(s, p) & room(s, p)
    & s.port[p].resend = s.port[p].out & s.port[p].out < WIN
    & avail(s, p, v) > 0;
end;

function can_replay(var s : sys_t; p : port_t) : boolean;
begin
  return link_up(s, p) & room(s, p) & s.port[p].resend < s.port[p].out;
end;

procedure do_new_frame(var s : sys_t; p : port_t; v : vc_t);
var
  b : beat_t;
begin
  b := header(s, p, FRAME);
  b.seq := (s.port[p].base + s.port[p].out) % SEQ_N;
  b.vc := v;
  s.port[p].buf[s.port[p].out] := v;
  s.port[p].out := s.port[p].out + 1;
  s.port[p].resend := s.port[p].out;
  s.port[p].used[v] := (s.port[p].used[v] + 1) % CRED_N;
  push(s, p, b);
end;

procedure do_replay(var s : sys_t; p : port_t);
var
  b : beat_t;
begin
  b := header(s, p, FRAME);
  b.seq := (s.port[p].base + s.port[p].resend) % SEQ_N;
  b.vc := s.port[p].buf[s.port[p].resend];
  s.port[p].resend := s.port[p].resend + 1;
  push(s, p, b);
end;

procedure do_consume(var s : sys_t; p : port_t; v : vc_t);
begin
  s.port[p].occ[v] := s.port[p].occ[v] - 1;
  s.port[p].freed[v] := (s.port[p].freed[v] + 1) % CRED_N;
  s.port[p].news := true;
end;

procedure do_receive(var s : sys_t; p : port_t);
var
  b : beat_t;
begin
  b := s.chan[1 - p].q[0];
  pop(s, 1 - p);
  receive(s, p, b);
end;

-- ============================================================================
-- Progress check
-- ============================================================================

-- From the current state the faults stop, the consumer of HELD_VC is held
-- for good and every port acts once a cycle by fixed priority, preferring
-- new frames of HELD_VC. A frame of the other channel must be accepted
-- within SIM_CYCLES cycles.
procedure sim_send(var s : sys_t; p : port_t; tick : boolean);
var
  w : vc_t;
begin
  w := (HELD_VC + 1) % VCS;
  if can_quiet_end(s, p) then
    s.port[p].phase := LISTEN;
  elsif can_nack(s, p) then
    push(s, p, header(s, p, NACK));
    s.port[p].owe_nack := false;
  elsif can_init(s, p) & tick then
    push(s, p, header(s, p, INIT));
  elsif can_status(s, p, false) then
    push(s, p, header(s, p, STATUS));
  elsif can_replay(s, p) then
    do_replay(s, p);
  elsif VCS > 1 & can_new_frame(s, p, HELD_VC) then
    do_new_frame(s, p, HELD_VC);
  elsif can_new_frame(s, p, w) then
    do_new_frame(s, p, w);
  elsif can_hello(s, p) & tick then
    push(s, p, header(s, p, HELLO));
  elsif can_status(s, p, tick) then
    push(s, p, header(s, p, STATUS));
  endif;
end;

function delivers(t : port_t) : boolean;
var
  s     : sys_t;
  r     : port_t;
  w     : vc_t;
  before: occ_t;
  base  : array [port_t] of seq_t;
  timer : array [port_t] of 0..REPLAY_T;
begin
  s := sys;
  r := 1 - t;
  w := (HELD_VC + 1) % VCS;
  for p : port_t do
    base[p] := s.port[p].base;
    timer[p] := 0;
  endfor;
  for c := 1 to SIM_CYCLES do
    -- receive
    for p : port_t do
      if s.chan[1 - p].n > 0 then
        before := s.port[p].occ[w];
        do_receive(s, p);
        if p = r & s.port[p].occ[w] > before then
          return true;
        endif;
      endif;
    endfor;

    -- consume
    for p : port_t do
      if s.port[p].occ[w] > 0 then
        do_consume(s, p, w);
      endif;
    endfor;

    -- send
    for p : port_t do
      sim_send(s, p, c % STATUS_T = p * STATUS_T / 2);
    endfor;

    -- replay timers
    for p : port_t do
      if s.port[p].out = 0 | s.port[p].base != base[p] then
        timer[p] := 0;
        base[p] := s.port[p].base;
      elsif timer[p] = REPLAY_T then
        s.port[p].resend := 0;
        timer[p] := 0;
      else
        timer[p] := timer[p] + 1;
      endif;
    endfor;
  endfor;
  return false;
end;

-- ============================================================================
-- Initial state
-- ============================================================================

startstate "power on"
begin
  undefine sys;
  for c : port_t do
    sys.chan[c].n := 0;
  endfor;
  for p : port_t do
    reset_port(sys, p);
  endfor;
end;

-- ============================================================================
-- Port rules
-- ============================================================================

ruleset p : port_t do

  rule "quiet time ends"
    can_quiet_end(sys, p)
  ==>
  begin
    sys.port[p].phase := LISTEN;
  end;

  rule "send HELLO"
    can_hello(sys, p)
  ==>
  begin
    push(sys, p, header(sys, p, HELLO));
  end;

  rule "send INIT"
    can_init(sys, p)
  ==>
  begin
    push(sys, p, header(sys, p, INIT));
  end;

  rule "send STATUS"
    can_status(sys, p, true)
  ==>
  begin
    push(sys, p, header(sys, p, STATUS));
  end;

  rule "send NACK"
    can_nack(sys, p)
  ==>
  begin
    push(sys, p, header(sys, p, NACK));
    sys.port[p].owe_nack := false;
  end;

  ruleset v : vc_t do
    rule "send new frame"
      can_new_frame(sys, p, v)
    ==>
    begin
      do_new_frame(sys, p, v);
    end;

    rule "consume"
      sys.port[p].occ[v] > 0
    ==>
    begin
      do_consume(sys, p, v);
    end;
  endruleset;

  rule "replay frame"
    can_replay(sys, p)
  ==>
  begin
    do_replay(sys, p);
  end;

  -- The replay timer is longer than the round trip, so it expires only
  -- while nothing is in flight.
  rule "replay timer expires"
    sys.port[p].out > 0 & sys.port[p].resend > 0 & quiet_wire(sys)
  ==>
  begin
    sys.port[p].resend := 0;
  end;

  rule "receive"
    sys.chan[1 - p].n > 0
  ==>
  begin
    do_receive(sys, p);
    canon(sys);
  end;

  rule "core reset"
    RESETS
  ==>
  begin
    if EPOCH_RULE = 2 then
      for c : port_t do
        for i : pos_t do
          if i < sys.chan[c].n then
            sys.chan[c].q[i].old[p] := true;
          endif;
        endfor;
      endfor;
    endif;
    reset_port(sys, p);
    canon(sys);
  end;

  -- Units are lost or corrupted as they arrive. A corrupt control beat is
  -- dropped by its receiver, so losing it covers that case.
  rule "lose unit"
    sys.chan[1 - p].n > 0
  ==>
  begin
    pop(sys, 1 - p);
    canon(sys);
  end;

  rule "corrupt frame"
    CORRUPT & sys.chan[1 - p].n > 0 & sys.chan[1 - p].q[0].kind = FRAME
  ==>
  var
    b : beat_t;
  begin
    undefine b;
    b.kind := FRAME;
    b.bad := true;
    pop(sys, 1 - p);
    receive(sys, p, b);
    canon(sys);
  end;

endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "credits within the receive buffer"
  forall p : port_t do
    link_up(sys, p) ->
      forall v : vc_t do
        avail(sys, p, v) <= CRED
      endforall
  endforall;

invariant "receiver between acknowledged and sent"
  forall t : port_t do
    same_session(sys, t, 1 - t) ->
      (sys.port[1 - t].expect + SEQ_N - sys.port[t].base) % SEQ_N
        <= sys.port[t].out
  endforall;

invariant "every frame counted once per virtual channel"
  forall t : port_t do
    same_session(sys, t, 1 - t) ->
      forall v : vc_t do
        (sys.port[t].used[v] + 2 * CRED_N - sys.port[1 - t].freed[v]
          - sys.port[1 - t].occ[v]) % CRED_N = unaccepted(sys, t, 1 - t, v)
      endforall
  endforall;

invariant "transmitter never ahead of the returned credits"
  forall t : port_t do
    same_session(sys, t, 1 - t) ->
      forall v : vc_t do
        (sys.port[1 - t].freed[v] + CRED + CRED_N - sys.port[t].limit[v])
          % CRED_N <= CRED
      endforall
  endforall;

invariant "port 0 delivers once the faults stop"
  !DATA_0 | delivers(0);

invariant "port 1 delivers once the faults stop"
  !DATA_1 | delivers(1);
