#!/usr/bin/env bash
# Layout of one top through the whole flow, usage: run_pnr.sh WORK_DIR RUN TOP BUILD
set -euo pipefail

work_root=$1
run=$2
top=$3
build=$4

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "$work_root/$run")
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

rm -rf "$work"
mkdir -p "$work"

# A failed step still leaves its reports, so the check below decides.
status=0
make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" DESIGN_NAME="$top" \
  DESIGN_NICKNAME="$run" CBD_BUILD="$build" NUM_CORES="${PNR_CORES:-4}" >"$work/flow.log" 2>&1 ||
  status=$?
echo "$run $top $build flow exit $status after $((SECONDS / 60)) minutes, log in $work/flow.log"

# The reports are read either way, for their figures, but a flow that stopped with an error fails.
check=0
"$root/syn/check_pnr.py" "$work" "$run" || check=$?
if [ "$status" -ne 0 ]; then
  echo "FAIL $run: the flow exited with status $status"
  exit 1
fi
exit "$check"
