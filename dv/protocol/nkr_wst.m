-- ============================================================================
-- nkr_wst.m  Weight store slot ordering model
-- ============================================================================
--
-- Rule "cycle" is one core clock cycle of the weight store control: one
-- slot-table operation, one row access and the release of every slot that
-- nobody holds. The other rules are inputs that arrive between cycles. A
-- bundle is ROWS rows here. Uplink data REs wait in an input FIFO of QMAX
-- REs, and each holds its generation from its entry until its load has
-- retired or been refused.

-- ============================================================================
-- Sizes and options
-- ============================================================================

const
  NB_MAX  : 2;
  SPARE   : 2;
  SLOTS   : NB_MAX + SPARE;
  GENS    : 2;
  ROWS    : 1;
  KEYS    : 4;
  LEGAL   : true;   -- inputs keep the legal timing
  PERIOD  : 3;      -- cycles between bundles of a pilot, 3 x ROWS
  QMAX    : 1;      -- uplink REs queued in the input FIFO

  -- two layouts over PRBS PRBs, bundles of 2 PRBs and of 3 PRBs
  LAYOUTS : 2;
  PRBS    : 4;

type
  slot_t   : scalarset(SLOTS);  -- slots are interchangeable
  gen_t    : 0..GENS-1;
  bundle_t : 0..NB_MAX-1;
  bcount_t : 0..NB_MAX;
  key_t    : 0..KEYS-1;
  row_t    : 0..ROWS;
  layout_t : 0..LAYOUTS-1;
  qcount_t : 0..QMAX;
  prb_t    : 0..PRBS;

  state_t  : enum { FREE, ESTIMATING, ESTIMATED, WAIT_D, VALID, INVALID };
  entry_t  : enum { NOT_YET, HELD, NO_SLOT, FREED };
  phase_t  : enum { IDLE, REQ, ACT, RET };
  who_t    : enum { CHE, GRAM, WGEN, UL, DL };

  tag_t : record
    key : key_t;
    b   : bundle_t;
  end;

  slot_rec_t : record
    state : state_t;
    g     : gen_t;
    b     : bundle_t;
    -- checker only
    row   : array [1..ROWS] of tag_t;
  end;

  map_t : record
    kind : entry_t;
    slot : slot_t;
  end;

  gen_rec_t : record
    live   : boolean;
    key    : key_t;
    layout : layout_t;
    done   : boolean;
    sup    : boolean;
    map    : array [bundle_t] of map_t;
  end;

  acc_t : record
    phase  : phase_t;
    parked : boolean;
    g      : gen_t;
    key    : key_t;
    b      : bundle_t;
    slot   : slot_t;
    rows   : row_t;
  end;

var
  slot    : array [slot_t] of slot_rec_t;
  gen     : array [gen_t] of gen_rec_t;
  acc     : array [who_t] of acc_t;
  pilot   : boolean;
  cur     : gen_t;
  che_b   : bcount_t;
  che_gap : 0..PERIOD;
  done_g  : 0..GENS;
  dl_on   : boolean;
  dl_g    : gen_t;
  dl_key  : key_t;
  dl_next : bcount_t;
  dl_late : boolean;  -- checker only, bound after the generation was superseded
  ulq_n   : qcount_t;
  ulq     : array [1..QMAX] of tag_t;
  hold    : array [gen_t] of qcount_t;
  ul_fifo : boolean;  -- the uplink access serves the RE at the FIFO head

-- ============================================================================
-- Layouts
-- ============================================================================

function nb(l : layout_t) : bcount_t;
begin
  return 2;
end;

-- The last bundle of the 3-PRB layout is cut short at the range end
function b_end(l : layout_t; b : bundle_t) : prb_t;
begin
  if l = 0 then
    return 2 * (b + 1);
  endif;
  if 3 * (b + 1) > PRBS then
    return PRBS;
  endif;
  return 3 * (b + 1);
end;

function b_start(l : layout_t; b : bundle_t) : prb_t;
begin
  if b = 0 then
    return 0;
  endif;
  return b_end(l, b - 1);
end;

-- ============================================================================
-- Helpers
-- ============================================================================

function is_free(s : slot_t) : boolean;
begin
  return slot[s].state = FREE;
end;

-- A registered access holds its slot until it retires.
function accessed(s : slot_t) : boolean;
begin
  for w : who_t do
    if (acc[w].phase = ACT | acc[w].phase = RET) & acc[w].slot = s then
      return true;
    endif;
  endfor;
  return false;
end;

-- The bound downlink symbol pins every bundle it has yet to load.
function pinned(g : gen_t; b : bundle_t) : boolean;
begin
  return dl_on & dl_g = g & dl_next <= b;
end;

function find_key(k : key_t) : 0..GENS;
begin
  for g : gen_t do
    if gen[g].live & gen[g].key = k then
      return g;
    endif;
  endfor;
  return GENS;
end;

-- Loads use the newest generation whose pilot has completed.
function newest() : 0..GENS;
begin
  return done_g;
end;

function key_used(k : key_t) : boolean;
begin
  if find_key(k) != GENS then
    return true;
  endif;
  for i := 1 to QMAX do
    if i <= ulq_n then
      if ulq[i].key = k then
        return true;
      endif;
    endif;
  endfor;
  for w : who_t do
    if acc[w].phase != IDLE & acc[w].key = k then
      return true;
    endif;
  endfor;
  if dl_on & dl_key = k then
    return true;
  endif;
  return false;
end;

-- Checker view: some slot holds every row of (k, b) and no one else.
function rows_present(k : key_t; b : bundle_t) : boolean;
var
  ok : boolean;
begin
  for s : slot_t do
    if slot[s].state != FREE & slot[s].state != ESTIMATING then
      ok := true;
      for r := 1 to ROWS do
        if isundefined(slot[s].row[r].key) then
          ok := false;
        elsif slot[s].row[r].key != k | slot[s].row[r].b != b then
          ok := false;
        endif;
      endfor;
      if ok then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

procedure wake();
begin
  for w : who_t do
    acc[w].parked := false;
  endfor;
end;

-- The RE at the FIFO head leaves once its load has retired or been refused,
-- and its hold goes with it.
procedure ul_pop();
var
  g : 0..GENS;
begin
  g := find_key(ulq[1].key);
  if g = GENS then
    error "queued RE whose generation was released";
  endif;
  hold[g] := hold[g] - 1;
  for i : 1..QMAX do
    if i < QMAX then
      ulq[i] := ulq[i + 1];
    endif;
  endfor;
  undefine ulq[QMAX];
  ulq_n := ulq_n - 1;
  ul_fifo := false;
end;

procedure finish(w : who_t);
begin
  if w = UL & ul_fifo then
    ul_pop();
  endif;
  undefine acc[w];
  acc[w].phase := IDLE;
  acc[w].parked := false;
end;

-- ============================================================================
-- Slot-table operations
-- ============================================================================

procedure allocate();
var
  g : gen_t;
  b : bundle_t;
  s : slot_t;
  found : boolean;
begin
  g := acc[CHE].g;
  b := acc[CHE].b;

  -- The first allocation of a pilot supersedes every older generation
  if b = 0 then
    for i : gen_t do
      if gen[i].live & i != g then
        gen[i].sup := true;
      endif;
    endfor;
  endif;

  found := false;
  for i : slot_t do
    if !found & is_free(i) then
      s := i;
      found := true;
    endif;
  endfor;

  -- Under legal timing only queued data of a superseded generation can
  -- leave too few free slots
  if !found then
    if LEGAL & !(exists i : gen_t do gen[i].live & gen[i].sup & hold[i] > 0 endexists) then
      error "free list empty under legal timing";
    endif;
    gen[g].map[b].kind := NO_SLOT;
    finish(CHE);
    wake();
    return;
  endif;

  if accessed(s) then
    error "slot taken while an access is registered";
  endif;
  slot[s].state := ESTIMATING;
  slot[s].g := g;
  slot[s].b := b;
  gen[g].map[b].kind := HELD;
  gen[g].map[b].slot := s;
  acc[CHE].phase := ACT;
  acc[CHE].slot := s;
  acc[CHE].rows := ROWS;
  wake();
end;

function retire_one() : boolean;
var
  s : slot_t;
begin
  for w : who_t do
    if acc[w].phase = RET then
      s := acc[w].slot;
      if slot[s].state != INVALID then
        switch w
        case CHE:
          slot[s].state := ESTIMATED;
        case GRAM:
          slot[s].state := WAIT_D;
        case WGEN:
          slot[s].state := VALID;
        else
        endswitch;
      endif;
      finish(w);
      wake();
      return true;
    endif;
  endfor;
  return false;
end;

-- A slot of a superseded generation is freed once it has no registered
-- access and no pin, all such slots in the same cycle. The generation entry
-- goes once it holds no slot and no downlink symbol is bound to it.
procedure release_all();
var
  g : gen_t;
  b : bundle_t;
  held : boolean;
begin
  for s : slot_t do
    if slot[s].state != FREE then
      g := slot[s].g;
      b := slot[s].b;
      if gen[g].sup & !accessed(s) & !pinned(g, b) & hold[g] = 0 then
        slot[s].state := FREE;
        undefine slot[s].g;
        undefine slot[s].b;
        undefine slot[s].row;
        gen[g].map[b].kind := FREED;
        undefine gen[g].map[b].slot;
      endif;
    endif;
  endfor;

  for i : gen_t do
    if gen[i].live & gen[i].sup & !(dl_on & dl_g = i) & hold[i] = 0 then
      held := false;
      for j : bundle_t do
        if gen[i].map[j].kind = HELD then
          held := true;
        elsif j < nb(gen[i].layout) & gen[i].map[j].kind = NOT_YET then
          error "superseded generation with a bundle not yet estimated";
        endif;
      endfor;
      if !held then
        if done_g = i then
          done_g := GENS;
        endif;
        undefine gen[i];
        gen[i].live := false;
      endif;
    endif;
  endfor;
end;

-- The symbol is over once its last bundle is loaded.
procedure next_bundle();
begin
  dl_next := dl_next + 1;
  if dl_next = nb(gen[dl_g].layout) then
    dl_on := false;
    undefine dl_g;
    undefine dl_key;
    undefine dl_next;
    undefine dl_late;
  endif;
end;

-- Outcome of a load that is refused.
procedure refuse(w : who_t; mismatch : boolean);
begin
  if mismatch & rows_present(acc[w].key, acc[w].b) then
    if !gen[acc[w].g].sup then
      error "mismatch flag for a bundle that is still held";
    endif;
  endif;
  if w = DL & mismatch & !dl_late then
    error "bound downlink symbol refused a pinned bundle";
  endif;
  if w = UL & mismatch & ul_fifo then
    error "queued uplink RE refused its held generation";
  endif;
  if w = DL then
    next_bundle();
  endif;
  finish(w);
end;

procedure grant(w : who_t; s : slot_t);
begin
  acc[w].phase := ACT;
  acc[w].slot := s;
  acc[w].rows := ROWS;
  acc[w].parked := false;
  if w = DL then
    next_bundle();
  endif;
end;

function register_one() : boolean;
var
  g : 0..GENS;
  b : bundle_t;
  s : slot_t;
begin
  for w : who_t do
    if w != CHE & acc[w].phase = REQ & !acc[w].parked then
      b := acc[w].b;
      g := find_key(acc[w].key);
      if g = GENS & (w = GRAM | w = WGEN) then
        finish(w);
        return true;
      endif;
      if g = GENS then
        if w = DL then
          error "bound downlink symbol lost its generation";
        endif;
        undefine acc[w].g;
        if rows_present(acc[w].key, b) then
          error "mismatch flag for rows that are still held";
        endif;
        refuse(w, true);
        return true;
      endif;
      acc[w].g := g;

      -- A bundle that the pilot never opened is invalid. Loads come after
      -- the pilot has completed, so a bundle not yet allocated never will be.
      if b >= nb(gen[g].layout) then
        refuse(w, false);
        return true;
      endif;

      switch gen[g].map[b].kind
      case NOT_YET:
        if w = GRAM | w = WGEN then
          acc[w].parked := true;
        else
          refuse(w, false);
        endif;
      case NO_SLOT:
        refuse(w, false);
      case FREED:
        if w = GRAM | w = WGEN then
          finish(w);
        else
          refuse(w, true);
        endif;
      case HELD:
        s := gen[g].map[b].slot;
        if slot[s].g != g | slot[s].b != b then
          error "map and slot tag disagree";
        endif;
        switch w
        case GRAM:
          if slot[s].state = ESTIMATED then
            grant(w, s);
          elsif slot[s].state = INVALID then
            finish(w);
          else
            acc[w].parked := true;
          endif;
        case WGEN:
          if slot[s].state = WAIT_D then
            grant(w, s);
          elsif slot[s].state = INVALID then
            finish(w);
          else
            error "weight generation for a bundle not waiting for D";
          endif;
        else
          if slot[s].state = VALID then
            grant(w, s);
          elsif slot[s].state = INVALID then
            refuse(w, false);
          else
            acc[w].parked := true;
          endif;
        endswitch;
      endswitch;
      return true;
    endif;
  endfor;
  return false;
end;

-- ============================================================================
-- Row access
-- ============================================================================

procedure row_access();
var
  s : slot_t;
  r : 1..ROWS;
begin
  for w : who_t do
    if acc[w].phase = ACT then
      s := acc[w].slot;
      r := ROWS + 1 - acc[w].rows;
      if w = CHE then
        slot[s].row[r].key := acc[w].key;
        slot[s].row[r].b := acc[w].b;
      else
        if isundefined(slot[s].row[r].key) then
          error "read of a row never written";
        endif;
        if slot[s].row[r].key != acc[w].key | slot[s].row[r].b != acc[w].b
        then
          error "reader received another generation's rows";
        endif;
      endif;
      acc[w].rows := acc[w].rows - 1;
      if acc[w].rows = 0 then
        acc[w].phase := RET;
      endif;
      return;
    endif;
  endfor;
end;

-- ============================================================================
-- Initial state
-- ============================================================================

startstate "reset"
begin
  undefine slot;
  for s : slot_t do
    slot[s].state := FREE;
  endfor;
  undefine gen;
  for g : gen_t do
    gen[g].live := false;
  endfor;
  undefine acc;
  for w : who_t do
    acc[w].phase := IDLE;
    acc[w].parked := false;
  endfor;
  pilot := false;
  done_g := GENS;
  undefine cur;
  undefine che_b;
  undefine che_gap;
  dl_on := false;
  undefine dl_g;
  undefine dl_key;
  undefine dl_next;
  undefine dl_late;
  ulq_n := 0;
  undefine ulq;
  for g : gen_t do
    hold[g] := 0;
  endfor;
  ul_fifo := false;
end;

-- ============================================================================
-- Clock
-- ============================================================================

rule "cycle"
  true
==>
var
  done : boolean;
begin
  if acc[CHE].phase = REQ then
    allocate();
  else
    done := retire_one();
    if !done then
      done := register_one();
    endif;
  endif;
  row_access();
  release_all();
  if pilot & che_gap < PERIOD then
    che_gap := che_gap + 1;
  endif;
end;

-- ============================================================================
-- Inputs
-- ============================================================================

-- Older generations a bundle of the current pilot must not overtake.
function overtakes(e : prb_t; c : 0..GENS) : boolean;
var
  g : gen_t;
begin
  if dl_on & dl_g != c then
    g := dl_g;
    if dl_next < nb(gen[g].layout) then
      if b_start(gen[g].layout, dl_next) < e then
        return true;
      endif;
    endif;
  endif;
  for w : who_t do
    if w != CHE & acc[w].phase != IDLE then
      if !isundefined(acc[w].g) then
        if acc[w].g != c & gen[acc[w].g].live then
          if b_start(gen[acc[w].g].layout, acc[w].b) < e then
            return true;
          endif;
        endif;
      endif;
    endif;
  endfor;
  for g : gen_t do
    if gen[g].live & g != c then
      for b : bundle_t do
        if b < nb(gen[g].layout) then
          if b_start(gen[g].layout, b) < e & gen[g].map[b].kind = HELD then
            if slot[gen[g].map[b].slot].state != VALID
              & slot[gen[g].map[b].slot].state != INVALID then
              return true;
            endif;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  return false;
end;

-- The pilot keeps one bundle behind: older bundles up to the end of the
-- bundle after the requested one are loaded and resolved.
function lead_end() : prb_t;
begin
  if che_b + 1 < nb(gen[cur].layout) then
    return b_end(gen[cur].layout, che_b + 1);
  endif;
  return b_end(gen[cur].layout, che_b);
end;

ruleset l : layout_t do
  rule "pilot starts"
    !pilot & acc[CHE].phase = IDLE
    & (!LEGAL | (forall g : gen_t do !(gen[g].live & gen[g].sup) endforall
                 & !overtakes(b_end(l, 0), GENS)))
  ==>
  var
    g : 0..GENS;
    k : 0..KEYS;
  begin
    g := GENS;
    for i : gen_t do
      if g = GENS & !gen[i].live then
        g := i;
      endif;
    endfor;
    if g = GENS then
      if LEGAL then
        error "generation table full under legal timing";
      endif;
    else
      k := KEYS;
      for i : key_t do
        if k = KEYS & !key_used(i) then
          k := i;
        endif;
      endfor;
      if k = KEYS then
        error "generation keys exhausted";
      endif;
      undefine gen[g];
      gen[g].live := true;
      gen[g].key := k;
      gen[g].layout := l;
      gen[g].done := false;
      gen[g].sup := false;
      for b : bundle_t do
        gen[g].map[b].kind := NOT_YET;
      endfor;
      pilot := true;
      cur := g;
      che_b := 0;
      che_gap := 0;
    endif;
  end;
endruleset;

rule "pilot passes a bundle"
  pilot & acc[CHE].phase = IDLE
  & (!LEGAL | (che_gap = PERIOD & !overtakes(lead_end(), cur)))
==>
begin
  che_gap := 0;
  acc[CHE].phase := REQ;
  acc[CHE].g := cur;
  acc[CHE].key := gen[cur].key;
  acc[CHE].b := che_b;
  che_b := che_b + 1;
  if che_b = nb(gen[cur].layout) then
    gen[cur].done := true;
    done_g := cur;
    pilot := false;
    undefine cur;
    undefine che_b;
    undefine che_gap;
  endif;
end;

ruleset g : gen_t; b : bundle_t do
  rule "gram takes a bundle"
    acc[GRAM].phase = IDLE & gen[g].live & gen[g].map[b].kind = HELD
    & slot[gen[g].map[b].slot].state = ESTIMATED
  ==>
  begin
    acc[GRAM].phase := REQ;
    acc[GRAM].g := g;
    acc[GRAM].key := gen[g].key;
    acc[GRAM].b := b;
  end;

  rule "D arrives"
    acc[WGEN].phase = IDLE & gen[g].live & gen[g].map[b].kind = HELD
    & slot[gen[g].map[b].slot].state = WAIT_D
  ==>
  begin
    acc[WGEN].phase := REQ;
    acc[WGEN].g := g;
    acc[WGEN].key := gen[g].key;
    acc[WGEN].b := b;
  end;

  rule "invalid D or bundle timeout"
    gen[g].live & gen[g].map[b].kind = HELD
    & (slot[gen[g].map[b].slot].state = ESTIMATED
       | slot[gen[g].map[b].slot].state = WAIT_D)
  ==>
  begin
    slot[gen[g].map[b].slot].state := INVALID;
    wake();
  end;
endruleset;

-- Keys that nothing refers to are interchangeable, so an uplink load of an
-- unknown key takes the lowest of them. Under legal timing a load of a live
-- generation comes from the FIFO, and this rule covers REs of a generation
-- the store no longer holds.
function lowest_unused(k : key_t) : boolean;
begin
  if key_used(k) then
    return false;
  endif;
  for j : key_t do
    if j < k & !key_used(j) then
      return false;
    endif;
  endfor;
  return true;
end;

-- A data RE of the newest completed generation enters the FIFO between
-- pilot symbols, and the RE at the head asks for its weights.
ruleset b : bundle_t do
  rule "uplink RE enters the FIFO"
    ulq_n < QMAX & newest() != GENS & !pilot & !gen[newest()].sup
  ==>
  begin
    ulq_n := ulq_n + 1;
    ulq[ulq_n].key := gen[newest()].key;
    ulq[ulq_n].b := b;
    hold[newest()] := hold[newest()] + 1;
  end;
endruleset;

rule "queued uplink RE requests weights"
  acc[UL].phase = IDLE & ulq_n > 0
==>
begin
  acc[UL].phase := REQ;
  acc[UL].key := ulq[1].key;
  acc[UL].b := ulq[1].b;
  undefine acc[UL].g;
  ul_fifo := true;
end;

ruleset k : key_t; b : bundle_t do
  rule "uplink RE requests weights"
    acc[UL].phase = IDLE & ulq_n = 0 & (key_used(k) | lowest_unused(k))
    & (!LEGAL | find_key(k) = GENS)
  ==>
  begin
    acc[UL].phase := REQ;
    acc[UL].key := k;
    acc[UL].b := b;
    undefine acc[UL].g;
  end;
endruleset;

-- A symbol finishes its intake before a newer pilot overtakes it, so under
-- the legal timing it does not start once that pilot has begun.
rule "downlink symbol starts"
  !dl_on & newest() != GENS & (!LEGAL | !gen[newest()].sup)
==>
begin
  dl_on := true;
  dl_g := newest();
  dl_key := gen[dl_g].key;
  dl_next := 0;
  dl_late := gen[dl_g].sup;
end;

rule "downlink symbol loads a bundle"
  dl_on & acc[DL].phase = IDLE & dl_next < nb(gen[dl_g].layout)
==>
begin
  acc[DL].phase := REQ;
  acc[DL].g := dl_g;
  acc[DL].key := dl_key;
  acc[DL].b := dl_next;
end;

rule "downlink symbol ends"
  dl_on & acc[DL].phase = IDLE
==>
begin
  dl_on := false;
  undefine dl_g;
  undefine dl_key;
  undefine dl_next;
  undefine dl_late;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "live keys distinct"
  forall i : gen_t do
    forall j : gen_t do
      (i < j & gen[i].live & gen[j].live) -> gen[i].key != gen[j].key
    endforall
  endforall;

invariant "a held slot is tagged with its bundle"
  forall g : gen_t do
    forall b : bundle_t do
      (gen[g].live & gen[g].map[b].kind = HELD) ->
        (slot[gen[g].map[b].slot].state != FREE
         & slot[gen[g].map[b].slot].g = g
         & slot[gen[g].map[b].slot].b = b)
    endforall
  endforall;

invariant "a queued RE holds its generation"
  forall i : 1..QMAX do
    i <= ulq_n -> find_key(ulq[i].key) != GENS
  endforall;

invariant "no slot held twice"
  forall s : slot_t do
    slot[s].state != FREE ->
      (gen[slot[s].g].live & gen[slot[s].g].map[slot[s].b].kind = HELD
       & gen[slot[s].g].map[slot[s].b].slot = s)
  endforall;

liveness "every access and superseded generation drains"
  !dl_on & !pilot & ulq_n = 0
  & forall w : who_t do acc[w].phase = IDLE endforall
  & forall g : gen_t do !(gen[g].live & gen[g].sup) endforall;
