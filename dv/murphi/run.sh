#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the Murphi protocol models
# =============================================================================
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
out=${1:-$here/../../build/murphi}
threads=${MURPHI_THREADS:-2}
mkdir -p "$out"
failures=0

# Build one model variant from sed edits of the constants.
build() {
  local name=$1 edits=$2
  sed -E "$edits" "$here/cbr_repair.m" > "$out/$name.m"
  rumur --threads "$threads" --deadlock-detection stuck "$out/$name.m" -o "$out/$name.c"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
}

set_const() {
  echo "s/^  $1: +[0-9]+;/  $1: $2;/"
}

# A model that must pass
check_pass() {
  local name=$1 edits=$2 rc=0
  build "$name" "$edits"
  "$out/$name" > "$out/$name.log" 2>&1 || rc=$?
  if [[ $rc -eq 0 ]] && grep -q "No error found" "$out/$name.log"; then
    echo "PASS $name: $(grep -E 'states, .* rules fired' "$out/$name.log" | head -1 | tr -s ' \t' ' ')"
  else
    echo "FAIL $name: see $out/$name.log"
    failures=$((failures + 1))
  fi
}

# A model with one rule removed must find the expected violation.
check_caught() {
  local name=$1 edits=$2 message=$3 rc=0
  build "$name" "$edits"
  "$out/$name" > "$out/$name.log" 2>&1 || rc=$?
  if [[ $rc -ne 0 ]] && grep -q "$message" "$out/$name.log"; then
    echo "PASS $name: caught \"$message\""
  else
    echo "FAIL $name: expected \"$message\", see $out/$name.log"
    failures=$((failures + 1))
  fi
}

# Signed-off rules at two cut-down budgets
check_pass repair_two_repairs ""
check_pass repair_two_user_cmds "$(set_const REPAIRS 1); $(set_const USER_CMDS 2)"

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

if [[ $failures -ne 0 ]]; then
  echo "$failures model check(s) failed"
  exit 1
fi
echo "all model checks passed"
