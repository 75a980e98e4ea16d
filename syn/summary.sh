#!/usr/bin/env bash
# Print one table of cells, worst setup slack after buffering and latch borrow for the given units, with their targets.
# usage: syn/summary.sh TOP ... (after syn/synth_unit.sh and syn/timing_unit.sh of each)
set -euo pipefail
out=${FR_SYN_OUT:-build}
slack_target=188

# cell targets from the requirements and the architecture budgets
declare -A cell_target=([fr_node]=1200 [fr_coll]=650 [fr_bira]=6000 [fr_wrap]=640 [fr_lbist]=1500 [fr_axi]=4000)
declare -A cell_note=([fr_node]="per-core slot" [fr_coll]="1,024 x 64, 2R2C" [fr_bira]="group 1" [fr_grp]="group 1" [fr_wrap]="64 in, 64 out")

printf '| %-8s | %-18s | %6s | %6s | %10s | %6s | %12s |\n' unit configuration cells target "slack (ps)" target "borrow (ps)"
printf '| %-8s | %-18s | %6s | %6s | %10s | %6s | %12s |\n' -------- ------------------ ------ ------ ---------- ------ ------------
status=0
for top in "$@"; do
  stat=$out/syn/$top.stat
  rpt=$out/timing/$top.rpt
  cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {print $1; exit}' "$stat" 2>/dev/null || true)
  slack=$(awk '/^worst slack max/ {print $NF}' "$rpt" 2>/dev/null || true)
  ended=$(grep -c '^latch report end' "$rpt" 2>/dev/null || true)
  borrow=$(awk '/^latch pins/ {on = 1} /^latch report end/ {on = 0} on && /time borrowed from endpoint/ && $1 > max {max = $1} END {print max + 0}' "$rpt" 2>/dev/null || true)
  if ! [[ "$cells" =~ ^[0-9]+$ ]] || ! [[ "$slack" =~ ^-?[0-9]+$ ]] || [ "$ended" != 1 ] || ! [[ "$borrow" =~ ^[0-9]+$ ]]; then
    echo "summary: cannot parse $stat or $rpt" >&2
    status=1
    continue
  fi
  printf '| %-8s | %-18s | %6s | %6s | %10s | %6s | %12s |\n' "$top" "${cell_note[$top]:-default}" "$cells" \
    "${cell_target[$top]:--}" "$slack" "$slack_target" "$borrow"
done
exit $status
