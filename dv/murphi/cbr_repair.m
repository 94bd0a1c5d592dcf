-- =============================================================================
-- cbr_repair.m : repair and record protocol of one bank
-- =============================================================================

const
  NLS:           2;
  NLINES:        2;
  NSP:           2;
  NSLOTS:        3;
  NVAL:          1;
  WEAK_SPARE:    1;
  POWER_LOSSES:  2;
  REPAIRS:       2;
  USER_CMDS:     1;
  COPY_FAILS:    1;
  HOST_SECTORS:  1;
  USER_ERASE:    0;

  -- The first repair and the first user command take these sectors, or any
  -- sector at NLS. run.sh splits a large budget into one run per choice.
  FIRST_REPAIR:  2;
  FIRST_USER:    2;

  -- Protocol switches. The values below are the rules the model signs off;
  -- run.sh flips each one to show that the checks catch its absence.
  HOLD_AT_GRANT:          1;
  FILL_KILL:              1;
  RELEASE_AT_SWAP:        1;
  BOOT_REWRITE:           1;
  BOOT_SCAN_ALL:          1;
  READ_ONLY_ON_LOG_ERROR: 1;

type
  lsect_t:        0..NLS-1;
  line_t:         0..NLINES-1;
  spare_t:        0..NSP-1;
  psect_t:        0..NLS+NSP-1;
  slot_t:         0..NSLOTS-1;
  slot_or_none_t: 0..NSLOTS;
  copy_t:         0..2;
  data_t:         0..NVAL;
  expect_t:       0..NVAL+1;
  outcome_t:      0..2;
  budget_t:       0..3;

  spare_state_t: enum {FREE, MAPPED, RETIRED};
  spare_entry_t: record
    state: spare_state_t;
    lsect: lsect_t;
  end;
  table_t: array[spare_t] of spare_entry_t;

  copy_state_t: enum {BLANK, FAINT, PARTIAL, GOOD};

  cells_t: record
    value:  data_t;
    moving: boolean;
    target: data_t;
  end;

  cam_entry_t: record
    valid: boolean;
    lsect: lsect_t;
  end;
  cam_t: array[spare_t] of cam_entry_t;

  buffer_entry_t: record
    valid: boolean;
    lsect: lsect_t;
    line:  line_t;
    data:  data_t;
  end;

  store_state_t:  enum {ST_SCAN, ST_DECIDE, ST_WRITE, ST_CHECK, ST_PULSE,
                        ST_SHADOW, ST_SWAP, ST_IDLE};
  engine_t:       enum {PE_FREE, PE_STORE, PE_REPAIR, PE_USER};
  repair_state_t: enum {RP_IDLE, RP_ALLOC, RP_ERASE, RP_READ, RP_PROG,
                        RP_RECORD, RP_WAIT};
  user_state_t:   enum {US_IDLE, US_PEND, US_PROG, US_ERASE};
  user_op_t:      enum {OP_PROG, OP_ERASE};
  host_state_t:   enum {HS_IDLE, HS_WAIT, HS_FILL};

var
  -- ---------------------------------------------------------------------------
  -- Nonvolatile array
  -- ---------------------------------------------------------------------------
  flash:      array[psect_t] of array[line_t] of cells_t;
  copies:     array[slot_t] of array[copy_t] of copy_state_t;
  slot_table: array[slot_t] of table_t;

  -- ---------------------------------------------------------------------------
  -- Ghost state and budgets
  -- ---------------------------------------------------------------------------
  expect:          array[lsect_t] of array[line_t] of expect_t;
  durable:         table_t;
  pending_valid:   boolean;
  pending:         table_t;
  previous_valid:  boolean;
  previous:        table_t;
  losses_left:     budget_t;
  repairs_left:    budget_t;
  user_left:       budget_t;
  copy_fails_left: budget_t;

  -- ---------------------------------------------------------------------------
  -- Record store, CAM and bank state
  -- ---------------------------------------------------------------------------
  ready:        boolean;
  read_only:    boolean;
  table:        table_t;
  next_slot:    slot_or_none_t;
  cam:          cam_t;
  shadow:       cam_t;
  store:        store_state_t;
  engine:       engine_t;
  scan_slot:    slot_or_none_t;
  scan_top:     slot_or_none_t;
  scan_chosen:  slot_or_none_t;
  scan_clean:   boolean;
  scan_stopped: boolean;
  write_table:  table_t;
  write_copy:   copy_t;
  write_boot:   boolean;
  write_pulsed: boolean;

  -- ---------------------------------------------------------------------------
  -- Repair engine
  -- ---------------------------------------------------------------------------
  repair:       repair_state_t;
  repair_lsect: lsect_t;
  repair_spare: spare_t;
  repair_line:  line_t;
  repair_data:  data_t;
  repair_table: table_t;

  -- ---------------------------------------------------------------------------
  -- User programmer and host reader
  -- ---------------------------------------------------------------------------
  user:        user_state_t;
  user_op:     user_op_t;
  user_lsect:  lsect_t;
  user_line:   line_t;
  user_data:   data_t;
  user_psect:  psect_t;
  user_mapped: boolean;

  host:       host_state_t;
  host_lsect: lsect_t;
  host_line:  line_t;
  host_data:  data_t;
  host_kill:  boolean;

  buffer:     buffer_entry_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function lookup(lsect: lsect_t): psect_t;
begin
  for s: spare_t do
    if cam[s].valid & cam[s].lsect = lsect then
      return NLS + s;
    end;
  end;
  return lsect;
end;

function empty_table(): table_t;
var t: table_t;
begin
  for s: spare_t do
    t[s].state := FREE;
    undefine t[s].lsect;
  end;
  return t;
end;

procedure clear_cam();
begin
  for s: spare_t do
    cam[s].valid := false;
    undefine cam[s].lsect;
    shadow[s].valid := false;
    undefine shadow[s].lsect;
  end;
end;

procedure clear_buffer();
begin
  buffer.valid := false;
  undefine buffer.lsect;
  undefine buffer.line;
  undefine buffer.data;
end;

-- Program or erase pulse start and CAM swap. A read between its strobe and
-- its fill still returns data but must not fill.
procedure invalidate();
begin
  clear_buffer();
  if host = HS_FILL then
    host_kill := true;
  end;
end;

-- A read of moving cells returns the old or the new value.
function sense(cells: cells_t; pick: outcome_t): data_t;
begin
  if cells.moving & pick = 1 then
    return cells.target;
  end;
  return cells.value;
end;

-- Pick 2 is a double error, seen only on moving cells.
function pick_ok(cells: cells_t; pick: outcome_t): boolean;
begin
  return pick = 0 | (pick = 1 & cells.moving);
end;

function pick_or_double_ok(cells: cells_t; pick: outcome_t): boolean;
begin
  return pick = 0 | cells.moving;
end;

-- Lines whose user command is mid-pulse may read old or new data.
function line_in_flux(lsect: lsect_t; line: line_t): boolean;
begin
  return (user = US_PROG & user_lsect = lsect & user_line = line)
       | (user = US_ERASE & user_lsect = lsect);
end;

procedure check_data(lsect: lsect_t; line: line_t; data: data_t);
begin
  if !line_in_flux(lsect, line) & expect[lsect][line] != NVAL + 1 then
    assert data = expect[lsect][line] "host read returns the latest programmed data";
  end;
end;

function table_ok(t: table_t): boolean;
begin
  for a: spare_t do
    for b: spare_t do
      if a < b & t[a].state = MAPPED & t[b].state = MAPPED & t[a].lsect = t[b].lsect then
        return false;
      end;
    end;
  end;
  return true;
end;

function store_wants_engine(): boolean;
begin
  return store = ST_CHECK;
end;

function repair_wants_engine(): boolean;
begin
  return repair = RP_ERASE | repair = RP_PROG;
end;

procedure start_boot();
begin
  store        := ST_SCAN;
  scan_slot    := 0;
  scan_top     := NSLOTS;
  scan_chosen  := NSLOTS;
  scan_clean   := true;
  scan_stopped := false;
  table        := empty_table();
  undefine write_table;
  undefine write_copy;
  undefine write_boot;
  undefine write_pulsed;
  undefine next_slot;
end;

-- -----------------------------------------------------------------------------
-- Dead state
-- -----------------------------------------------------------------------------

-- Cells of a sector that no table, command or CAM entry names, and the table
-- of a slot that can no longer get two votes, are undefined so that states
-- which differ only there merge. A read of an undefined value stops the run,
-- so a sector dropped too early shows up as an error, not as a lost state.
function maps_home(t: table_t; lsect: lsect_t): boolean;
begin
  for s: spare_t do
    if t[s].state = MAPPED & t[s].lsect = lsect then
      return false;
    end;
  end;
  return true;
end;

function maps_spare(t: table_t; spare: spare_t): boolean;
begin
  return t[spare].state = MAPPED;
end;

function cam_home(c: cam_t; lsect: lsect_t): boolean;
begin
  for s: spare_t do
    if c[s].valid & c[s].lsect = lsect then
      return false;
    end;
  end;
  return true;
end;

function table_names(t: table_t; p: psect_t): boolean;
begin
  if p < NLS then
    return maps_home(t, p);
  end;
  return maps_spare(t, p - NLS);
end;

function sector_used(p: psect_t): boolean;
begin
  if p < NLS then
    if cam_home(cam, p) | cam_home(shadow, p) then
      return true;
    end;
  elsif cam[p - NLS].valid | shadow[p - NLS].valid then
    return true;
  end;

  if table_names(durable, p) | table_names(table, p) then
    return true;
  end;
  if pending_valid & table_names(pending, p) then
    return true;
  end;
  if previous_valid & table_names(previous, p) then
    return true;
  end;
  if !isundefined(write_table[0].state) & table_names(write_table, p) then
    return true;
  end;

  if repair != RP_IDLE & repair != RP_ALLOC & repair != RP_ERASE
     & !isundefined(repair_spare) & NLS + repair_spare = p then
    return true;
  end;
  if !isundefined(repair_table[0].state) & table_names(repair_table, p) then
    return true;
  end;
  if user != US_IDLE & !isundefined(user_psect) & user_psect = p then
    return true;
  end;
  return false;
end;

function live_copies(k: slot_t): 0..3;
var count: 0..3;
begin
  count := 0;
  for c: copy_t do
    if copies[k][c] = PARTIAL | copies[k][c] = GOOD then
      count := count + 1;
    end;
  end;
  return count;
end;

procedure forget_dead_state();
begin
  for p: psect_t do
    if !sector_used(p) then
      for l: line_t do
        undefine flash[p][l];
      end;
    end;
  end;

  for k: slot_t do
    if (store != ST_PULSE | next_slot != k) & live_copies(k) < 2 then
      undefine slot_table[k];
    end;
  end;
end;

procedure finish_write_error();
begin
  if write_boot then
    if READ_ONLY_ON_LOG_ERROR = 1 then
      read_only := true;
    end;
    store := ST_SHADOW;
  else
    if write_pulsed & READ_ONLY_ON_LOG_ERROR = 1 then
      read_only := true;
    end;
    if !write_pulsed then
      pending_valid := false;
      undefine pending;
    end;
    store  := ST_IDLE;
    repair := RP_IDLE;
    undefine repair_lsect;
    undefine repair_spare;
    undefine repair_line;
    undefine repair_data;
    undefine repair_table;
  end;
  undefine write_table;
  undefine write_copy;
  undefine write_boot;
  undefine write_pulsed;
  forget_dead_state();
end;

procedure abandon_slot();
begin
  next_slot  := next_slot + 1;
  undefine write_copy;
  store      := ST_WRITE;
  engine     := PE_FREE;
  forget_dead_state();
end;

procedure end_repair();
begin
  repair := RP_IDLE;
  undefine repair_lsect;
  undefine repair_spare;
  undefine repair_line;
  undefine repair_data;
  undefine repair_table;
end;

-- =============================================================================
-- Start state: erased array, empty log, cold boot
-- =============================================================================

startstate "cold"
begin
  for p: psect_t do
    for l: line_t do
      flash[p][l].value  := 0;
      flash[p][l].moving := false;
      undefine flash[p][l].target;
    end;
  end;
  for k: slot_t do
    for c: copy_t do
      copies[k][c] := BLANK;
    end;
    undefine slot_table[k];
  end;
  for s: lsect_t do
    for l: line_t do
      expect[s][l] := 0;
    end;
  end;
  durable         := empty_table();
  pending_valid   := false;
  undefine pending;
  previous_valid  := false;
  undefine previous;
  losses_left     := POWER_LOSSES;
  repairs_left    := REPAIRS;
  user_left       := USER_CMDS;
  copy_fails_left := COPY_FAILS;
  ready           := false;
  read_only       := false;
  clear_cam();
  clear_buffer();
  engine          := PE_FREE;
  start_boot();
  end_repair();
  user := US_IDLE;
  undefine user_op;
  undefine user_lsect;
  undefine user_line;
  undefine user_data;
  undefine user_psect;
  undefine user_mapped;
  host := HS_IDLE;
  undefine host_lsect;
  undefine host_line;
  undefine host_data;
  undefine host_kill;

  forget_dead_state();
end;

-- =============================================================================
-- Power loss
-- =============================================================================

rule "power loss"
  losses_left > 0
==>
begin
  losses_left := losses_left - 1;

  -- user data under a cut pulse is unknown
  if user = US_PROG then
    expect[user_lsect][user_line] := NVAL + 1;
  end;
  if user = US_ERASE then
    for l: line_t do
      expect[user_lsect][l] := NVAL + 1;
    end;
  end;

  ready     := false;
  read_only := false;
  previous_valid := false;
  undefine previous;
  clear_cam();
  clear_buffer();
  engine := PE_FREE;
  start_boot();
  end_repair();
  user := US_IDLE;
  undefine user_op;
  undefine user_lsect;
  undefine user_line;
  undefine user_data;
  undefine user_psect;
  undefine user_mapped;
  host := HS_IDLE;
  undefine host_lsect;
  undefine host_line;
  undefine host_data;
  undefine host_kill;

  forget_dead_state();
end;

-- =============================================================================
-- Boot load
-- =============================================================================

-- Outcome per copy: FAINT 0 blank, 1 not blank at erase-verify; PARTIAL 0
-- clean record, 1 record after correction, 2 unreadable.
function outcome_ok(state: copy_state_t; o: outcome_t): boolean;
begin
  switch state
  case BLANK:   return o = 0;
  case FAINT:   return o < 2;
  case PARTIAL: return true;
  else          return o = 0;
  endswitch;
end;

ruleset o0: outcome_t; o1: outcome_t; o2: outcome_t do
rule "boot scan slot"
  store = ST_SCAN & scan_slot < NSLOTS
  & outcome_ok(copies[scan_slot][0], o0)
  & outcome_ok(copies[scan_slot][1], o1)
  & outcome_ok(copies[scan_slot][2], o2)
==>
var
  outcome:  array[copy_t] of outcome_t;
  blank:    boolean;
  votes:    0..3;
  clean:    boolean;
begin
  outcome[0] := o0;
  outcome[1] := o1;
  outcome[2] := o2;
  blank := true;
  votes := 0;
  clean := true;
  for c: copy_t do
    switch copies[scan_slot][c]
    case BLANK:
      clean := false;
    case FAINT:
      if outcome[c] = 1 then blank := false; end;
      clean := false;
    case PARTIAL:
      blank := false;
      if outcome[c] = 0 then votes := votes + 1; end;
      if outcome[c] = 1 then votes := votes + 1; clean := false; end;
      if outcome[c] = 2 then clean := false; end;
    case GOOD:
      blank := false;
      votes := votes + 1;
    endswitch;
  end;

  if blank then
    if BOOT_SCAN_ALL = 0 then
      scan_stopped := true;
    end;
  else
    scan_top := scan_slot;
    if votes >= 2 & table_ok(slot_table[scan_slot]) then
      scan_chosen := scan_slot;
      scan_clean  := clean;
    end;
  end;
  if scan_stopped | scan_slot = NSLOTS - 1 then
    store := ST_DECIDE;
    undefine scan_slot;
  else
    scan_slot := scan_slot + 1;
  end;
end;
end;

rule "boot choose table"
  store = ST_DECIDE
==>
var rewrite: boolean;
begin
  if scan_chosen < NSLOTS then
    table := slot_table[scan_chosen];
  else
    table := empty_table();
  end;

  assert table = durable | (pending_valid & table = pending)
    "boot resolves to the old or the new mapping";

  rewrite := (scan_chosen < NSLOTS & !scan_clean)
           | (scan_top < NSLOTS & scan_chosen < NSLOTS & scan_top > scan_chosen)
           | (scan_top < NSLOTS & scan_chosen = NSLOTS);
  if scan_top < NSLOTS then
    next_slot := scan_top + 1;
  else
    next_slot := 0;
  end;

  undefine scan_top;
  undefine scan_chosen;
  undefine scan_clean;
  undefine scan_stopped;

  if rewrite & BOOT_REWRITE = 1 then
    write_table  := table;
    write_boot   := true;
    write_pulsed := false;
    store        := ST_WRITE;
  else
    store := ST_SHADOW;
  end;

  forget_dead_state();
end;

-- =============================================================================
-- Record write: next blank slot, copies 0, 1, 2 in order
-- =============================================================================

rule "record slot"
  store = ST_WRITE
==>
begin
  if next_slot = NSLOTS then
    finish_write_error();
  else
    write_copy := 0;
    store      := ST_CHECK;
  end;
end;

ruleset faint_blank: boolean do
rule "record copy blank check"
  store = ST_CHECK & engine = PE_FREE
  & (faint_blank | copies[next_slot][write_copy] = FAINT)
==>
begin
  engine := PE_STORE;
  switch copies[next_slot][write_copy]
  case BLANK:
    store := ST_PULSE;
  case FAINT:
    if faint_blank then
      store := ST_PULSE;
    else
      abandon_slot();
    end;
  else
    abandon_slot();
  endswitch;
  if store = ST_PULSE then
    slot_table[next_slot] := write_table;
  end;
end;
end;

-- Outcome 0 intermediate faint, 1 intermediate partial, 2 verified.
ruleset outcome: outcome_t do
rule "record copy pulse"
  store = ST_PULSE
==>
begin
  write_pulsed := true;
  switch outcome
  case 0:
    if copies[next_slot][write_copy] != PARTIAL then
      copies[next_slot][write_copy] := FAINT;
    end;
  case 1:
    copies[next_slot][write_copy] := PARTIAL;
  case 2:
    copies[next_slot][write_copy] := GOOD;
    engine := PE_FREE;
    if write_copy = 2 then
      -- committed
      previous_valid := true;
      previous       := durable;
      next_slot := next_slot + 1;
      durable   := write_table;
      pending_valid := false;
      undefine pending;
      table     := write_table;
      store     := ST_SHADOW;
      undefine write_table;
      undefine write_copy;
      undefine write_boot;
      undefine write_pulsed;
      forget_dead_state();
    else
      write_copy := write_copy + 1;
      store      := ST_CHECK;
    end;
  endswitch;
end;
end;

rule "record copy exhausted"
  store = ST_PULSE & copy_fails_left > 0
==>
begin
  copy_fails_left := copy_fails_left - 1;
  write_pulsed    := true;
  copies[next_slot][write_copy] := PARTIAL;
  abandon_slot();
end;

-- =============================================================================
-- CAM shadow write and swap
-- =============================================================================

rule "cam shadow write"
  store = ST_SHADOW
==>
begin
  for s: spare_t do
    if table[s].state = MAPPED then
      shadow[s].valid := true;
      shadow[s].lsect := table[s].lsect;
    else
      shadow[s].valid := false;
      undefine shadow[s].lsect;
    end;
  end;
  store := ST_SWAP;
end;

rule "cam swap"
  store = ST_SWAP
==>
begin
  cam := shadow;
  invalidate();
  previous_valid := false;
  undefine previous;
  store := ST_IDLE;
  if !ready then
    ready := true;
    if !read_only then
      durable       := table;
      pending_valid := false;
      undefine pending;
    end;
  end;
  if repair = RP_WAIT & RELEASE_AT_SWAP = 1 then
    end_repair();
  end;

  forget_dead_state();
end;

-- =============================================================================
-- Repair engine
-- =============================================================================

ruleset s: lsect_t do
rule "repair candidate"
  ready & !read_only & repair = RP_IDLE & repairs_left > 0 & store = ST_IDLE
  & (repairs_left < REPAIRS | FIRST_REPAIR = NLS | s = FIRST_REPAIR)
==>
begin
  repairs_left := repairs_left - 1;
  repair_lsect := s;
  repair_table := table;
  repair       := RP_ALLOC;
end;
end;

rule "repair allocate"
  repair = RP_ALLOC
==>
var found: boolean;
begin
  found := false;
  for s: spare_t do
    if !found & repair_table[s].state = FREE then
      found        := true;
      repair_spare := s;
    end;
  end;
  if found then
    repair := RP_ERASE;
  else
    -- no spare free: repair fails, mapping unchanged
    end_repair();
    forget_dead_state();
  end;
end;

ruleset exhaust: boolean do
rule "repair spare erase"
  repair = RP_ERASE & engine = PE_FREE & !store_wants_engine()
  & (!exhaust | repair_spare = WEAK_SPARE)
==>
begin
  invalidate();
  if exhaust then
    repair_table[repair_spare].state := RETIRED;
    undefine repair_table[repair_spare].lsect;
    undefine repair_spare;
    repair := RP_ALLOC;
    forget_dead_state();
  else
    for l: line_t do
      flash[NLS + repair_spare][l].value  := 0;
      flash[NLS + repair_spare][l].moving := false;
      undefine flash[NLS + repair_spare][l].target;
    end;
    repair_line := 0;
    repair      := RP_READ;
  end;
end;
end;

-- Source read at nominal through ECC. Moving cells may give a double error,
-- which aborts the relocation with the mapping unchanged.
ruleset pick: outcome_t do
rule "repair source read"
  repair = RP_READ & pick_or_double_ok(flash[lookup(repair_lsect)][repair_line], pick)
==>
var cells: cells_t;
begin
  cells := flash[lookup(repair_lsect)][repair_line];
  if pick = 2 then
    end_repair();
    forget_dead_state();
  else
    repair_data := sense(cells, pick);
    repair      := RP_PROG;
  end;
end;
end;

ruleset exhaust: boolean do
rule "repair spare program"
  repair = RP_PROG & engine = PE_FREE & !store_wants_engine()
  & (!exhaust | (repair_spare = WEAK_SPARE & repair_data != 0))
==>
begin
  if repair_data != 0 then
    invalidate();
  end;
  if exhaust then
    flash[NLS + repair_spare][repair_line].moving := true;
    flash[NLS + repair_spare][repair_line].target := repair_data;
    repair_table[repair_spare].state := RETIRED;
    undefine repair_table[repair_spare].lsect;
    undefine repair_spare;
    undefine repair_line;
    undefine repair_data;
    repair := RP_ALLOC;
    forget_dead_state();
  else
    flash[NLS + repair_spare][repair_line].value := repair_data;
    undefine repair_data;
    if repair_line = NLINES - 1 then
      undefine repair_line;
      repair := RP_RECORD;
    else
      repair_line := repair_line + 1;
      repair      := RP_READ;
    end;
  end;
end;
end;

rule "repair record request"
  repair = RP_RECORD & store = ST_IDLE
==>
var old: psect_t;
begin
  old := lookup(repair_lsect);
  if old >= NLS then
    repair_table[old - NLS].state := RETIRED;
    undefine repair_table[old - NLS].lsect;
  end;
  repair_table[repair_spare].state := MAPPED;
  repair_table[repair_spare].lsect := repair_lsect;

  pending_valid := true;
  pending       := repair_table;
  write_table   := repair_table;
  write_boot    := false;
  write_pulsed  := false;
  store         := ST_WRITE;
  repair        := RP_WAIT;
end;

rule "repair release at commit"
  RELEASE_AT_SWAP = 0 & repair = RP_WAIT & (store = ST_SHADOW | store = ST_SWAP)
==>
begin
  end_repair();
  forget_dead_state();
end;

-- =============================================================================
-- User program and erase, held while their sector is relocated
-- =============================================================================

function relocating(lsect: lsect_t): boolean;
begin
  return repair != RP_IDLE & repair_lsect = lsect;
end;

ruleset s: lsect_t; l: line_t; d: data_t do
rule "user program command"
  user = US_IDLE & user_left > 0 & ready & !read_only & d > 0
  & (HOLD_AT_GRANT = 1 | !relocating(s))
  & (user_left < USER_CMDS | FIRST_USER = NLS | s = FIRST_USER)
==>
begin
  user_left  := user_left - 1;
  user_op    := OP_PROG;
  user_lsect := s;
  user_line  := l;
  user_data  := d;
  if HOLD_AT_GRANT = 0 then
    user_psect := lookup(s);
  end;
  user := US_PEND;
end;
end;

ruleset s: lsect_t do
rule "user erase command"
  USER_ERASE = 1 & user = US_IDLE & user_left > 0 & ready & !read_only
  & (HOLD_AT_GRANT = 1 | !relocating(s))
  & (user_left < USER_CMDS | FIRST_USER = NLS | s = FIRST_USER)
==>
begin
  user_left  := user_left - 1;
  user_op    := OP_ERASE;
  user_lsect := s;
  if HOLD_AT_GRANT = 0 then
    user_psect := lookup(s);
  end;
  user := US_PEND;
end;
end;

function user_target(): psect_t;
begin
  if HOLD_AT_GRANT = 1 then
    return lookup(user_lsect);
  end;
  return user_psect;
end;

function user_pick_ok(pick: outcome_t): boolean;
begin
  if user_op = OP_ERASE then
    return pick = 0;
  end;
  return pick_ok(flash[user_target()][user_line], pick);
end;

-- A command already waiting when the log becomes unresolved is refused
-- too, because it may have been held by the relocation that failed.
rule "user command refused"
  user = US_PEND & read_only
==>
begin
  user := US_IDLE;
  undefine user_op;
  undefine user_lsect;
  undefine user_line;
  undefine user_data;
  undefine user_psect;
  forget_dead_state();
end;

ruleset pick: outcome_t do
rule "user command granted"
  user = US_PEND & ready & (!read_only | READ_ONLY_ON_LOG_ERROR = 0) & engine = PE_FREE
  & !store_wants_engine() & !repair_wants_engine()
  & (HOLD_AT_GRANT = 0 | !relocating(user_lsect))
  & user_pick_ok(pick)
==>
var cells: cells_t;
begin
  user_psect := user_target();
  if user_op = OP_ERASE then
    engine := PE_USER;
    user   := US_ERASE;
  else
    cells := flash[user_psect][user_line];
    if sense(cells, pick) = 0 then
      engine := PE_USER;
      user   := US_PROG;
    else
      -- not blank: refused with no pulse
      user := US_IDLE;
      undefine user_op;
      undefine user_lsect;
      undefine user_line;
      undefine user_data;
      undefine user_psect;
      forget_dead_state();
    end;
  end;
end;
end;

ruleset final: boolean do
rule "user program pulse"
  user = US_PROG
==>
begin
  invalidate();
  if final then
    flash[user_psect][user_line].value  := user_data;
    flash[user_psect][user_line].moving := false;
    undefine flash[user_psect][user_line].target;
    expect[user_lsect][user_line] := user_data;
    engine := PE_FREE;
    user   := US_IDLE;
    undefine user_op;
    undefine user_lsect;
    undefine user_line;
    undefine user_data;
    undefine user_psect;
    forget_dead_state();
  else
    flash[user_psect][user_line].moving := true;
    flash[user_psect][user_line].target := user_data;
  end;
end;
end;

ruleset final: boolean do
rule "user erase pulse"
  user = US_ERASE
==>
begin
  invalidate();
  for l: line_t do
    if final then
      flash[user_psect][l].value  := 0;
      flash[user_psect][l].moving := false;
      undefine flash[user_psect][l].target;
      expect[user_lsect][l] := 0;
    elsif flash[user_psect][l].value != 0 then
      flash[user_psect][l].moving := true;
      flash[user_psect][l].target := 0;
    end;
  end;
  if final then
    engine := PE_FREE;
    user   := US_IDLE;
    undefine user_op;
    undefine user_lsect;
    undefine user_psect;
    forget_dead_state();
  end;
end;
end;

-- =============================================================================
-- Host reader
-- =============================================================================

ruleset s: 0..HOST_SECTORS-1; l: line_t do
rule "host address phase"
  host = HS_IDLE
==>
var hit: boolean;
begin
  hit := buffer.valid & buffer.lsect = s & buffer.line = l;
  if hit then
    check_data(s, l, buffer.data);
  end;
  if !hit then
    host_lsect := s;
    host_line  := l;
    host       := HS_WAIT;
  end;
end;
end;

-- Strobe: CAM lookup and macro read. Pulses are whole steps, so a read here
-- always falls between pulses, as suspend and the pulse wait provide.
ruleset pick: outcome_t do
rule "host strobe"
  host = HS_WAIT & ready
  & pick_ok(flash[lookup(host_lsect)][host_line], pick)
==>
begin
  host_data := sense(flash[lookup(host_lsect)][host_line], pick);
  check_data(host_lsect, host_line, host_data);
  host_kill := false;
  host      := HS_FILL;
end;
end;

rule "host fill and return"
  host = HS_FILL
==>
begin
  if !host_kill | FILL_KILL = 0 then
    buffer.valid := true;
    buffer.lsect := host_lsect;
    buffer.line  := host_line;
    buffer.data  := host_data;
  end;
  host := HS_IDLE;
  undefine host_lsect;
  undefine host_line;
  undefine host_data;
  undefine host_kill;
end;

-- =============================================================================
-- Invariants
-- =============================================================================

invariant "each logical sector maps to one physical sector"
  forall a: spare_t do forall b: spare_t do
    (a < b & cam[a].valid & cam[b].valid) -> cam[a].lsect != cam[b].lsect
  end end;

invariant "active remap is committed"
  forall s: spare_t do
    cam[s].valid ->
      ((durable[s].state = MAPPED & durable[s].lsect = cam[s].lsect)
       | (pending_valid & pending[s].state = MAPPED & pending[s].lsect = cam[s].lsect
          & read_only)
       | (previous_valid & previous[s].state = MAPPED & previous[s].lsect = cam[s].lsect))
  end;

invariant "committed tables are well formed"
  table_ok(durable) & (!pending_valid | table_ok(pending));

invariant "engine owner matches its client"
  (engine = PE_USER -> (user = US_PROG | user = US_ERASE))
  & (engine = PE_STORE -> store = ST_PULSE)
  & ((user = US_PROG | user = US_ERASE) -> engine = PE_USER);

liveness "bank becomes ready and idle"
  ready & store = ST_IDLE & repair = RP_IDLE & user = US_IDLE & host = HS_IDLE;
