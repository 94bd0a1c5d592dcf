#!/usr/bin/env bash
# =============================================================================
# mutant_eq.sh : equivalence runs of surviving mutants
# =============================================================================
#
# Usage: tools/mutant_eq.sh OUT_DIR RECORD ID[:TOP[:FILE]...]...
#
# For each mutant the module TOP (by default the unit of its row) is written
# as a word-level reference from the product, and the same module is
# synthesized from a mutated copy of the tree. Each FILE, a path from the top
# of the repository outside rtl/, is read after the files of rtl/cbr.f, so
# that TOP may be an observation wrapper around the unit, such as one that
# samples an output where its only reader samples it. eqcheck then compares
# the two from reset, with the RAM wrapper kept as a box compared at its pins. Only
# exit 0 counts as equivalent. Each verdict is written to RECORD and the
# script exits 1 unless every run was equivalent.

set -uo pipefail
cd "$(dirname "$0")/.."

OUT=$(mkdir -p "$1" && cd "$1" && pwd)
RECORD=$2
shift 2
[ $# -gt 0 ] || { echo "mutant_eq: no mutant named" >&2; exit 1; }

FILE_LIST=rtl/cbr.f
RAM=cbr_ram_sp
WALL=${EQ_WALL:-1500}
TABLE=dv/mutants/table.csv

fail() {
  echo "mutant_eq: FAIL: $*" >&2
  exit 1
}

for tool in gatesyn eqcheck python3; do
  command -v "$tool" >/dev/null || fail "$tool is not installed"
done

# -----------------------------------------------------------------------------
# Platform libraries
# -----------------------------------------------------------------------------
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
PLATFORM_DIR=$FLOW_HOME/platforms/asap7
LIBS=$(make -s --no-print-directory -f - print <<EOF
PLATFORM_DIR := $PLATFORM_DIR
DESIGN_CONFIG := $PWD/syn/config.mk
LIB_MODEL := NLDM
include \$(DESIGN_CONFIG)
include \$(PLATFORM_DIR)/config.mk
print:
	@echo \$(WC_NLDM_LIB_FILES)
EOF
) || fail "cannot read the platform libraries"
[ -n "$LIBS" ] || fail "the platform lists no slow-corner libraries"
LIB_ARGS=()
LIB_YAML=""
for lib in $LIBS; do
  [ -f "$lib" ] || fail "library $lib is missing"
  LIB_ARGS+=(--lib "$lib")
  LIB_YAML="${LIB_YAML:+$LIB_YAML, }'$lib'"
done

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
{
  echo "# Equivalence of surviving mutants with the product, written by"
  echo "# make mutants-equivalence. Each module is compared from reset, with"
  echo "# registers free, against a synthesized copy that holds the mutant."
  echo "# Registers without a reset start from any value chosen after reset,"
  echo "# outputs that the module leaves undriven may take any value, and the"
  echo "# test clock and its reset are held where the module has them."
  echo "# id   verdict          module           seconds"
} >"$RECORD"

failed=0
for request in "$@"; do
  id=${request%%:*}
  row=$(awk -F, -v id="$id" '$1 == id { print $3; exit }' "$TABLE")
  [ -n "$row" ] || fail "$id is not in $TABLE"
  top=$(basename "$row" .sv)
  extra=()
  if [[ $request == *:* ]]; then
    IFS=: read -r -a parts <<<"${request#*:}"
    top=${parts[0]}
    extra=("${parts[@]:1}")
  fi
  [ -n "$top" ] || fail "$id: no module named"
  for file in "${extra[@]}"; do
    [ -f "$file" ] || fail "$id: $file is missing"
    case $file in rtl/*) fail "$id: $file is a file of the product" ;; esac
  done
  dir=$OUT/$id
  rm -rf "$dir"
  mkdir -p "$dir/in"

  # mutated tree, reference and candidate netlist
  python3 dv/mutants/run.py --copy-only "$dir/tree" "$id" || fail "$id: no mutated copy"
  gatesyn ref --top "$top" --blackbox "$RAM" --boxes-by-parameters -o "$dir/in/golden.v" \
    --findings "$dir/golden.findings" -f "$FILE_LIST" "${extra[@]}" >"$dir/ref.log" 2>&1 || fail "$id: reference not written (log $dir/ref.log)"
  (cd "$dir/tree" && gatesyn --top "$top" --blackbox "$RAM" --boxes-by-parameters "${LIB_ARGS[@]}" --threads 2 --same-polarity \
    -o "$dir/in/mutant.v" -f "$FILE_LIST" "${extra[@]}") >"$dir/synth.log" 2>&1 \
    || fail "$id: the mutated unit does not synthesize (log $dir/synth.log)"
  grep -q 'PROOF-001.*proved' "$dir/synth.log" \
    || fail "$id: synthesis did not prove its netlist against the mutated RTL"

  # The system clock is the only clock compared. The test clock and its
  # reset are held where the module has them, because no mutant of the
  # table lies in that domain and two free clocks left the search without
  # an answer.
  held=()
  grep -q "^ *input tck;" "$dir/in/golden.v" && held+=("tck: 0")
  grep -q "^ *input trst_n;" "$dir/in/golden.v" && held+=("trst_n: 0")
  constants=""
  [ ${#held[@]} -gt 0 ] && constants="constants: {$(IFS=,; echo "${held[*]}")}"
  touch "$dir/in/golden.v.boxes"

  cat >"$dir/job.yaml" <<EOF
input_paths:
  - ['in/golden.v', 'in/golden.v.boxes']
  - ['in/mutant.v', 'in/golden.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$LIB_YAML]
mode: reset
reset: {rst_n: 0}
reset_cycles: 1
clock: ['clk']
$constants
coarse_cells: true
golden_x: dont_care
unset_registers: chosen_after_reset
report_json: 'report.json'
log_file: 'eq.log'
budget_wall_s: $WALL
EOF

  start=$(date +%s)
  (cd "$dir" && eqcheck --config job.yaml >run.log 2>&1)
  code=$?
  seconds=$(($(date +%s) - start))
  case $code in
    0) verdict=equivalent ;;
    1) verdict=not-equivalent ;;
    2) verdict=no-answer ;;
    *) verdict=not-run ;;
  esac
  [ $code -eq 0 ] || failed=1
  printf '%-6s %-16s %-16s %7s\n' "$id" "$verdict" "$top" "$seconds" | tee -a "$RECORD"
  grep -o 'Verdict: .*' "$dir/run.log" | head -n 1
done

exit $failed
