#!/usr/bin/env bash
# Prints the synthesis area of each build and the TCM area ratio, and fails on a
# missed ratio target or negative setup slack before placement.
# Usage: area.sh SYN_DIR BUILD ...
set -euo pipefail

syn_dir=$1
shift
target=1.15

field() {
  local value
  value=$(awk -v key="$2" '$1 == key { print $2 }' "$1")
  [[ -n $value ]] || { echo "missing $2 in $1" >&2; exit 1; }
  echo "$value"
}

printf '%-10s %12s %12s %12s %16s %16s %16s\n' build total_um2 cells_um2 macros_um2 \
  wc_setup_slack_ps reset_data_ps other_paths_ps
declare -A total=() cells=()
failing=()
for build in "$@"; do
  summary=$syn_dir/$build/reports/asap7/bdo_top/base/bdo_synth_summary.txt
  [[ -f $summary ]] || { echo "missing $summary" >&2; exit 1; }
  total[$build]=$(field "$summary" total_area)
  cells[$build]=$(field "$summary" cell_area)
  slack=$(field "$summary" setup_slack_wc)
  printf '%-10s %12s %12s %12s %16s %16s %16s\n' "$build" "${total[$build]}" \
    "${cells[$build]}" "$(field "$summary" macro_area)" "$slack" \
    "$(field "$summary" reset_data_slack_wc)" "$(field "$summary" other_slack_wc)"
  [[ $slack == -* ]] && failing+=("$build")
done
status=0
if [[ ${#failing[@]} -gt 0 ]]; then
  echo "negative setup slack before placement: ${failing[*]}"
  status=1
fi

if [[ -n ${total[smpm_tcm]:-} && -n ${total[smpm]:-} ]]; then
  awk -v tcm="${total[smpm_tcm]}" -v base="${total[smpm]}" -v target="$target" 'BEGIN {
    ratio = tcm / base
    printf "smpm_tcm / smpm total area: %.3f (target at most %.2f, %s)\n", ratio, target, ratio <= target ? "met" : "NOT met"
    exit ratio <= target ? 0 : 1
  }' || status=1
  awk -v tcm="${cells[smpm_tcm]}" -v base="${cells[smpm]}" 'BEGIN {
    printf "smpm_tcm / smpm standard-cell area: %.3f (beside the target, not instead of it)\n", tcm / base
  }'
fi
exit $status
