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
  -- first record write or store after power-on: 0 a record write, 1 a
  -- store, 2 either
  FIRST_COMMAND: 2;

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
  -- slot or stable chosen record, 5 whole or stable record in any slot
  STABLE_RULE:     5;
  -- erase of a compaction when the other sector holds no accepted record or
  -- the boot erased it: 0 only in the finish of a cut compaction, 1 always
  EMPTY_OTHER:     1;
  -- pass over a full newer sector with no whole or stable slot and no copy 2
  -- written when the other sector holds an accepted record
  PASS_OVER:       1;
  -- read that shows a stable slot: 0 copies 0 and 1 right at nominal, 1 as 0
  -- with copy 2 not blank, 2 copies 0 and 1 right at the program-verify code
  STABLE_READ:     2;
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

  -- DRIFT is a good copy with one cell moved below the program-verify code
  copy_state_t:  enum {BLANK, FAINT, PARTIAL, GOOD, DRIFT};
  -- read of a slot at the boot: blank, rejected, accepted clean, whole,
  -- with copies 0 and 1 right, or damaged, with or without copy 2 written
  -- where that is open
  read_t:        enum {READ_BLANK, READ_REJECTED, READ_REJECTED_THIRD, READ_CLEAN, READ_WHOLE,
                       READ_RIGHT, READ_RIGHT_THIRD, READ_DAMAGED_THIRD};
  store_state_t: enum {ST_TRIM, ST_SCAN, ST_CLEAR, ST_WRITE, ST_ERASE, ST_ERASE_CUT,
                       ST_ERASE_FAILED, ST_TRIM_PULSE, ST_CHECK, ST_PULSE, ST_IDLE};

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

  -- a copy or an erase failed since the boot started
  faulted:         boolean;

  -- a record write or store has started since power-on
  commanded:       boolean;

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
  trim_found:   array[sect_t] of boolean;
  trim_written: array[sect_t] of boolean;
  sure_record:  boolean;

  scan_sect:      sect_t;
  scan_slot:      slot_t;
  scan_top:       array[sect_t] of slot_or_none_t;
  scan_chosen:    array[sect_t] of slot_or_none_t;
  scan_clean:     array[sect_t] of boolean;
  scan_first:     array[sect_t] of slot_or_none_t;
  scan_zero:      array[sect_t] of boolean;
  scan_whole:     array[sect_t] of boolean;
  scan_stable:    array[sect_t] of boolean;
  scan_any_whole: array[sect_t] of boolean;
  scan_any_firm:  array[sect_t] of boolean;
  scan_written:   array[sect_t] of boolean;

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

  -- copy reached by the outcome of a cut or failed erase
  cut_sect:     sect_t;
  cut_slot:     slot_t;
  cut_copy:     copy_t;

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
  faulted   := false;
  scan_sect := 0;
  scan_slot := NSLOTS - 1;
  for s: sect_t do
    scan_top[s]       := NSLOTS;
    scan_chosen[s]    := NSLOTS;
    scan_clean[s]     := true;
    scan_first[s]     := NSLOTS;
    scan_zero[s]      := false;
    scan_whole[s]     := false;
    scan_stable[s]    := false;
    scan_any_whole[s] := false;
    scan_any_firm[s]  := false;
    scan_written[s]   := false;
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
  undefine cut_sect;
  undefine cut_slot;
  undefine cut_copy;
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
    assert faulted | !rec_error
      "a boot without a failed copy or erase ends without the record error";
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

-- A good copy, or one with a single cell below the program-verify code,
-- reads right there after correction. Every other state is two or more cells
-- short.
function verifies(state: copy_state_t): boolean;
begin
  return state = GOOD | state = DRIFT;
end;

function good_copies(s: sect_t; k: slot_t): 0..3;
var count: 0..3;
begin
  count := 0;
  for c: copy_t do
    if verifies(copies[s][k][c]) then count := count + 1; end;
  end;
  return count;
end;

-- a slot that reads stable on every boot
function sure(s: sect_t): boolean;
begin
  return exists k: slot_t do
           verifies(copies[s][k][0]) & verifies(copies[s][k][1])
         end;
end;

-- erase verified
procedure erase_sector(s: sect_t);
begin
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
  trim_touched := true;
end;

-- A trim copy cut in its erase reads any way at all.
procedure erase_trim_cut(s: sect_t);
begin
  for c: copy_t do
    if trim_copies[s][c] != BLANK then
      trim_copies[s][c] := PARTIAL;
    end;
  end;
  trim_touched := true;
end;

procedure erase_done();
begin
  erase_sector(write_sect);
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

-- An erase that no reset or failure can cut ends in the step that starts
-- it, to merge states.
procedure start_erase();
begin
  store := ST_ERASE;
  if losses_left = 0 & erase_fails = 0 then
    erase_done();
  end;
end;

-- a copy that is never blank and can vote
function readable(state: copy_state_t): boolean;
begin
  return state = PARTIAL | state = GOOD | state = DRIFT;
end;

-- No boot reads the record of a slot with fewer than two readable copies,
-- and a write sets it again first, so it is dropped at a reset to merge
-- states.
procedure drop_unread_records();
begin
  for s: sect_t do
    for k: slot_t do
      if !exists c: copy_t do exists d: copy_t do
            c < d & readable(copies[s][k][c]) & readable(copies[s][k][d])
          end end then
        undefine rec_tab[s][k];
        undefine rec_seq[s][k];
      end;
    end;
  end;
end;

function rank(state: copy_state_t): 0..4;
begin
  switch state
  case BLANK:   return 0;
  case FAINT:   return 1;
  case PARTIAL: return 2;
  case DRIFT:   return 3;
  else          return 4;
  endswitch;
end;

-- Outcome of a record copy under a cut erase. Erase only lowers cells, and
-- a good copy either keeps its program-verify margin or loses it and then
-- reads as a partly erased copy.
function cut_ok(state: copy_state_t; next: copy_state_t): boolean;
begin
  switch state
  case GOOD:    return next = GOOD | next = PARTIAL;
  case DRIFT:   return next = DRIFT | next = PARTIAL;
  case PARTIAL: return next = PARTIAL | next = FAINT | next = BLANK;
  case FAINT:   return next = FAINT | next = BLANK;
  else          return next = BLANK;
  endswitch;
end;

-- A slot that can never read blank is not written again before a verified
-- erase, and every read and check counts its copies 0 and 1 alike, so the
-- two are kept in rank order. Copy 2, and a copy 0 or 1 beside one without
-- margin, cannot make the slot stable. There the outcome that loses margin
-- reads every way the one that keeps it does and counts one good copy fewer
-- in the invariant, so only that outcome is kept. Both merge states.
procedure settle_cut_slot(s: sect_t; k: slot_t);
var
  first: copy_state_t;
begin
  if exists c: copy_t do readable(copies[s][k][c]) end
     & rank(copies[s][k][1]) > rank(copies[s][k][0]) then
    first           := copies[s][k][1];
    copies[s][k][1] := copies[s][k][0];
    copies[s][k][0] := first;
  end;
  if !(verifies(copies[s][k][0]) & verifies(copies[s][k][1])) then
    for c: copy_t do
      if verifies(copies[s][k][c]) then copies[s][k][c] := PARTIAL; end;
    end;
  elsif verifies(copies[s][k][2]) then
    copies[s][k][2] := PARTIAL;
  end;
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
  commanded       := false;
  undefine settled_tab;
  start_boot();
end;

-- =============================================================================
-- Boot load of both logs
-- =============================================================================

procedure choose_active();
var
  pick:      sect_t;
  valid:     array[sect_t] of boolean;
  seq:       array[sect_t] of seq_t;
  top:       slot_or_none_t;
  chosen:    slot_or_none_t;
  other:     sect_t;
  passed:    boolean;
  elsewhere: boolean;
  empty:     boolean;
  finish:    boolean;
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
  other := 1 - pick;

  -- pass over a newer sector that never committed
  passed := PASS_OVER = 1 & valid[other] & scan_top[pick] = NSLOTS - 1
            & !scan_any_firm[pick] & !scan_written[pick];
  if passed then
    pick  := other;
    other := 1 - pick;
  end;
  active := pick;
  cover PASS_OVER = 0 | passed
    "a boot passes over the newer sector";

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

  rewrite_due := top < NSLOTS
               & (chosen = NSLOTS | !scan_clean[pick] | top != chosen)
               & BOOT_REWRITE = 1;
  if top < NSLOTS then
    next_slot := top + 1;
  else
    next_slot := 0;
  end;

  -- erase rule of a compaction
  switch STABLE_RULE
  case 0:
    stable := top = NSLOTS | (chosen < NSLOTS & scan_clean[pick]);
  case 1:
    stable := true;
  case 2:
    stable := top = NSLOTS | (chosen < NSLOTS & scan_whole[pick]);
  case 3:
    stable := top = NSLOTS | scan_any_whole[pick];
  case 4:
    stable := top = NSLOTS | scan_any_whole[pick] | (chosen < NSLOTS & scan_stable[pick]);
  else
    stable := top = NSLOTS | scan_any_firm[pick];
  endswitch;

  -- other sector with nothing to stand in for the chosen record
  empty := scan_chosen[other] = NSLOTS;
  if EMPTY_OTHER = 1 & (empty | passed) then
    stable := true;
  end;
  sure_record := sure(pick) & !stable;
  clear_due := passed
             | (empty & ((CLEAR_AT_BOOT = 1 & scan_zero[other])
                         | (TRIM_SETTLE = 1 & trim_written[other] & !elsewhere)));

  -- The finish erases a sector without an accepted record under either
  -- setting of EMPTY_OTHER.
  finish := elsewhere & (stable | empty);
  finish_due := elsewhere & !finish;

  for s: sect_t do
    scan_top[s]       := NSLOTS;
    scan_chosen[s]    := NSLOTS;
    scan_clean[s]     := true;
    scan_first[s]     := NSLOTS;
    scan_zero[s]      := false;
    scan_whole[s]     := false;
    scan_stable[s]    := false;
    scan_any_whole[s] := false;
    scan_any_firm[s]  := false;
    scan_written[s]   := false;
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
    start_erase();
  elsif clear_due then
    clear_due  := false;
    clearing   := true;
    write_sect := other;
    start_erase();
  else
    start_rewrite();
  end;
end;

-- Reads of one copy on a boot. A blank copy reads blank at the blank-check
-- code, and a faint one blank or written. Neither votes at nominal. A partial
-- copy reads clean, corrected or unreadable, a good one clean and a drifted
-- one clean or corrected.
function may_be_blank(state: copy_state_t): boolean;
begin
  return state = BLANK | state = FAINT;
end;

function may_vote(state: copy_state_t): boolean;
begin
  return state = PARTIAL | state = GOOD | state = DRIFT;
end;

function may_be_corrected(state: copy_state_t): boolean;
begin
  return state = PARTIAL | state = DRIFT;
end;

function may_fail(state: copy_state_t): boolean;
begin
  return state = BLANK | state = FAINT | state = PARTIAL;
end;

-- reads written without voting
function may_be_noise(state: copy_state_t): boolean;
begin
  return state = FAINT | state = PARTIAL;
end;

-- The slot can read as code on this boot. Two votes need copy 2 whenever
-- copy 0 or 1 fails, so a damaged slot always has copy 2 written.
function read_ok(s: sect_t; k: slot_t; code: read_t): boolean;
var
  a: copy_state_t;
  b: copy_state_t;
  c: copy_state_t;
begin
  a := copies[s][k][0];
  b := copies[s][k][1];
  c := copies[s][k][2];
  switch code
  case READ_BLANK:
    return may_be_blank(a) & may_be_blank(b) & may_be_blank(c);
  case READ_REJECTED:
    return may_be_blank(c)
           & ((a != BLANK & may_fail(b)) | (b != BLANK & may_fail(a)));
  case READ_REJECTED_THIRD:
    return (may_vote(c) & may_fail(a) & may_fail(b))
           | (may_be_noise(c) & (may_fail(a) | may_fail(b)));
  case READ_CLEAN:
    return may_vote(a) & may_vote(b) & may_vote(c);
  case READ_WHOLE:
    return may_vote(a) & may_vote(b) & may_vote(c)
           & (may_be_corrected(a) | may_be_corrected(b) | may_be_corrected(c));
  case READ_RIGHT:
    return may_vote(a) & may_vote(b) & may_be_blank(c);
  case READ_RIGHT_THIRD:
    return may_vote(a) & may_vote(b) & may_be_noise(c);
  else
    return may_vote(c) & ((may_vote(a) & may_fail(b)) | (may_vote(b) & may_fail(a)));
  endswitch;
end;

-- The lowest accepted record breaks a tie of the chosen numbers only, which
-- needs one number in slots of both sectors that can be accepted.
function tie_open(): boolean;
begin
  return exists k: slot_t do exists m: slot_t do
           !isundefined(rec_seq[0][k]) & !isundefined(rec_seq[1][m])
           & rec_seq[0][k] = rec_seq[1][m]
         end end;
end;

-- Slots are taken from the top down. Flags that the choice of the active
-- sector will not read stay at their start values, to merge states.
procedure take_slot(s: sect_t; k: slot_t; code: read_t);
var
  third:  boolean;
  right:  boolean;
  intact: boolean;
  steady: boolean;
begin
  third  := code = READ_REJECTED_THIRD | code = READ_CLEAN | code = READ_WHOLE
            | code = READ_RIGHT_THIRD | code = READ_DAMAGED_THIRD;
  right  := code = READ_CLEAN | code = READ_WHOLE | code = READ_RIGHT | code = READ_RIGHT_THIRD;
  intact := code = READ_CLEAN | code = READ_WHOLE;
  if code = READ_BLANK then
    return;
  end;

  if scan_top[s] = NSLOTS then
    scan_top[s] := k;
  end;
  if code != READ_REJECTED & code != READ_REJECTED_THIRD then
    switch STABLE_READ
    case 0:
      steady := right;
    case 1:
      steady := right & third;
    else
      steady := verifies(copies[s][k][0]) & verifies(copies[s][k][1]);
    endswitch;
    if scan_chosen[s] = NSLOTS then
      scan_chosen[s] := k;
      if STABLE_RULE = 0 | k = scan_top[s] then
        scan_clean[s] := code = READ_CLEAN;
      end;
      if STABLE_RULE = 2 then
        scan_whole[s] := intact;
      end;
      if STABLE_RULE = 4 then
        scan_stable[s] := steady;
      end;
    end;
    if intact & (STABLE_RULE = 3 | STABLE_RULE = 4) then
      scan_any_whole[s] := true;
    end;
    if intact | steady then
      scan_any_firm[s] := true;
      scan_written[s]  := false;
    end;
    if tie_open() then
      scan_first[s] := k;
    end;
  end;
  if third & scan_top[s] = NSLOTS - 1 & !scan_any_firm[s] then
    scan_written[s] := true;
  end;
  if k = 0 & scan_chosen[s] = NSLOTS then
    scan_zero[s] := true;
  end;
end;

-- next slot down, and the choice of the active sector after the last one
procedure scan_next();
begin
  if scan_slot = 0 then
    scan_slot := NSLOTS - 1;
    if scan_sect = 1 then
      choose_active();
    else
      scan_sect := 1;
    end;
  else
    scan_slot := scan_slot - 1;
  end;
end;

-- A slot of blank and good copies reads one way only, so it is read in the
-- step before it to merge states.
procedure scan_fixed();
var
  code: read_t;
begin
  while store = ST_SCAN
        & forall c: copy_t do
            copies[scan_sect][scan_slot][c] = BLANK | copies[scan_sect][scan_slot][c] = GOOD
          end do
    for r: read_t do
      if read_ok(scan_sect, scan_slot, r) then code := r; end;
    end;
    take_slot(scan_sect, scan_slot, code);
    scan_next();
  end;
end;

ruleset code: read_t do
rule "boot scan slot"
  store = ST_SCAN & read_ok(scan_sect, scan_slot, code)
==>
begin
  take_slot(scan_sect, scan_slot, code);
  scan_next();
  scan_fixed();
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

-- The trim area of sector s can load its word (found) and count as written
-- (flagged) this way on this boot.
function trim_ok(s: sect_t; found: boolean; flagged: boolean): boolean;
var
  right: 0..3;
begin
  for r0: boolean do for r1: boolean do for r2: boolean do
    for written: boolean do for marked: boolean do
      if trim_right_ok(trim_copies[s][0], r0) & trim_right_ok(trim_copies[s][1], r1)
         & trim_right_ok(trim_copies[s][2], r2) & trim_written_ok(trim_copies[s][2], written)
         & (!marked | trim_copies[s][0] = FAINT | trim_copies[s][1] = FAINT) then
        right := 0;
        if r0 then right := right + 1; end;
        if r1 then right := right + 1; end;
        if r2 then right := right + 1; end;
        if found = (right >= 2 & (written | TRIM_THIRD = 0))
           & flagged = (written | marked
                        | exists c: copy_t do
                            trim_copies[s][c] != BLANK & trim_copies[s][c] != FAINT
                          end) then
          return true;
        end;
      end;
    end; end;
  end; end; end;
  return false;
end;

procedure trim_read(found: boolean; flagged: boolean);
var
  pick:   sect_t;
  loaded: trim_t;
begin
  trim_found[trim_sect]   := found;
  trim_written[trim_sect] := flagged;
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
    scan_fixed();
  end;
end;

-- A trim area of blank and good copies reads one way only, so it is read in
-- the step before it. The start of the boot stays a state of its own while
-- a copy can still drift there.
procedure trim_fixed();
var
  good: 0..3;
begin
  while store = ST_TRIM & (trim_sect = 1 | drifts_left = 0)
        & forall c: copy_t do
            trim_copies[trim_sect][c] = BLANK | trim_copies[trim_sect][c] = GOOD
          end do
    good := 0;
    for c: copy_t do
      if trim_copies[trim_sect][c] = GOOD then good := good + 1; end;
    end;
    trim_read(good >= 2 & (trim_copies[trim_sect][2] = GOOD | TRIM_THIRD = 0), good > 0);
  end;
end;

ruleset found: boolean; flagged: boolean do
rule "boot trim area"
  store = ST_TRIM & trim_ok(trim_sect, found, flagged)
==>
begin
  trim_read(found, flagged);
  trim_fixed();
end;
end;

-- =============================================================================
-- Power loss
-- =============================================================================

-- A reset within the outcome of an erase would repeat an outcome in which
-- the remaining copies kept their state.
rule "power loss"
  losses_left > 0 & store != ST_ERASE_CUT & store != ST_ERASE_FAILED
==>
begin
  losses_left := losses_left - 1;
  start_boot();
  drop_unread_records();
  trim_fixed();
end;

-- =============================================================================
-- Cell drift of a committed copy
-- =============================================================================

-- Drift is placed at the start of a boot, which is the only time the store
-- reads committed copies. The good copies of a slot are always its first
-- ones, after a cut erase as well, and a scan counts them alike, so only
-- copy 0 drifts. A drifted trim copy is corrected in every read and votes
-- like a good one, so trim copies do not drift.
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
-- Record write, compaction and clear
-- =============================================================================

rule "record write"
  store = ST_IDLE & ready & !rec_error & writes_left > 0 & fresh < MAXTAB
  & (commanded | FIRST_COMMAND != 1)
==>
begin
  commanded     := FIRST_COMMAND != 2;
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
  & (commanded | FIRST_COMMAND != 0)
==>
begin
  commanded     := FIRST_COMMAND != 2;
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
  start_erase();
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
    assert !sure_record & faulted
      "a compaction is refused only after a failed copy or erase and with no slot that keeps its margin";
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
    start_erase();
  end;
end;

-- The outcome of a pulse matters only when a reset or a failed erase
-- follows, so it is chosen after either. A reset starts the boot first, so
-- the outcome is chosen without the state of the cut write.
rule "erase cut by a reset"
  store = ST_ERASE & losses_left > 0
==>
var
  sect: sect_t;
begin
  sect        := write_sect;
  losses_left := losses_left - 1;
  start_boot();
  erase_trim_cut(sect);
  cut_sect := sect;
  cut_slot := 0;
  cut_copy := 0;
  store    := ST_ERASE_CUT;
end;

-- The record error stops every write until the next boot, so the outcome
-- of a failed erase is chosen only while a reset is left to read it.
rule "erase exhausted"
  store = ST_ERASE & erase_fails > 0
==>
begin
  erase_fails   := erase_fails - 1;
  faulted       := true;
  settled_valid := false;
  clearing      := false;
  rewrite_due   := false;
  erase_trim_cut(write_sect);
  if losses_left > 0 then
    cut_sect := write_sect;
    cut_slot := 0;
    cut_copy := 0;
    store    := ST_ERASE_FAILED;
  else
    write_error();
  end;
end;

-- The outcome is chosen copy by copy.
ruleset next: copy_state_t do
rule "erase cut, record copy"
  (store = ST_ERASE_CUT | store = ST_ERASE_FAILED)
  & cut_ok(copies[cut_sect][cut_slot][cut_copy], next)
==>
begin
  copies[cut_sect][cut_slot][cut_copy] := next;
  if cut_copy < 2 then
    cut_copy := cut_copy + 1;
  else
    settle_cut_slot(cut_sect, cut_slot);
    cut_copy := 0;
    if cut_slot < NSLOTS - 1 then
      cut_slot := cut_slot + 1;
    else
      undefine cut_slot;
      undefine cut_copy;
      undefine cut_sect;
      if store = ST_ERASE_CUT then
        store := ST_TRIM;
        drop_unread_records();
        trim_fixed();
      else
        write_error();
      end;
    end;
  end;
end;
end;

rule "erase verified"
  store = ST_ERASE
==>
begin
  erase_done();
end;

-- Trim area copies in order, each line a program with verify. Outcome 0
-- faint, 1 partial, 2 verified. A tear stays only when a power loss follows.
ruleset outcome: outcome_t do
rule "trim copy pulse"
  store = ST_TRIM_PULSE & (outcome = 2 | (tears_left > 0 & losses_left > 0))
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
  else
    faulted := true;
  end;
end;
end;

-- Outcome 0 faint, 1 partial, 2 verified. A tear stays only when a power
-- loss follows, since a failed copy leaves the copy partial either way.
ruleset outcome: outcome_t do
rule "record copy pulse"
  store = ST_PULSE & (outcome = 2 | losses_left > 0)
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
  faulted      := true;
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
