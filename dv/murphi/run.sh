#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the Murphi protocol models
# =============================================================================
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
out=${1:-$here/../../build/murphi}
only=${2:-}
threads=${MURPHI_THREADS:-2}
caught_threads=$threads
mkdir -p "$out"
failures=0

for tool in rumur cc; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; exit 1; }
done

# Build one model variant from sed edits of the constants. The record log
# model ends idle once its budgets are spent, so it checks progress by its
# liveness property instead of the deadlock check.
model=cbr_repair
deadlock=stuck

build() {
  local name=$1 edits=$2 count=$3
  shift 3
  sed -E "$edits" "$here/$model.m" > "$out/$name.m"
  rumur --threads "$count" --deadlock-detection "$deadlock" "$@" "$out/$name.m" -o "$out/$name.c"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
}

set_const() {
  echo "s/^  $1: +[0-9]+;/  $1: $2;/"
}

# A second argument, an extended regular expression, picks the variants to run.
picked() {
  [[ -z $only || $1 =~ $only ]]
}

# A model that must pass
check_pass() {
  local name=$1 edits=$2 rc=0
  picked "$name" || return 0
  build "$name" "$edits" "$threads"
  "$out/$name" > "$out/$name.log" 2>&1 || rc=$?
  if [[ $rc -eq 0 ]] && grep -q "No error found" "$out/$name.log"; then
    echo "PASS $name: $(grep -E 'states, .* rules fired' "$out/$name.log" | head -1 | tr -s ' \t' ' ')"
  else
    echo "FAIL $name: see $out/$name.log"
    failures=$((failures + 1))
  fi
}

# A model with one rule removed must find the expected violation, on
# caught_threads threads. With a fourth argument the checker runs on past
# other violations and then ends with status 0, so the error count of its
# status line decides.
check_caught() {
  local name=$1 edits=$2 message=$3 past=${4:-} rc=0 found=0
  picked "$name" || return 0
  if [[ -n $past ]]; then
    build "$name" "$edits" "$caught_threads" --max-errors 1000000
  else
    build "$name" "$edits" "$caught_threads"
  fi
  "$out/$name" > "$out/$name.log" 2>&1 || rc=$?
  if [[ -n $past ]]; then
    grep -Eq '^[[:space:]]*[1-9][0-9]* error\(s\) found' "$out/$name.log" && found=1
  else
    [[ $rc -ne 0 ]] && found=1
  fi
  if [[ $found -eq 1 ]] && grep -q "$message" "$out/$name.log"; then
    echo "PASS $name: caught \"$message\""
  else
    echo "FAIL $name: expected \"$message\", see $out/$name.log"
    failures=$((failures + 1))
  fi
}

# Signed-off rules at two cut-down budgets, split on the sector of the first
# repair and of the first user command. A trace makes each choice at most
# once, so the runs together reach every state of the whole budget.
for repair in 0 1; do
  for user in 0 1; do
    check_pass "repair_two_repairs_repair${repair}_user${user}" \
      "$(set_const FIRST_REPAIR "$repair"); $(set_const FIRST_USER "$user")"
  done
done
for repair in 0 1; do
  check_pass "repair_two_user_cmds_repair${repair}" \
    "$(set_const REPAIRS 1); $(set_const USER_CMDS 2); $(set_const FIRST_REPAIR "$repair")"
done

# Each rule is needed
small="$(set_const REPAIRS 1); $(set_const USER_CMDS 1)"
data="host read returns the latest programmed data"
boot="boot resolves to the old or the new mapping"
check_caught no_hold_at_grant "$small; $(set_const HOLD_AT_GRANT 0)" "$data"
check_caught no_fill_kill "$small; $(set_const FILL_KILL 0)" "$data"
check_caught release_at_commit "$small; $(set_const RELEASE_AT_SWAP 0)" "$data"
check_caught no_boot_rewrite "$small; $(set_const BOOT_REWRITE 0)" "$boot"
check_caught boot_stops_at_blank "$small; $(set_const BOOT_SCAN_ALL 0)" "$boot"
check_caught no_read_only "$small; $(set_const NSLOTS 2); $(set_const READ_ONLY_ON_LOG_ERROR 0)" "$boot"

# Two-sector log with compaction, two slots per sector unless set. Several
# violations of a log variant lie at one depth, so its variants that must
# fail run on one thread, which finds the same one first on every run.
model=cbr_record_log
deadlock=off
caught_threads=1
latest="boot resolves to the latest committed mapping or the one being written"
kept="the latest committed mapping has a slot that every boot accepts"
nodrift="$(set_const DRIFTS 0)"
check_pass log_compaction "$nodrift"
check_pass log_compaction_empty_start "$nodrift; $(set_const START_FULL 0)"
# The two largest runs are split on the first record write or store after
# power-on, which a trace takes once.
for first in 0 1; do
  [[ $first -eq 0 ]] && kind=write || kind=store
  check_pass "log_compaction_three_resets_${kind}_first" \
    "$nodrift; $(set_const POWER_LOSSES 3); $(set_const WRITES 2); $(set_const FIRST_COMMAND "$first")"
done
check_pass log_drift "$(set_const WRITES 2)"
check_pass log_drift_empty_start "$(set_const START_FULL 0)"
check_pass log_trim_tears "$nodrift; $(set_const TRIM_TEARS 1); $(set_const WRITES 2)"
check_pass log_user_program "$nodrift; $(set_const USER_PROGRAMS 1)"
for first in 0 1; do
  [[ $first -eq 0 ]] && kind=write || kind=store
  check_pass "log_three_slots_${kind}_first" \
    "$nodrift; $(set_const NSLOTS 3); $(set_const WRITES 2); $(set_const FIRST_COMMAND "$first")"
done
check_pass log_three_slots_empty_start "$nodrift; $(set_const NSLOTS 3); $(set_const START_FULL 0)"
check_caught log_no_clear "$(set_const CLEAR_AT_BOOT 0); $(set_const START_FULL 0)" "$latest"
refused="a compaction is refused only after a failed copy or erase and with no slot that keeps its margin"
faultless="a boot without a failed copy or erase ends without the record error"
check_caught log_clean_erase "$(set_const STABLE_RULE 0)" "$refused"
check_caught log_accepted_erase "$(set_const STABLE_RULE 1)" "$kept"
check_caught log_whole_chosen_erase "$(set_const STABLE_RULE 2); $(set_const POWER_LOSSES 1); $(set_const COPY_FAILS 0); $(set_const STORES 0)" \
  "$faultless"
check_caught log_whole_slot_erase "$(set_const STABLE_RULE 3)" "$refused"
# With a failed copy the old rule first trips the refusal check, over a slot
# whose copies 0 and 1 are complete, so this run has none.
check_caught log_old_rule "$(set_const STABLE_RULE 4); $(set_const STABLE_READ 1); $(set_const PASS_OVER 0); $(set_const EMPTY_OTHER 0); $(set_const COPY_FAILS 0)" \
  "$faultless"
check_caught log_no_pass_over "$(set_const PASS_OVER 0)" "$faultless"
check_caught log_stable_chosen "$(set_const STABLE_RULE 4)" "$faultless"
check_caught log_no_empty_other "$(set_const EMPTY_OTHER 0); $(set_const START_FULL 0)" "$faultless"
check_caught log_stable_by_third "$nodrift; $(set_const STABLE_READ 1)" "$kept" past
check_caught log_stable_nominal "$(set_const STABLE_READ 0)" "$kept"
check_caught trim_vote_only "$(set_const TRIM_THIRD 0); $(set_const TRIM_TEARS 1); $(set_const DRIFTS 0)" \
  "a boot loads the trim table of the boot before unless a trim area changed"
check_caught trim_no_settle "$nodrift; $(set_const TRIM_SETTLE 0); $(set_const TRIM_TEARS 1); $(set_const WRITES 2)" \
  "a boot loads the trim table of the last boot that completed"
check_caught log_no_skip "$nodrift; $(set_const SKIP_SEQ 0)" "$faultless"
check_caught log_highest_slot "$(set_const ACTIVE_BY_SEQ 0)" "$latest"
check_caught log_erase_active "$(set_const ERASE_OTHER 0)" "$kept"
check_caught log_no_boot_rewrite "$(set_const BOOT_REWRITE 0)" "$kept"
check_caught log_program_on_error "$nodrift; $(set_const USER_PROGRAMS 1); $(set_const REFUSE_ON_ERROR 0)" \
  "a boot resolves to a mapping that holds the latest data"

# Refresh sequences beside relocations, user programs and resets
model=cbr_refresh
deadlock=off
caught_threads=$threads
check_pass refresh_three_spares ""
check_pass refresh_two_relocations "$(set_const RELOCATIONS 2); $(set_const WEAK_SPARES 2)"
check_pass refresh_two_spares_three_resets "$(set_const NSP 2); $(set_const POWER_LOSSES 3)"

small="$(set_const NSP 2); $(set_const POWER_LOSSES 1); $(set_const REFRESHES 2); $(set_const PROGRAMS 1)"
check_caught refresh_record_before_read_back "$small; $(set_const READ_BACK_FIRST 0)" \
  "a record never names a destination before its read-back passed"
check_caught refresh_swap_before_commit "$small; $(set_const SWAP_AFTER_COMMIT 0)" \
  "the mapping in force is committed"
check_caught refresh_copy_back_unerased "$small; $(set_const ERASE_HOME 0)" \
  "a read-back fails only on a weak sector"
check_caught refresh_unheld "$small; $(set_const HOLD_REFRESH 0)" \
  "a read-back fails only on a weak sector"
check_caught refresh_home_needs_spare "$small; $(set_const HOME_WITHOUT_SPARE 0)" \
  "a refresh from state 3 goes home without a free spare"
check_caught refresh_program_on_record_error "$small; $(set_const REFUSE_ON_ERROR 0)" \
  "every committed mapping holds the latest version"

if [[ $failures -ne 0 ]]; then
  echo "$failures model check(s) failed"
  exit 1
fi
echo "all model checks passed"
