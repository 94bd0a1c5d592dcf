-- =============================================================================
-- cbr_record_log.m : two-sector record log with compaction
-- =============================================================================

const
  NSLOTS:        2;
  MAXSEQ:        15;
  MAXTAB:        6;
  POWER_LOSSES:  2;
  WRITES:        3;
  STORES:        1;
  COPY_FAILS:    1;
  ERASE_FAILS:   1;
  START_FULL:    1;
  DRIFTS:        1;
  TRIM_TEARS:    0;
  USER_PROGRAMS: 0;

  -- Protocol switches. The values below are the rules the model signs off;
  -- run.sh flips each one to show that the checks catch its absence.
  CLEAR_AT_BOOT:   1;
  BOOT_REWRITE:    1;
  ACTIVE_BY_SEQ:   1;
  ERASE_OTHER:     1;
  SKIP_SEQ:        1;
  TIE_BY_FIRST:    1;
  -- erase of a compaction: 0 clean chosen record, 1 any accepted record,
  -- 2 whole chosen record, 3 whole record in any slot, 4 whole record in any
  -- slot or stable chosen record
  STABLE_RULE:     4;
  -- a stable record needs a third copy that is not blank
  STABLE_THIRD:    1;
  -- take a trim word only when its third copy is not blank
  TRIM_THIRD:      1;
  -- settle the trim choice at boot: finish the compaction whose trim word
  -- was taken, erase an untaken trim area of a sector without records
  TRIM_SETTLE:     1;
  -- refuse user programs and erases under the record error
  REFUSE_ON_ERROR: 1;

type
  sect_t:         0..1;
  slot_t:         0..NSLOTS-1;
  slot_or_none_t: 0..NSLOTS;
  copy_t:         0..2;
  seq_t:          0..MAXSEQ;
  tab_t:          0..MAXTAB;
  outcome_t:      0..2;
  budget_t:       0..3;
  trim_t:         0..2;

  -- DRIFT is a good copy with one cell drifted, which reads corrected or clean
  copy_state_t:  enum {BLANK, FAINT, PARTIAL, GOOD, DRIFT};
  store_state_t: enum {ST_TRIM, ST_SCAN, ST_DECIDE, ST_CLEAR, ST_WRITE, ST_ERASE, ST_TRIM_PULSE,
                       ST_CHECK, ST_PULSE, ST_IDLE};

var
  -- ---------------------------------------------------------------------------
  -- Information block: copies, and the record each slot was last given
  -- ---------------------------------------------------------------------------
  copies:  array[sect_t] of array[slot_t] of array[copy_t] of copy_state_t;
  rec_tab: array[sect_t] of array[slot_t] of tab_t;
  rec_seq: array[sect_t] of array[slot_t] of seq_t;

  -- trim area of each sector: copies, table (0 none) and number
  trim_copies: array[sect_t] of array[copy_t] of copy_state_t;
  trim_tab:    array[sect_t] of trim_t;
  trim_seq:    array[sect_t] of seq_t;

  -- ---------------------------------------------------------------------------
  -- Ghost state and budgets
  -- ---------------------------------------------------------------------------
  durable:       tab_t;
  pending_valid: boolean;
  pending:       tab_t;
  fresh:         tab_t;
  losses_left:   budget_t;
  writes_left:   budget_t;
  stores_left:   budget_t;
  fails_left:    budget_t;
  erase_fails:   budget_t;
  drifts_left:   budget_t;
  tears_left:    budget_t;
  programs_left: budget_t;

  -- tables that hold the latest data of every sector
  holds:         array[tab_t] of boolean;

  -- table of the last boot that ended with the record error
  error_tab:     tab_t;

  -- trim table of the last boot, and whether a trim area changed since
  trim_prev:       trim_t;
  trim_prev_valid: boolean;
  trim_touched:    boolean;

  -- trim table of the last boot that ended without a reset or the record
  -- error, until a store or a failed erase
  settled_tab:     trim_t;
  settled_valid:   boolean;

  -- the boot follows a reset in the last slot with no other fault in flight
  last_tear:       boolean;

  -- ---------------------------------------------------------------------------
  -- Record store
  -- ---------------------------------------------------------------------------
  store:       store_state_t;
  ready:       boolean;
  rec_error:   boolean;
  table:       tab_t;
  table_seq:   seq_t;
  active:      sect_t;
  next_slot:   slot_or_none_t;
  use_trim:    trim_t;
  trim_sect:   sect_t;
  trim_found:  array[sect_t] of boolean;
  trim_written: array[sect_t] of boolean;
  sure_record:  boolean;

  scan_sect:   sect_t;
  scan_slot:   slot_t;
  scan_top:    array[sect_t] of slot_or_none_t;
  scan_chosen: array[sect_t] of slot_or_none_t;
  scan_clean:  array[sect_t] of boolean;
  scan_first:  array[sect_t] of slot_or_none_t;
  scan_zero:   array[sect_t] of boolean;
  scan_whole:  array[sect_t] of boolean;
  scan_stable: array[sect_t] of boolean;
  scan_any_whole: array[sect_t] of boolean;

  rewrite_due:  boolean;
  clear_due:    boolean;
  finish_due:   boolean;
  stable:       boolean;
  clearing:     boolean;
  compacting:   boolean;
  write_sect:   sect_t;
  write_slot:   slot_or_none_t;
  write_copy:   copy_t;
  write_tab:    tab_t;
  write_seq:    seq_t;
  write_boot:   boolean;
  write_pulsed: boolean;
  write_trim:   trim_t;
  abandoned:    boolean;

-- =============================================================================
-- Helpers
-- =============================================================================

procedure start_boot();
begin
  store     := ST_TRIM;
  trim_sect := 0;
  for s: sect_t do
    trim_found[s]   := false;
    trim_written[s] := false;
  end;
  ready     := false;
  rec_error := false;
  scan_sect := 0;
  scan_slot := 0;
  for s: sect_t do
    scan_top[s]    := NSLOTS;
    scan_chosen[s] := NSLOTS;
    scan_clean[s]  := true;
    scan_first[s]  := NSLOTS;
    scan_zero[s]   := false;
    scan_whole[s]  := false;
    scan_stable[s] := false;
    scan_any_whole[s] := false;
  end;
  undefine use_trim;
  undefine sure_record;
  undefine table;
  undefine table_seq;
  undefine active;
  undefine next_slot;
  rewrite_due  := false;
  clear_due    := false;
  finish_due   := false;
  stable       := false;
  clearing     := false;
  compacting   := false;
  undefine write_sect;
  undefine write_slot;
  undefine write_copy;
  undefine write_tab;
  undefine write_seq;
  undefine write_boot;
  undefine write_pulsed;
  undefine write_trim;
  abandoned := false;
end;

procedure end_write();
begin
  compacting := false;
  abandoned  := false;
  undefine write_sect;
  undefine write_slot;
  undefine write_copy;
  undefine write_tab;
  undefine write_seq;
  undefine write_boot;
  undefine write_pulsed;
  undefine write_trim;
end;

-- The boot goes on after a clear or a rewrite, or the command ends. A finish
-- that waited for an appended rewrite follows its commit, which leaves a
-- whole record.
procedure after_write();
begin
  if write_boot & finish_due & !rec_error & !compacting & stable then
    finish_due   := false;
    compacting   := true;
    write_pulsed := false;
    write_tab    := table;
    write_seq    := table_seq + 1;
    write_trim   := use_trim;
    write_sect   := 1 - active;
    undefine write_slot;
    undefine write_copy;
    store        := ST_ERASE;
  elsif write_boot then
    assert !last_tear | !rec_error
      "a boot after a reset in the last slot ends without the record error";
    last_tear := false;
    store := ST_IDLE;
    ready := true;
    if rec_error & USER_PROGRAMS > 0 then
      error_tab := table;
    end;
    if !rec_error then
      durable       := table;
      pending_valid := false;
      undefine pending;
      settled_tab   := use_trim;
      settled_valid := true;
    end;
  else
    if !write_pulsed then
      pending_valid := false;
      undefine pending;
    end;
    store := ST_IDLE;
  end;
  if store != ST_ERASE then
    end_write();
  end;
end;

-- the boot rewrite, after any clear
procedure start_rewrite();
begin
  if rewrite_due then
    rewrite_due := false;
    write_tab   := table;
    write_seq   := table_seq + 1;
    write_sect  := active;
    write_slot  := next_slot;
    store       := ST_WRITE;
  else
    after_write();
  end;
end;

procedure write_error();
begin
  rec_error := true;
  after_write();
end;

function newer(a: seq_t; b: seq_t): boolean;
begin
  return a > b;
end;

function whole(state: copy_state_t): boolean;
begin
  return state = GOOD | state = DRIFT;
end;

function good_copies(s: sect_t; k: slot_t): 0..3;
var count: 0..3;
begin
  count := 0;
  for c: copy_t do
    if whole(copies[s][k][c]) then count := count + 1; end;
  end;
  return count;
end;

-- A whole slot, or copies 0 and 1 whole under a third copy that was written,
-- reads whole or stable on every boot.
function sure(s: sect_t; chosen: slot_or_none_t): boolean;
begin
  if exists k: slot_t do good_copies(s, k) = 3 end then
    return true;
  end;
  return chosen < NSLOTS
         & whole(copies[s][chosen][0]) & whole(copies[s][chosen][1])
         & copies[s][chosen][2] != BLANK & copies[s][chosen][2] != FAINT;
end;

-- Every slot but the one being written is blank or whole, and every trim
-- area is blank or whole.
function quiet_block(): boolean;
begin
  for s: sect_t do
    for k: slot_t do
      if !(s = write_sect & k = write_slot)
         & good_copies(s, k) != 3
         & exists c: copy_t do copies[s][k][c] != BLANK end then
        return false;
      end;
    end;
    if exists c: copy_t do trim_copies[s][c] != GOOD end
       & exists c: copy_t do trim_copies[s][c] != BLANK end then
      return false;
    end;
  end;
  return true;
end;

-- Cells of a cut erase: a copy that was not blank reads any way at all.
procedure erase_cells(s: sect_t; final: boolean);
begin
  for k: slot_t do
    for c: copy_t do
      if final then
        copies[s][k][c] := BLANK;
      elsif copies[s][k][c] != BLANK then
        copies[s][k][c] := PARTIAL;
      end;
    end;
    if final then
      undefine rec_tab[s][k];
      undefine rec_seq[s][k];
    end;
  end;
  for c: copy_t do
    if final then
      trim_copies[s][c] := BLANK;
    elsif trim_copies[s][c] != BLANK then
      trim_copies[s][c] := PARTIAL;
    end;
  end;
  if final then
    trim_tab[s] := 0;
    undefine trim_seq[s];
  end;
  trim_touched := true;
end;

-- =============================================================================
-- Start state: a full sector 264 with two committed records, or an empty block
-- =============================================================================

startstate "power on"
begin
  for s: sect_t do
    for k: slot_t do
      for c: copy_t do
        copies[s][k][c] := BLANK;
      end;
      undefine rec_tab[s][k];
      undefine rec_seq[s][k];
    end;
    for c: copy_t do
      trim_copies[s][c] := BLANK;
    end;
    trim_tab[s] := 0;
    undefine trim_seq[s];
  end;
  durable := 0;
  if START_FULL = 1 then
    for k: slot_t do
      for c: copy_t do
        copies[0][k][c] := GOOD;
      end;
      rec_tab[0][k] := k + 1;
      rec_seq[0][k] := k + 1;
    end;
    for c: copy_t do
      trim_copies[0][c] := GOOD;
    end;
    trim_tab[0] := 1;
    trim_seq[0] := 1;
    durable := NSLOTS;
  end;
  fresh         := durable + 1;
  pending_valid := false;
  undefine pending;
  losses_left   := POWER_LOSSES;
  writes_left   := WRITES;
  stores_left   := STORES;
  fails_left    := COPY_FAILS;
  erase_fails   := ERASE_FAILS;
  drifts_left   := DRIFTS;
  tears_left    := TRIM_TEARS;
  programs_left := USER_PROGRAMS;
  for t: tab_t do
    holds[t] := true;
  end;
  undefine error_tab;
  trim_prev_valid := false;
  trim_touched    := false;
  undefine trim_prev;
  settled_valid   := false;
  undefine settled_tab;
  last_tear       := false;
  start_boot();
end;

-- =============================================================================
-- Power loss
-- =============================================================================

rule "power loss"
  losses_left > 0
==>
begin
  losses_left := losses_left - 1;
  last_tear   := false;
  if (store = ST_CHECK | store = ST_PULSE) & !compacting & write_slot = NSLOTS - 1 then
    last_tear := quiet_block();
  end;
  start_boot();
end;

-- =============================================================================
-- Cell drift of a committed copy
-- =============================================================================

-- Drift is placed at the start of a boot, which is the only time the store
-- reads committed copies. The good copies of a slot are always its first
-- ones and a scan counts them alike, so only copy 0 drifts. A drifted trim
-- copy is corrected in every read and votes like a good one, so trim copies
-- do not drift.
ruleset s: sect_t; k: slot_t do
rule "record copy drifts"
  drifts_left > 0 & copies[s][k][0] = GOOD & store = ST_TRIM & trim_sect = 0
==>
begin
  drifts_left := drifts_left - 1;
  copies[s][k][0] := DRIFT;
end;
end;

-- =============================================================================
-- Boot load of the trim areas
-- =============================================================================

-- A copy reads as its word (right) or not. FAINT cells read 1 at nominal, so
-- such a copy votes like a blank one. Every copy is also read for blank, and
-- only a FAINT copy can read either way there; marked is a FAINT first or
-- second copy read as not blank.
function trim_right_ok(state: copy_state_t; right: boolean): boolean;
begin
  switch state
  case BLANK:   return !right;
  case FAINT:   return !right;
  case PARTIAL: return true;
  else          return right;
  endswitch;
end;

function trim_written_ok(state: copy_state_t; written: boolean): boolean;
begin
  switch state
  case BLANK:   return !written;
  case FAINT:   return true;
  else          return written;
  endswitch;
end;

ruleset r0: boolean; r1: boolean; r2: boolean; written: boolean; marked: boolean do
rule "boot trim area"
  store = ST_TRIM
  & trim_right_ok(trim_copies[trim_sect][0], r0)
  & trim_right_ok(trim_copies[trim_sect][1], r1)
  & trim_right_ok(trim_copies[trim_sect][2], r2)
  & trim_written_ok(trim_copies[trim_sect][2], written)
  & (!marked | trim_copies[trim_sect][0] = FAINT | trim_copies[trim_sect][1] = FAINT)
==>
var
  right: 0..3;
  pick:  sect_t;
  loaded: trim_t;
begin
  right := 0;
  if r0 then right := right + 1; end;
  if r1 then right := right + 1; end;
  if r2 then right := right + 1; end;
  trim_found[trim_sect] := right >= 2 & (written | TRIM_THIRD = 0);
  trim_written[trim_sect] := written | marked
    | exists c: copy_t do trim_copies[trim_sect][c] != BLANK & trim_copies[trim_sect][c] != FAINT end;
  if trim_sect = 0 then
    trim_sect := 1;
  else
    pick := 0;
    if trim_found[1] & (!trim_found[0] | newer(trim_seq[1], trim_seq[0])) then
      pick := 1;
    end;
    if trim_found[pick] then
      loaded := trim_tab[pick];
    else
      loaded := 0;
    end;

    -- A third copy torn within read noise of the blank check is left out of
    -- the settled choice, and the documents list it.
    -- A trim area left by a cut erase reads any way at all, and is left out
    -- as well. Only a cut erase makes copies 0 and 2 both partial.
    assert !trim_prev_valid | trim_touched | loaded = trim_prev
           | exists s: sect_t do trim_copies[s][2] = FAINT end
           | exists s: sect_t do trim_copies[s][0] = PARTIAL & trim_copies[s][2] = PARTIAL end
      "a boot loads the trim table of the boot before unless a trim area changed";

    -- Faint tears are not left out here. A trim area left by a cut erase
    -- is, because the sector can still become active with it.
    assert !settled_valid | loaded = settled_tab
           | exists s: sect_t do trim_copies[s][0] = PARTIAL & trim_copies[s][2] = PARTIAL end
      "a boot loads the trim table of the last boot that completed";

    trim_prev       := loaded;
    trim_prev_valid := true;
    trim_touched    := false;
    use_trim        := loaded;
    undefine trim_sect;
    store := ST_SCAN;
  end;
end;
end;

-- =============================================================================
-- Boot load of both logs
-- =============================================================================

-- Outcome per copy: FAINT 0 blank, 1 not blank at the blank-check code;
-- PARTIAL 0 clean record, 1 record after correction, 2 unreadable; DRIFT 0
-- clean, 1 corrected.
function outcome_ok(state: copy_state_t; o: outcome_t): boolean;
begin
  switch state
  case BLANK:   return o = 0;
  case FAINT:   return o < 2;
  case PARTIAL: return true;
  case DRIFT:   return o < 2;
  else          return o = 0;
  endswitch;
end;

ruleset o0: outcome_t; o1: outcome_t; o2: outcome_t do
rule "boot scan slot"
  store = ST_SCAN
  & outcome_ok(copies[scan_sect][scan_slot][0], o0)
  & outcome_ok(copies[scan_sect][scan_slot][1], o1)
  & outcome_ok(copies[scan_sect][scan_slot][2], o2)
==>
var
  outcome: array[copy_t] of outcome_t;
  blank:   boolean;
  votes:   0..3;
  clean:   boolean;
  intact:  boolean;
  correct: array[copy_t] of boolean;
  third:   boolean;
begin
  outcome[0] := o0;
  outcome[1] := o1;
  outcome[2] := o2;
  blank := true;
  votes  := 0;
  clean  := true;
  for c: copy_t do
    correct[c] := true;
    switch copies[scan_sect][scan_slot][c]
    case BLANK:
      clean      := false;
      correct[c] := false;
    case FAINT:
      if outcome[c] = 1 then blank := false; end;
      clean      := false;
      correct[c] := false;
    case PARTIAL:
      blank := false;
      if outcome[c] = 0 then votes := votes + 1; end;
      if outcome[c] = 1 then votes := votes + 1; clean := false; end;
      if outcome[c] = 2 then clean := false; correct[c] := false; end;
    case GOOD:
      blank := false;
      votes := votes + 1;
    case DRIFT:
      blank := false;
      votes := votes + 1;
      if outcome[c] = 1 then clean := false; end;
    endswitch;
  end;
  intact := correct[0] & correct[1] & correct[2];
  third  := copies[scan_sect][scan_slot][2] != BLANK
            & !(copies[scan_sect][scan_slot][2] = FAINT & outcome[2] = 0);

  if !blank then
    scan_top[scan_sect] := scan_slot;
    if scan_slot = 0 then
      scan_zero[scan_sect] := true;
    end;
    if votes >= 2 then
      scan_chosen[scan_sect] := scan_slot;
      scan_clean[scan_sect]  := clean;
      scan_whole[scan_sect]  := intact;
      scan_stable[scan_sect] := correct[0] & correct[1] & (third | STABLE_THIRD = 0);
      if intact then
        scan_any_whole[scan_sect] := true;
      end;
      if scan_first[scan_sect] = NSLOTS then
        scan_first[scan_sect] := scan_slot;
      end;
    end;
  end;
  if scan_slot = NSLOTS - 1 then
    scan_slot := 0;
    if scan_sect = 1 then
      store := ST_DECIDE;
    else
      scan_sect := 1;
    end;
  else
    scan_slot := scan_slot + 1;
  end;
end;
end;

rule "boot choose active sector"
  store = ST_DECIDE
==>
var
  pick:     sect_t;
  valid:    array[sect_t] of boolean;
  seq:      array[sect_t] of seq_t;
  top:      slot_or_none_t;
  chosen:   slot_or_none_t;
  other:    sect_t;
  full:     boolean;
  elsewhere: boolean;
  empty:    boolean;
  finish:   boolean;
begin
  for s: sect_t do
    valid[s] := scan_chosen[s] < NSLOTS;
    if valid[s] then
      seq[s] := rec_seq[s][scan_chosen[s]];
    else
      seq[s] := 0;
    end;
  end;
  pick := 0;
  if valid[1] then
    if !valid[0] then
      pick := 1;
    elsif ACTIVE_BY_SEQ = 1 then
      if newer(seq[1], seq[0]) then
        pick := 1;
      elsif seq[1] = seq[0] & TIE_BY_FIRST = 1
            & newer(rec_seq[1][scan_first[1]], rec_seq[0][scan_first[0]]) then
        pick := 1;
      end;
    elsif scan_chosen[1] > scan_chosen[0] then
      pick := 1;
    end;
  end;
  other  := 1 - pick;
  active := pick;

  -- the trim word taken lies outside the active sector
  elsewhere := false;
  if TRIM_SETTLE = 1 & (trim_found[0] | trim_found[1]) then
    if trim_found[1] & (!trim_found[0] | newer(trim_seq[1], trim_seq[0])) then
      elsewhere := pick = 0;
    else
      elsewhere := pick = 1;
    end;
  end;
  top    := scan_top[pick];
  chosen := scan_chosen[pick];

  if chosen < NSLOTS then
    table     := rec_tab[pick][chosen];
    table_seq := rec_seq[pick][chosen];
  else
    table     := 0;
    table_seq := 0;
  end;

  assert table = durable | (pending_valid & table = pending)
    "boot resolves to the latest committed mapping or the one being written";
  assert holds[table]
    "a boot resolves to a mapping that holds the latest data";
  cover USER_PROGRAMS = 0 | (!isundefined(error_tab) & error_tab != table)
    "a boot resolves to another mapping than a boot with the record error";
  cover last_tear & chosen = NSLOTS - 1 & !scan_whole[pick]
    "a boot after a reset in the last slot takes a record that is not whole";

  rewrite_due := top < NSLOTS
               & (chosen = NSLOTS | !scan_clean[pick] | top != chosen)
               & BOOT_REWRITE = 1;
  if top < NSLOTS then
    next_slot := top + 1;
  else
    next_slot := 0;
  end;
  full      := next_slot = NSLOTS;
  -- erase rule of a compaction, by STABLE_RULE
  switch STABLE_RULE
  case 0:
    stable := top = NSLOTS | (chosen < NSLOTS & scan_clean[pick]);
  case 1:
    stable := true;
  case 2:
    stable := top = NSLOTS | (chosen < NSLOTS & scan_whole[pick]);
  case 3:
    stable := top = NSLOTS | scan_any_whole[pick];
  else
    stable := top = NSLOTS | scan_any_whole[pick] | (chosen < NSLOTS & scan_stable[pick]);
  endswitch;
  sure_record := sure(pick, chosen);
  empty     := scan_chosen[other] = NSLOTS;
  clear_due := empty & ((CLEAR_AT_BOOT = 1 & scan_zero[other])
                        | (TRIM_SETTLE = 1 & trim_written[other] & !elsewhere));

  -- A sector without an accepted record holds nothing to fall back on, so
  -- finishing its compaction needs no whole record in the active sector.
  finish := elsewhere & (stable | empty);
  finish_due := elsewhere & !finish;

  for s: sect_t do
    scan_top[s]    := NSLOTS;
    scan_chosen[s] := NSLOTS;
    scan_clean[s]  := true;
    scan_first[s]  := NSLOTS;
    scan_zero[s]   := false;
    scan_whole[s]  := false;
    scan_stable[s] := false;
    scan_any_whole[s] := false;
  end;

  write_boot   := true;
  write_pulsed := false;
  if finish then
    cover TRIM_SETTLE = 0 | empty
      "a boot finishes a compaction cut before its record";
    clear_due   := false;
    rewrite_due := false;
    compacting  := true;
    write_tab   := table;
    write_seq   := table_seq + 2;
    write_trim  := use_trim;
    write_sect  := other;
    store       := ST_ERASE;
  elsif clear_due then
    clear_due  := false;
    clearing   := true;
    write_sect := other;
    store      := ST_ERASE;
  else
    start_rewrite();
  end;
end;

-- =============================================================================
-- Record write, compaction and clear
-- =============================================================================

rule "record write"
  store = ST_IDLE & ready & !rec_error & writes_left > 0 & fresh < MAXTAB
==>
begin
  writes_left   := writes_left - 1;
  write_tab     := fresh;
  -- the copy of a relocation or refresh ends before its record is written
  holds[fresh]  := holds[table];
  fresh         := fresh + 1;
  pending_valid := true;
  pending       := write_tab;
  write_seq     := table_seq + 1;
  write_sect    := active;
  write_slot    := next_slot;
  write_boot    := false;
  write_pulsed  := false;
  store         := ST_WRITE;
end;

-- A user program or erase writes through the mapping in force. It is placed
-- while the store is idle and counts as a program of the sector that the last
-- record moved, so every other table loses the latest data.
rule "user program"
  store = ST_IDLE & ready & (!rec_error | REFUSE_ON_ERROR = 0) & programs_left > 0
==>
begin
  programs_left := programs_left - 1;
  for t: tab_t do
    holds[t] := t = table;
  end;
end;

-- the current table into a new sector
rule "store"
  store = ST_IDLE & ready & !rec_error & stores_left > 0 & stable
==>
begin
  stores_left   := stores_left - 1;
  settled_valid := false;
  write_tab     := table;
  write_trim    := 2;
  use_trim      := 2;
  pending_valid := true;
  pending       := table;
  write_seq     := table_seq + 1;
  write_boot    := false;
  write_pulsed  := false;
  compacting    := true;
  if ERASE_OTHER = 1 then
    write_sect := 1 - active;
  else
    write_sect := active;
  end;
  store := ST_ERASE;
end;

rule "record slot"
  store = ST_WRITE
==>
begin
  if write_slot < NSLOTS then
    write_copy := 0;
    store      := ST_CHECK;
  elsif compacting then
    write_error();
  elsif !stable then
    write_error();
    assert !sure_record
      "a compaction is refused only when no record of the active sector is sure";
  else
    compacting := true;
    write_trim := use_trim;
    -- A boot rewrite or a write that gave up a slot leaves a record with the
    -- same number behind, so it skips that number.
    if (write_boot | abandoned) & SKIP_SEQ = 1 then
      write_seq := write_seq + 1;
    end;
    if ERASE_OTHER = 1 then
      write_sect := 1 - active;
    else
      write_sect := active;
    end;
    store := ST_ERASE;
  end;
end;

-- A cut may come between the two steps, leaving any copy of the sector in
-- any state.
rule "erase pulse, partial"
  store = ST_ERASE
==>
begin
  erase_cells(write_sect, false);
end;

rule "erase verified"
  store = ST_ERASE
==>
begin
  erase_cells(write_sect, true);
  if clearing then
    clearing := false;
    start_rewrite();
  elsif write_trim != 0 then
    write_copy := 0;
    store      := ST_TRIM_PULSE;
  else
    write_slot := 0;
    write_copy := 0;
    store      := ST_CHECK;
  end;
end;

-- Trim area copies in order, each line a program with verify. Outcome 0
-- faint, 1 partial, 2 verified. A tear stays only when a power loss follows.
ruleset outcome: outcome_t do
rule "trim copy pulse"
  store = ST_TRIM_PULSE & (outcome = 2 | tears_left > 0)
==>
begin
  trim_touched := true;
  if write_copy = 0 & trim_copies[write_sect][0] = BLANK then
    trim_tab[write_sect] := write_trim;
    trim_seq[write_sect] := write_seq;
  end;
  switch outcome
  case 0:
    tears_left := tears_left - 1;
    if trim_copies[write_sect][write_copy] = BLANK then
      trim_copies[write_sect][write_copy] := FAINT;
    end;
  case 1:
    tears_left := tears_left - 1;
    trim_copies[write_sect][write_copy] := PARTIAL;
  case 2:
    trim_copies[write_sect][write_copy] := GOOD;
    if write_copy = 2 then
      write_slot := 0;
      write_copy := 0;
      store      := ST_CHECK;
    else
      write_copy := write_copy + 1;
    end;
  endswitch;
end;
end;

rule "erase exhausted"
  store = ST_ERASE & erase_fails > 0
==>
begin
  erase_fails := erase_fails - 1;
  last_tear   := false;
  erase_cells(write_sect, false);
  settled_valid := false;
  clearing    := false;
  rewrite_due := false;
  write_error();
end;

procedure abandon_slot();
begin
  write_slot := write_slot + 1;
  if !compacting then
    next_slot := write_slot;
    abandoned := true;
  end;
  undefine write_copy;
  store := ST_WRITE;
end;

ruleset faint_blank: boolean do
rule "record copy blank check"
  store = ST_CHECK
  & (faint_blank | copies[write_sect][write_slot][write_copy] = FAINT)
==>
begin
  switch copies[write_sect][write_slot][write_copy]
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
    rec_tab[write_sect][write_slot] := write_tab;
    rec_seq[write_sect][write_slot] := write_seq;
  end;
end;
end;

-- Outcome 0 faint, 1 partial, 2 verified.
ruleset outcome: outcome_t do
rule "record copy pulse"
  store = ST_PULSE
==>
begin
  write_pulsed := true;
  switch outcome
  case 0:
    if copies[write_sect][write_slot][write_copy] != PARTIAL then
      copies[write_sect][write_slot][write_copy] := FAINT;
    end;
  case 1:
    copies[write_sect][write_slot][write_copy] := PARTIAL;
  case 2:
    copies[write_sect][write_slot][write_copy] := GOOD;
    if write_copy = 2 then
      -- committed
      durable       := write_tab;
      pending_valid := false;
      undefine pending;
      table     := write_tab;
      table_seq := write_seq;
      if compacting then
        active := write_sect;
      end;
      next_slot := write_slot + 1;
      stable    := true;
      after_write();
    else
      write_copy := write_copy + 1;
      store      := ST_CHECK;
    end;
  endswitch;
end;
end;

rule "record copy exhausted"
  store = ST_PULSE & fails_left > 0
==>
begin
  fails_left   := fails_left - 1;
  last_tear    := false;
  write_pulsed := true;
  copies[write_sect][write_slot][write_copy] := PARTIAL;
  abandon_slot();
end;

-- =============================================================================
-- Invariants
-- =============================================================================

-- A slot with two good copies is accepted by every boot. The mapping being
-- written may stand in for the committed one, because the boot check above
-- allows either.
function held(t: tab_t): boolean;
begin
  return exists s: sect_t do exists k: slot_t do
           !isundefined(rec_tab[s][k]) & rec_tab[s][k] = t & good_copies(s, k) >= 2
         end end;
end;

invariant "the latest committed mapping has a slot that every boot accepts"
  durable = 0 | rec_error | held(durable) | (pending_valid & held(pending));

invariant "only a compaction writes outside the active sector"
  (store = ST_CHECK | store = ST_PULSE) & !isundefined(active) & write_sect != active
  -> compacting;

liveness "bank becomes ready and idle"
  ready & store = ST_IDLE;
