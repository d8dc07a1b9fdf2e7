#!/usr/bin/env bash
# Synthesis and slow-corner timing of one top, usage: run_synth.sh WORK_DIR RUN TOP BUILD
set -euo pipefail

work_root=$1
run=$2
top=$3
build=$4

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "$work_root/$run")
reports=$work/reports/asap7/$run/base
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  DESIGN_NAME="$top" DESIGN_NICKNAME="$run" CBD_BUILD="$build")

fail() {
  echo "FAIL $run: $1, log in $2"
  exit 1
}

# Memory cap in GB, per process
if [[ -n ${SYNTH_MEMORY_GB:-} ]]; then
  ulimit -v $((SYNTH_MEMORY_GB * 1024 * 1024))
fi

# Each run starts clean, so an old netlist never stands in for a failed one.
rm -rf "$work"
mkdir -p "$work"

"${flow[@]}" synth >"$work/synth.log" 2>&1 || fail "synthesis" "$work/synth.log"
"${flow[@]}" run RUN_SCRIPT="$root/syn/synth_timing.tcl" RUN_LOG_NAME_STEM=synth_timing \
  >"$work/timing.log" 2>&1 || fail "timing" "$work/timing.log"

for report in synth_stat.txt synth_timing.rpt synth_summary.txt; do
  [[ -s $reports/$report ]] || fail "no $report" "$work/timing.log"
done
grep -q "slack" "$reports/synth_timing.rpt" || fail "no slack in synth_timing.rpt" "$work/timing.log"
[[ -f $reports/synth_check_setup.rpt && ! -s $reports/synth_check_setup.rpt ]] ||
  fail "constraint problems" "$reports/synth_check_setup.rpt"

summary=$(cat "$reports/synth_summary.txt")
echo "$run $top $build $summary minutes $((SECONDS / 60))" | tee "$work/summary.txt"

slack=$(sed -E 's/.* wns_ps (-?[0-9.]+) .*/\1/' <<<"$summary")
[[ $slack =~ ^-?[0-9.]+$ ]] || fail "unreadable summary" "$reports/synth_summary.txt"
[[ $slack != -* ]] || fail "negative setup slack $slack ps" "$reports/synth_timing.rpt"
