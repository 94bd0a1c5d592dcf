#!/usr/bin/env bash
# =============================================================================
# equiv.sh : eqcheck of a netlist against the RTL reference
# =============================================================================
#
# Usage: tools/equiv.sh NAME NETLIST SYNTH_DIR RUN_DIR
#
# SYNTH_DIR holds ref.v, ref.v.boxes, stages/ and libraries.txt of synth.sh.
# Exits 0 only when eqcheck exits 0 and its log holds the pass line.

set -uo pipefail
cd "$(dirname "$0")/.."

NAME=$1
NETLIST=$2
SYNTH_DIR=$3
RUN_DIR=$4
TOP=cbr_top
CLOCKS="clk tck"
EQ_TOOL=${EQ_TOOL:-eqcheck}
BUDGET_S=${EQ_BUDGET_S:-1800}
THREADS=${EQ_THREADS:-3}

fail() {
  echo "equiv $NAME: FAIL: $*" >&2
  exit 1
}

command -v "$EQ_TOOL" >/dev/null || fail "$EQ_TOOL is not installed"
for input in "$NETLIST" "$SYNTH_DIR/ref.v" "$SYNTH_DIR/ref.v.boxes" "$SYNTH_DIR/ref.findings" \
             "$SYNTH_DIR/libraries.txt" "$SYNTH_DIR/stages/ladder.txt"; do
  [ -s "$input" ] || fail "input $input is missing or empty"
done

# -----------------------------------------------------------------------------
# Run folder
# -----------------------------------------------------------------------------
# eqcheck refuses symbolic links and inputs in its own folder, so real copies
# go one folder below the run folder, which is itself resolved.
rm -rf "$RUN_DIR"
mkdir -p "$RUN_DIR/in"
RUN_DIR=$(cd "$RUN_DIR" && pwd -P)
cp "$SYNTH_DIR/ref.v" "$SYNTH_DIR/ref.v.boxes" "$RUN_DIR/in/"
cp "$NETLIST" "$RUN_DIR/in/net.v"
cp -r "$SYNTH_DIR/stages" "$RUN_DIR/in/stages"

libs=""
for lib in $(cat "$SYNTH_DIR/libraries.txt"); do
  [ -f "$lib" ] || fail "library $lib is missing"
  cp "$lib" "$RUN_DIR/in/"
  libs="$libs, 'in/$(basename "$lib")'"
done
libs=${libs#, }

# Where the reference holds x or undriven nets, or case choices left open,
# an x of the RTL may take any value in the netlist. The findings are shown so
# that each one is read.
open_values=$(grep -E '^(x|z|undriven|full_case|parallel_case) ' "$SYNTH_DIR/ref.findings")
if [ -n "$open_values" ]; then
  golden_x=dont_care
  echo "equiv $NAME: the reference holds open values, so golden_x is dont_care:"
  echo "$open_values" | sed 's/^/  /'
else
  golden_x=free
fi

clock_list=$(for clock in $CLOCKS; do printf "'%s', " "$clock"; done)
clock_list=${clock_list%, }

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------
# Two clocks: control_rule is off, so glitches and crossings are left to the
# timing constraints. The fakeram macros are boxes compared at their pins.
cat >"$RUN_DIR/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$TOP'
verilog_design2_top: '$TOP'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [$clock_list]
control_rule: off
hints: ['in/stages']
threads: $THREADS
budget_wall_s: $BUDGET_S
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------
start=$(date +%s)
(cd "$RUN_DIR" && "$EQ_TOOL" --config job.yaml >stdout.log 2>&1)
status=$?
seconds=$(( $(date +%s) - start ))
tail -n 15 "$RUN_DIR/stdout.log"

case $status in
  0) verdict="equivalent" ;;
  1) verdict="not equivalent" ;;
  2) verdict="no answer" ;;
  3) verdict="candidate refused" ;;
  4) verdict="job, library or golden refused" ;;
  *) verdict="tool could not run" ;;
esac
echo "equiv $NAME: exit $status ($verdict) after ${seconds} s, run folder $RUN_DIR"
[ $status -eq 0 ] || fail "$verdict"
grep -q 'Verdict: EQUIVALENT (exit 0)' "$RUN_DIR/eqcheck.log" || fail "no pass verdict in eqcheck.log"
echo "equiv $NAME: PASS"
