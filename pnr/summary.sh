#!/usr/bin/env bash
# Print one table of the routed units: cells, routed and unrouted nets, router DRC, setup and hold slack at WC and BC, flow time.
# usage: pnr/summary.sh UNIT ... (after make -C pnr UNIT for each)
set -euo pipefail
out=${FR_PNR_DIR:-build/pnr}

printf '| %-8s | %6s | %6s | %8s | %4s | %9s | %8s | %9s | %8s | %7s | %-7s |\n' unit cells routed unrouted drc "setup WC" "hold WC" \
  "setup BC" "hold BC" minutes verdict
printf '| %-8s | %6s | %6s | %8s | %4s | %9s | %8s | %9s | %8s | %7s | %-7s |\n' -------- ------ ------ -------- ---- --------- -------- \
  --------- -------- ------- -------
status=0
for unit in "$@"; do
  log=$out/$unit.check.log
  value() { awk -v key="$1" '$1 == "result" && $2 == key {print $3}' "$log" 2>/dev/null || true; }
  verdict=$(value verdict)
  if [ -z "$verdict" ]; then
    printf '| %-8s | %6s | %6s | %8s | %4s | %9s | %8s | %9s | %8s | %7s | %-7s |\n' "$unit" - - - - - - - - - "not run"
    status=1
    continue
  fi
  [ "$verdict" = pass ] || status=1
  seconds=$(cat "$out/$unit.seconds" 2>/dev/null || echo 0)
  printf '| %-8s | %6s | %6s | %8s | %4s | %9s | %8s | %9s | %8s | %7s | %-7s |\n' "$unit" "$(value cells)" "$(value routed)" "$(value unrouted)" \
    "$(value drc)" "$(value setup_WC)" "$(value hold_WC)" "$(value setup_BC)" "$(value hold_BC)" \
    "$((seconds / 60))" "$verdict"
done
exit $status
