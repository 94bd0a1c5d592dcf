-- =============================================================================
-- cbr_refresh.m : read-disturb refresh protocol of one bank
-- =============================================================================

const
  NLS:           2;
  NSP:           3;
  POWER_LOSSES:  2;
  REFRESHES:     3;
  RELOCATIONS:   1;
  PROGRAMS:      2;
  WEAK_SPARES:   1;
  WEAK_MAINS:    1;
  RECORD_FAILS:  1;

  -- Protocol switches. The values below are the rules the model signs off;
  -- run.sh flips each one to show that the checks catch its absence.
  READ_BACK_FIRST:    1;
  SWAP_AFTER_COMMIT:  1;
  ERASE_HOME:         1;
  HOLD_REFRESH:       1;
  HOME_WITHOUT_SPARE: 1;
  REFUSE_ON_ERROR:    1;

type
  lsect_t:   0..NLS-1;
  spare_t:   0..NSP-1;
  psect_t:   0..NLS+NSP-1;
  version_t: 0..PROGRAMS;
  budget_t:  0..3;

  spare_state_t: enum {FREE, MAPPED, RETIRED, HOME};
  spare_entry_t: record
    state: spare_state_t;
    lsect: lsect_t;
  end;
  table_t: array[spare_t] of spare_entry_t;

  -- Line data of a physical sector as one version of one logical sector
  data_state_t: enum {ERASED, WHOLE, TORN};
  sector_t: record
    state:   data_state_t;
    lsect:   lsect_t;
    version: version_t;
  end;

  command_t:  enum {CMD_NONE, CMD_REFRESH, CMD_RELOCATE};
  sequence_t: enum {SEQ_MAIN, SEQ_HOME, SEQ_MAPPED};
  phase_t:    enum {PH_ALLOC, PH_ERASE, PH_COPY, PH_CHECK, PH_RECORD, PH_SWAP, PH_IDLE};
  ending_t:   enum {OK, NO_SPARE, KEPT_ON_SPARE};

var
  -- ---------------------------------------------------------------------------
  -- Array and records
  -- ---------------------------------------------------------------------------
  flash:        array[psect_t] of sector_t;
  durable:      table_t;
  doubt_valid:  boolean;
  doubt:        table_t;

  -- ---------------------------------------------------------------------------
  -- Ghost state and budgets
  -- ---------------------------------------------------------------------------
  latest:         array[lsect_t] of version_t;
  checked:        array[psect_t] of boolean;
  previous_valid: boolean;
  previous:       table_t;
  losses_left:    budget_t;
  refreshes_left: budget_t;
  moves_left:     budget_t;
  programs_left:  budget_t;
  weak_spares:    budget_t;
  weak_mains:     budget_t;
  record_fails:   budget_t;

  -- ---------------------------------------------------------------------------
  -- Bank and record store
  -- ---------------------------------------------------------------------------
  ready:      boolean;
  rec_error:  boolean;
  cam:        table_t;
  last_spare: spare_t;

  -- ---------------------------------------------------------------------------
  -- Repair engine
  -- ---------------------------------------------------------------------------
  command:     command_t;
  phase:       phase_t;
  sequence:    sequence_t;
  second_move: boolean;
  from_home:   boolean;
  target:      lsect_t;
  source:      psect_t;
  dest:        psect_t;
  dest_spare:  spare_t;
  went_weak:   boolean;
  retired_any: boolean;
  ending:      ending_t;
  work:        table_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function in_use(e: spare_entry_t): boolean;
begin
  return e.state = MAPPED | e.state = HOME;
end;

function lookup(t: table_t; l: lsect_t): psect_t;
begin
  for s: spare_t do
    if in_use(t[s]) & t[s].lsect = l then
      return NLS + s;
    end;
  end;
  return l;
end;

function table_ok(t: table_t): boolean;
begin
  for a: spare_t do
    for b: spare_t do
      if a < b & in_use(t[a]) & in_use(t[b]) & t[a].lsect = t[b].lsect then
        return false;
      end;
    end;
  end;
  return true;
end;

function whole_latest(p: psect_t; l: lsect_t): boolean;
begin
  return flash[p].state = WHOLE & flash[p].lsect = l & flash[p].version = latest[l];
end;

procedure set_free(var e: spare_entry_t);
begin
  e.state := FREE;
  undefine e.lsect;
end;

procedure set_retired(var e: spare_entry_t);
begin
  e.state := RETIRED;
  undefine e.lsect;
end;

procedure tear(p: psect_t);
begin
  flash[p].state := TORN;
  undefine flash[p].lsect;
  undefine flash[p].version;
  checked[p] := false;
end;

procedure end_command();
begin
  command := CMD_NONE;
  phase   := PH_IDLE;
  undefine sequence;
  undefine second_move;
  undefine from_home;
  undefine target;
  undefine source;
  undefine dest;
  undefine dest_spare;
  undefine went_weak;
  undefine retired_any;
  undefine ending;
  undefine work;
end;

function held(l: lsect_t): boolean;
begin
  if command = CMD_REFRESH & HOLD_REFRESH = 0 then
    return false;
  end;
  return command != CMD_NONE & target = l;
end;

-- Free spare for the next destination: in turn after the last one for a
-- refresh, the lowest one for a relocation.
function next_free(var k: spare_t): boolean;
var s: spare_t;
begin
  for i: 1..NSP do
    if command = CMD_REFRESH then
      s := (last_spare + i) % NSP;
    else
      s := i - 1;
    end;
    if work[s].state = FREE then
      k := s;
      return true;
    end;
  end;
  return false;
end;

-- Table and ending of a move whose read-back passed
procedure move_done();
var old: psect_t;
begin
  if command = CMD_RELOCATE then
    old := lookup(work, target);
    if old >= NLS then
      set_retired(work[old - NLS]);
    end;
    work[dest_spare].state := MAPPED;
    work[dest_spare].lsect := target;
    ending := OK;
  else
    switch sequence
    case SEQ_MAIN:
      if second_move then
        set_free(work[source - NLS]);
      else
        work[dest_spare].state := HOME;
        work[dest_spare].lsect := target;
      end;
    case SEQ_HOME:
      set_free(work[source - NLS]);
    case SEQ_MAPPED:
      set_free(work[source - NLS]);
      work[dest_spare].state := MAPPED;
      work[dest_spare].lsect := target;
    endswitch;
    ending := OK;
  end;
end;

procedure start_record();
begin
  if SWAP_AFTER_COMMIT = 0 then
    cam := work;
  end;
  phase := PH_RECORD;
end;

procedure power_up();
begin
  ready          := false;
  rec_error      := false;
  last_spare     := NSP - 1;
  previous_valid := false;
  undefine previous;
  undefine cam;
  end_command();
end;

-- =============================================================================
-- Start state: data on the main sectors, no spare in use
-- =============================================================================

startstate "cold"
begin
  for p: psect_t do
    if p < NLS then
      flash[p].state   := WHOLE;
      flash[p].lsect   := p;
      flash[p].version := 0;
    else
      flash[p].state := ERASED;
      undefine flash[p].lsect;
      undefine flash[p].version;
    end;
    checked[p] := false;
  end;
  for s: spare_t do
    set_free(durable[s]);
  end;
  doubt_valid := false;
  undefine doubt;
  for l: lsect_t do
    latest[l] := 0;
  end;
  losses_left    := POWER_LOSSES;
  refreshes_left := REFRESHES;
  moves_left     := RELOCATIONS;
  programs_left  := PROGRAMS;
  weak_spares    := WEAK_SPARES;
  weak_mains     := WEAK_MAINS;
  record_fails   := RECORD_FAILS;
  power_up();
end;

-- =============================================================================
-- Power loss and boot
-- =============================================================================

-- A cut erase or copy leaves its destination partly written. A cut record
-- write may end committed or not (record log model).
ruleset committed: boolean do
rule "power loss"
  losses_left > 0 & (phase = PH_RECORD | !committed)
==>
begin
  losses_left := losses_left - 1;
  cover "power loss in the copy back" phase = PH_COPY & dest < NLS;
  if phase = PH_ERASE | phase = PH_COPY then
    tear(dest);
  end;
  if phase = PH_RECORD & committed then
    durable     := work;
    doubt_valid := false;
    undefine doubt;
  end;
  power_up();
end;
end;

-- A failed write leaves a slot that a boot may resolve either way.
ruleset take_doubt: boolean do
rule "boot load"
  !ready & (!take_doubt | doubt_valid)
==>
begin
  if take_doubt then
    cover "boot takes the failed record" true;
    durable := doubt;
  end;
  doubt_valid := false;
  undefine doubt;
  cam   := durable;
  ready := true;
end;
end;

-- =============================================================================
-- Commands
-- =============================================================================

function engine_free(): boolean;
begin
  return ready & !rec_error & command = CMD_NONE;
end;

procedure start_refresh(l: lsect_t);
var p: psect_t;
begin
  refreshes_left := refreshes_left - 1;
  command     := CMD_REFRESH;
  target      := l;
  work        := cam;
  retired_any := false;
  second_move := false;
  p := lookup(cam, l);
  if p < NLS then
    sequence  := SEQ_MAIN;
    from_home := false;
    source    := p;
    phase     := PH_ALLOC;
  else
    source    := p;
    from_home := cam[p - NLS].state = HOME;
    cover "refresh from state 3" from_home;
    if from_home & HOME_WITHOUT_SPARE = 1 then
      sequence := SEQ_HOME;
      dest     := l;
      phase    := PH_ERASE;
    else
      sequence := SEQ_MAPPED;
      phase    := PH_ALLOC;
    end;
  end;
end;

-- A queue entry names a physical sector and may be stale by the time the
-- engine takes it.
ruleset p: psect_t do
rule "refresh from the queue"
  engine_free() & refreshes_left > 0
==>
begin
  if p < NLS then
    if lookup(cam, p) != p then
      cover "queued main sector dropped" true;
      refreshes_left := refreshes_left - 1;
    else
      start_refresh(p);
    end;
  elsif in_use(cam[p - NLS]) then
    start_refresh(cam[p - NLS].lsect);
  else
    cover "queued spare dropped" true;
    refreshes_left := refreshes_left - 1;
  end;
end;
end;

ruleset l: lsect_t do
rule "refresh from REPAIR_CTRL"
  engine_free() & refreshes_left > 0
==>
begin
  start_refresh(l);
end;
end;

ruleset l: lsect_t do
rule "relocation"
  engine_free() & moves_left > 0
==>
begin
  cover "relocation from state 3" lookup(cam, l) >= NLS & cam[lookup(cam, l) - NLS].state = HOME;
  moves_left  := moves_left - 1;
  command     := CMD_RELOCATE;
  target      := l;
  work        := cam;
  retired_any := false;
  from_home   := false;
  source      := lookup(cam, l);
  phase       := PH_ALLOC;
end;
end;

ruleset l: lsect_t do
rule "user program"
  ready & (!rec_error | REFUSE_ON_ERROR = 0) & programs_left > 0 & !held(l)
==>
var p: psect_t;
begin
  programs_left := programs_left - 1;
  p := lookup(cam, l);
  latest[l] := latest[l] + 1;
  if flash[p].state = WHOLE & flash[p].lsect = l then
    flash[p].version := latest[l];
  else
    tear(p);
  end;
end;
end;

-- =============================================================================
-- Repair engine
-- =============================================================================

rule "allocate a spare"
  phase = PH_ALLOC
==>
var k: spare_t;
begin
  if next_free(k) then
    dest_spare := k;
    dest       := NLS + k;
    if command = CMD_REFRESH then
      last_spare := k;
    end;
    phase := PH_ERASE;
  else
    assert !from_home "a refresh from state 3 goes home without a free spare";
    cover "NO_SPARE" true;
    if retired_any then
      cover "NO_SPARE with a spare retired on the way" true;
      ending := NO_SPARE;
      start_record();
    else
      end_command();
    end;
  end;
end;

rule "erase"
  phase = PH_ERASE
==>
begin
  if ERASE_HOME = 1 | dest >= NLS then
    flash[dest].state := ERASED;
    undefine flash[dest].lsect;
    undefine flash[dest].version;
  end;
  checked[dest] := false;
  phase := PH_COPY;
end;

-- Programming over cells that are not erased cannot restore them, so the
-- destination is torn.
ruleset weak: boolean do
rule "copy"
  phase = PH_COPY
  & (!weak | (command = CMD_REFRESH
              & ((dest >= NLS & weak_spares > 0) | (dest < NLS & weak_mains > 0))))
==>
begin
  went_weak := weak;
  if weak then
    if dest >= NLS then
      weak_spares := weak_spares - 1;
    else
      weak_mains := weak_mains - 1;
    end;
  end;
  if !weak & flash[dest].state = ERASED & flash[source].state = WHOLE then
    flash[dest] := flash[source];
  else
    tear(dest);
  end;
  if command = CMD_RELOCATE then
    checked[dest] := true;
    move_done();
    start_record();
  elsif READ_BACK_FIRST = 1 then
    phase := PH_CHECK;
  else
    move_done();
    start_record();
  end;
end;
end;

rule "read-back"
  phase = PH_CHECK
==>
begin
  if flash[dest].state = WHOLE & flash[dest] = flash[source] then
    checked[dest] := true;
    move_done();
    start_record();
  else
    assert went_weak "a read-back fails only on a weak sector";
    if dest >= NLS then
      cover "weak spare retired" true;
      set_retired(work[dest_spare]);
      retired_any := true;
      undefine dest;
      undefine dest_spare;
      phase := PH_ALLOC;
    else
      -- main sector failed: the data stays on the spare in state 1
      cover "KEPT_ON_SPARE" true;
      work[source - NLS].state := MAPPED;
      ending := KEPT_ON_SPARE;
      start_record();
    end;
  end;
end;

-- =============================================================================
-- Record write and swap
-- =============================================================================

ruleset fail: boolean do
rule "record write"
  phase = PH_RECORD & (!fail | record_fails > 0)
==>
begin
  assert table_ok(work) "no table has two spares in state 1 or 3 for one sector";
  for l: lsect_t do
    if lookup(work, l) != lookup(durable, l) then
      assert checked[lookup(work, l)]
        "a record never names a destination before its read-back passed";
    end;
  end;

  if fail then
    cover "failed record write of a refresh" command = CMD_REFRESH;
    record_fails := record_fails - 1;
    rec_error    := true;
    doubt_valid  := true;
    doubt        := work;
    end_command();
  else
    previous_valid := true;
    previous       := durable;
    durable        := work;
    if SWAP_AFTER_COMMIT = 1 then
      phase := PH_SWAP;
    else
      previous_valid := false;
      undefine previous;
      if command = CMD_REFRESH & sequence = SEQ_MAIN & !second_move & ending = OK then
        phase := PH_SWAP;
      else
        end_command();
      end;
    end;
  end;
end;
end;

rule "cam swap"
  phase = PH_SWAP
==>
begin
  cam := durable;
  previous_valid := false;
  undefine previous;
  if command = CMD_REFRESH & sequence = SEQ_MAIN & !second_move & ending = OK then
    -- home again from the spare just recorded in state 3
    second_move := true;
    source      := dest;
    dest        := target;
    undefine dest_spare;
    undefine went_weak;
    undefine ending;
    phase := PH_ERASE;
  else
    end_command();
  end;
end;

-- =============================================================================
-- Invariants
-- =============================================================================

invariant "each logical sector maps to exactly one physical sector"
  !ready | table_ok(cam);

invariant "no committed table has two spares in state 1 or 3 for one sector"
  table_ok(durable) & (!doubt_valid | table_ok(doubt));

invariant "host read returns the latest version"
  !ready | forall l: lsect_t do whole_latest(lookup(cam, l), l) end;

invariant "the mapping in force is committed"
  !ready | cam = durable | (previous_valid & phase = PH_SWAP & cam = previous);

invariant "every committed mapping holds the latest version"
  forall l: lsect_t do
    whole_latest(lookup(durable, l), l)
    & (!doubt_valid | whole_latest(lookup(doubt, l), l))
  end;

liveness "bank becomes ready and idle"
  ready & command = CMD_NONE;
