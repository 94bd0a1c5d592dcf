#!/usr/bin/env bash
# =============================================================================
# synth.sh : synthesis of cbr_top at the asap7 slow corner
# =============================================================================
#
# Usage: tools/synth.sh [OUT_DIR]   (from any folder; paths are from the root)
#
# Exits 0 only when synthesis ran, every report was found and parsed, every
# clock of the constraints has timed paths and no endpoint has negative slack.

set -uo pipefail
cd "$(dirname "$0")/.."

TOP=cbr_top
FILE_LIST=rtl/cbr.f
SDC=syn/cbr_top.sdc
CLOCKS="clk tck"
DEFINES=CBR_FAKERAM
NEAR_SLACK=150
OUT=${1:-build/synth}
SYNTH_TOOL=${SYNTH_TOOL:-gatesyn}
THREADS=${SYNTH_THREADS:-$(nproc)}

fail() {
  echo "synth: FAIL: $*" >&2
  exit 1
}

# -----------------------------------------------------------------------------
# Platform libraries
# -----------------------------------------------------------------------------
# Library list and dont-use cells are read from the platform's own config so
# that synthesis and the layout flow agree on the primary VT and the corner.
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
PLATFORM_DIR=$FLOW_HOME/platforms/asap7
[ -f "$PLATFORM_DIR/config.mk" ] || fail "no platform config at $PLATFORM_DIR"
command -v "$SYNTH_TOOL" >/dev/null || fail "$SYNTH_TOOL is not installed"

# The layout config is read first, as the flow does, for the macro libraries.
platform_var() {
  make -s --no-print-directory -f - print <<EOF
PLATFORM_DIR := $PLATFORM_DIR
DESIGN_CONFIG := $PWD/syn/config.mk
LIB_MODEL := NLDM
include \$(DESIGN_CONFIG)
include \$(PLATFORM_DIR)/config.mk
print:
	@echo \$($1)
EOF
}

LIBS=$(platform_var WC_NLDM_LIB_FILES) || fail "cannot read the platform libraries"
DONT_USE=$(platform_var DONT_USE_CELLS) || fail "cannot read the dont-use cells"
MACRO_LIBS=$(platform_var ADDITIONAL_LIBS) || fail "cannot read the macro libraries"
PRIMARY_VT=$(platform_var PRIMARY_VT)
[ -n "$LIBS" ] || fail "the platform lists no slow-corner libraries"
for lib in $LIBS $MACRO_LIBS; do
  [ -f "$lib" ] || fail "library $lib is missing"
done

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
mkdir -p "$OUT"
rm -f "$OUT"/*.rpt "$OUT"/*.txt "$OUT/$TOP.v"
LOG=$OUT/synth.log
printf '%s\n' $LIBS $MACRO_LIBS >"$OUT/libraries.txt"

"$SYNTH_TOOL" tools/synth.tcl \
  -top "$TOP" -f "$FILE_LIST" -sdc "$SDC" \
  -libs "$LIBS" -macro_libs "$MACRO_LIBS" -defines "$DEFINES" \
  -dont_use "$DONT_USE" -clocks "$CLOCKS" \
  -out "$OUT" -threads "$THREADS" >"$LOG" 2>&1
status=$?
if [ $status -ne 0 ]; then
  tail -n 30 "$LOG" >&2
  fail "synthesis exited with $status (log $LOG)"
fi
grep -q -i '^error' "$LOG" && fail "synthesis logged an error (log $LOG)"
[ -s "$OUT/$TOP.v" ] || fail "no netlist written"

# -----------------------------------------------------------------------------
# Report parsing
# -----------------------------------------------------------------------------
need() {
  [ -s "$OUT/$1" ] || fail "report $1 is missing or empty"
}
for report in results.rpt estimate.rpt cells.rpt ends_all.rpt paths.rpt; do
  need "$report"
done

result_field() {
  local value
  value=$(awk -v key="$1" 'index($0, key " ") == 1 { print $NF; exit }' "$OUT/results.rpt")
  [ -n "$value" ] || fail "no '$1' line in results.rpt"
  echo "$value"
}
CELLS=$(result_field cells)
REGISTERS=$(result_field registers)
AREA=$(result_field area)
WNS=$(result_field "worst slack")
TNS=$(result_field "total negative slack")

ESTIMATE=$(grep -o '\[FLOW-040\].*' "$LOG" | head -n 1)
[ -n "$ESTIMATE" ] || fail "no layout estimate note in the log"
PROOF=$(grep -o '\[PROOF-001\].*' "$LOG" | head -n 1)
[ -n "$PROOF" ] || fail "no self-check note in the log"

# One line per endpoint: slack, endpoint, startpoint.
endpoints() {
  awk '
    /^Endpoint / {
      line = $0
      sub(/^Endpoint /, "", line)
      n = split(line, part, ", ")
      if (n < 3 || part[2] !~ /^slack /) { print "UNPARSED " $0; next }
      slack = part[2]; sub(/^slack /, "", slack)
      from = part[3]; sub(/^from /, "", from)
      printf "%s %s %s\n", slack, part[1], from
      next
    }
    /^no path is found/ { next }
    NF > 0 { print "UNPARSED " $0 }
  ' "$1"
}

SUMMARY=$OUT/summary.txt
{
  echo "netlist          $OUT/$TOP.v"
  echo "libraries        asap7 $PRIMARY_VT SS NLDM ($(echo "$LIBS" | wc -w) files)"
  echo "macro libraries  $(for lib in $MACRO_LIBS; do basename "$lib"; done | tr '\n' ' ')"
  echo "cells            $CELLS"
  echo "registers        $REGISTERS"
  echo "area (um2)       $AREA"
  echo "worst slack (ps) $WNS   ideal clocks, wires by fan-out"
  echo "total neg. (ps)  $TNS"
  echo "estimate         $ESTIMATE"
  echo "self-check       $PROOF"
  echo
  printf '%-6s %12s %10s %10s\n' clock "worst (ps)" "< 0 ps" "< ${NEAR_SLACK} ps"
} >"$SUMMARY"

verdict=0
for clock in $CLOCKS; do
  need_file=ends_$clock.rpt
  [ -f "$OUT/$need_file" ] || fail "report $need_file is missing"
  endpoints "$OUT/$need_file" >"$OUT/ends_$clock.txt"
  grep -q '^UNPARSED' "$OUT/ends_$clock.txt" && fail "unparsed line in $need_file"
  if [ ! -s "$OUT/ends_$clock.txt" ]; then
    printf '%-6s %12s %10s %10s\n' "$clock" "no path" - - >>"$SUMMARY"
    echo "clock $clock has no timed path, so its timing is not checked" >>"$OUT/problems.txt"
    verdict=1
    continue
  fi
  worst=$(sort -g "$OUT/ends_$clock.txt" | head -n 1 | cut -d' ' -f1)
  failing=$(awk '$1 < 0' "$OUT/ends_$clock.txt" | wc -l)
  near=$(awk -v near="$NEAR_SLACK" '$1 < near' "$OUT/ends_$clock.txt" | wc -l)
  printf '%-6s %12s %10s %10s\n' "$clock" "$worst" "$failing" "$near" >>"$SUMMARY"
  if [ "$failing" -gt 0 ]; then
    echo "clock $clock has $failing endpoints with negative slack" >>"$OUT/problems.txt"
    verdict=1
  fi
done

endpoints "$OUT/ends_all.rpt" >"$OUT/ends_all.txt"
grep -q '^UNPARSED' "$OUT/ends_all.txt" && fail "unparsed line in ends_all.rpt"
[ -s "$OUT/ends_all.txt" ] || fail "no timed endpoint at all"
{
  echo
  echo "10 worst endpoints (full paths in $OUT/paths.rpt)"
  printf '%10s  %-60s %s\n' "slack" "endpoint" "startpoint"
  sort -g "$OUT/ends_all.txt" | head -n 10 |
    awk '{ printf "%10s  %-60s %s\n", $1, $2, $3 }'
} >>"$SUMMARY"

cat "$SUMMARY"
if [ $verdict -ne 0 ]; then
  echo
  cat "$OUT/problems.txt"
  echo "synth: FAIL: timing is not met or not fully checked" >&2
  exit 1
fi
rm -f "$OUT/problems.txt"
echo "synth: PASS"
