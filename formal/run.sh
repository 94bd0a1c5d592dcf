#!/usr/bin/env bash
# =============================================================================
# run.sh : run every SymbiYosys proof and report each one
# =============================================================================
set -uo pipefail

# build folder, then the proofs to run (file or file:task), or the word ci or
# regress for a list below (ci by default); the lists go longest first by the
# run times of the formal targets, so that no long proof starts last
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
out=$(mkdir -p "${1:-$here/../build/formal}" && cd "${1:-$here/../build/formal}" && pwd)
shift $(($# > 0 ? 1 : 0))

# -----------------------------------------------------------------------------
# Proof list
# -----------------------------------------------------------------------------
# CI depths, run by make formal within make ci
ci_proofs=(
  cbr_disturb:bmc
  cbr_jtag_bridge
  cbr_bank_seq:host_change
  cbr_bank_seq:bch_steady
  cbr_bank_seq:bch_host
  cbr_bank_seq:bch_safety
  cbr_record_store_compact
  cbr_remap_cam
  cbr_pe_engine
  cbr_bank_seq:host
  cbr_bank_seq:preempt
  cbr_bank_seq:accept
  cbr_record_store
  cbr_bank_seq:safety
  cbr_sense_ref
  cbr_line_buffer
)

# release depths, run by make formal-regress: the CI list with the deeper
# tasks in place of their CI tasks
regress_proofs=(cbr_disturb:deep cbr_bank_seq:bch_steady_deep)
for proof in "${ci_proofs[@]}"; do
  case $proof in
    cbr_disturb:bmc | cbr_bank_seq:bch_steady) ;;
    *) regress_proofs+=("$proof") ;;
  esac
done

case "${1:-ci}" in
  ci) proofs=("${ci_proofs[@]}") ;;
  regress) proofs=("${regress_proofs[@]}") ;;
  *) proofs=("$@") ;;
esac

for tool in sby yosys yosys-abc yices-smt2 boolector; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL  $tool not found, no proof can run"
    exit 1
  fi
done

# Proofs named in the known-issues list of the README, in the form of the
# failing tests with the failed property as the signature. Such a proof still
# runs, and it is marked KNOWN only when it fails and every failed assertion
# that the summary of its log names is that property. Any other failed
# assertion, an error, a time-out or an undecided result fails the list.
readme=$root/README.md
if [ ! -f "$readme" ]; then
  echo "FAIL  $readme not found, no known-issues list"
  exit 1
fi
if ! known=$(python3 "$root/dv/run_tests.py" --known "$readme" --known-list); then
  echo "FAIL  known-issues list of $readme not read"
  exit 1
fi

listed() {
  awk -F '\t' -v name="$1" '$1 == name {found = 1} END {exit !found}' <<< "$known"
}

# failed property of a listed proof, empty when the entry gives none
known_property() {
  awk -F '\t' -v name="$1" '$1 == name {print $2}' <<< "$known"
}

# every failed assertion named by the summary lines of a proof log
failed_properties() {
  sed -n -E 's/^.* summary: +failed assertion ([^ ]+) at .*$/\1/p' "$1" | sort -u
}

# value of an option in the sby file, for this task or for all tasks
option() {
  local file=$1 task=$2 key=$3
  sed -n '/^\[options\]/,/^\[/p' "$file" \
    | sed -n -E "s/^(${task}: *)?${key} +([^ ]+) *$/\\2/p" \
    | tail -n 1
}

engine() {
  local file=$1 task=$2
  sed -n '/^\[engines\]/,/^\[/p' "$file" \
    | sed -n -E "s/^(${task}: *)?(smtbmc|abc)(.*)$/\\2\\3/p" \
    | tail -n 1
}

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# Proofs run FORMAL_JOBS at a time, and each writes its line to a file of its
# own, so that the lines are printed in list order once all have ended.
# Each proof runs on a slot: the slot of this script, free while no proof
# holds the lock file, or a slot of make's jobserver.
jobs=${FORMAL_JOBS:-1}
cd "$here" || exit 1
own_lock=$out/own_slot.lock

run_proof() {
  local proof=$1 result=$2
  local file=${proof%%:*}.sby task="" name=${proof%%:*}
  if [[ $proof == *:* ]]; then
    task=${proof#*:}
    name=${name}_${task}
  fi
  local dir=$out/$name log=$out/$name.log

  if [ ! -f "$file" ]; then
    printf '%-24s %-7s %s\n' "$proof" "FAIL" "no file $file" > "$result"
    return
  fi

  local start seconds status mode depth eng bound detail
  start=$(date +%s)
  python3 "$root/dv/scripts/job_pool.py" --own-lock "$own_lock" -- \
    sby -f -d "$dir" "$file" $task > "$log" 2>&1
  seconds=$(($(date +%s) - start))

  status=$(awk 'NR == 1 {print $1}' "$dir/status" 2> /dev/null)
  status=${status:-ERROR}
  mode=$(option "$file" "$task" mode)
  depth=$(option "$file" "$task" depth)
  eng=$(engine "$file" "$task")

  case "$mode:$eng" in
    prove:abc*) bound="unbounded, pdr" ;;
    prove:*) bound="unbounded, k-induction depth $depth" ;;
    bmc:*) bound="bounded, depth $depth" ;;
    *) bound="mode $mode" ;;
  esac

  detail=""
  if [ "$status" != PASS ]; then
    detail=$(grep -m 1 -o 'failed assertion [^ ]* at [^ ]*\( step [0-9]*\)\?' "$log")
    detail=${detail:-see $log}
  fi

  printf '%-24s %-7s %-36s %5ss  %s\n' "$proof" "$status" "$bound" "$seconds" "$detail" \
    > "$result"
}

index=0
for proof in "${proofs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  rm -f "$out/result.$index"
  run_proof "$proof" "$out/result.$index" &
  index=$((index + 1))
done
wait

# a proof without a result line counts as failed
failed=0
for ((i = 0; i < index; i++)); do
  if [ -s "$out/result.$i" ]; then
    name=${proofs[$i]/:/_}
    if grep -q '^[^ ]* *PASS ' "$out/result.$i"; then
      cat "$out/result.$i"
    elif grep -q '^[^ ]* *FAIL ' "$out/result.$i" && listed "$name"; then
      property=$(known_property "$name")
      failed_names=$(failed_properties "$out/$name.log")
      others=$(grep -vxF "${property:-none}" <<< "$failed_names" | paste -sd ' ')
      if [ -z "$property" ]; then
        echo "$(cat "$out/result.$i")  listed without a signature"
        failed=1
      elif [ -n "$failed_names" ] && [ -z "$others" ]; then
        echo "$(cat "$out/result.$i")  KNOWN"
      else
        echo "$(cat "$out/result.$i")  not the listed failure ($property): ${others:-no failed assertion in the summary}"
        failed=1
      fi
    else
      cat "$out/result.$i"
      failed=1
    fi
  else
    printf '%-24s %-7s %s\n' "${proofs[$i]}" "FAIL" "no result"
    failed=1
  fi
done

exit $failed
