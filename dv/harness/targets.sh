#!/usr/bin/env bash
# Usage: targets.sh RUNS_DIR KERNEL...
set -uo pipefail

runs=$1
shift
missed=()

# LEGACY PATH
for kernel in "$@"; do
  line=$(grep -h '^IPC ' "$runs/ipc-$kernel.log" 2>/dev/null)
  if [[ -z $line ]]; then
    echo "IPC $kernel not measured (ipc-$kernel gave no figure)"
    continue
  fi
  echo "$line"
  [[ $line != *missed ]] || missed+=("legacy-ipc:$kernel")
done

# MICRO-OP CACHE
# Share and reads of one pair of kernel runs. The stress runs have no
# suffix, and the target runs plant mispredictions as a branch predictor.
cache_figures() {
  local kernel=$1 suffix=$2 label=$3
  local off_run=kernel-$kernel$suffix on_run=kernel-$kernel$suffix-uoc
  local share off on
  share=$(grep -h '^SHARE ' "$runs/$on_run.log" 2>/dev/null)
  if [[ -n $share ]]; then
    echo "${share/#SHARE $kernel /SHARE $kernel$label }"
    [[ $share != *missed ]] || missed+=("share$suffix:$kernel")
  else
    echo "SHARE $kernel$label not measured ($on_run gave no figure)"
  fi

  # Reads per 1,000 instructions of the program, same seed and flags
  off=$(awk '/^ICREADS .* uoc off / { print $5 }' "$runs/$off_run.log" 2>/dev/null)
  on=$(awk '/^ICREADS .* uoc on / { print $5 }' "$runs/$on_run.log" 2>/dev/null)
  if [[ -n $off && -n $on ]]; then
    awk -v kernel="$kernel$label" -v off="$off" -v on="$on" 'BEGIN {
      fewer = off > 0 ? 100 * (1 - on / off) : 0
      printf "ICREADS %s %.1f%% fewer instruction cache data reads per 1000 instructions (%.2f on, %.2f off), target 80%% %s\n",
        kernel, fewer, on, off, (fewer >= 80 ? "met" : "missed")
    }'
    if awk -v off="$off" -v on="$on" 'BEGIN { exit !(off <= 0 || 100 * (1 - on / off) < 80) }'; then
      missed+=("ic-reads$suffix:$kernel")
    fi
  else
    echo "ICREADS $kernel$label not measured ($off_run or $on_run gave no figure)"
  fi
}

for kernel in "$@"; do
  cache_figures "$kernel" "" ""
  cache_figures "$kernel" -target " (branch model)"

  upc=$(grep -h '^UPC ' "$runs/upc-$kernel.log" 2>/dev/null)
  if [[ -n $upc ]]; then
    echo "$upc"
    [[ $upc != *missed* ]] || missed+=("upc:$kernel")
  else
    echo "UPC $kernel not measured (upc-$kernel gave no figure)"
  fi
done

# Breakdown of legacy micro-ops and hit runs, from runs made with --figures
for kernel in "$@"; do
  for log in "$runs/kernel-$kernel-uoc.log" "$runs/kernel-$kernel-target-uoc.log" "$runs/upc-$kernel.log"; do
    [[ -f $log ]] || continue
    grep -h '^MISPREDICT \|^FIGURES .* legacy [a-z-]* .* micro-ops\|^FIGURES .* legacy micro-ops by loss:\|^FIGURES .* hit runs ended by [a-z]*:' "$log" |
      sed "s/^\(FIGURES\|MISPREDICT\) $kernel /\1 $(basename "$log" .log) /"
  done
done

# The ten-micro-op window of the directed tests
for log in "$runs"/test-uoc_*.log; do
  [[ -f $log ]] || continue
  upc=$(grep -h '^UPC ' "$log")
  [[ -z $upc ]] || echo "$upc"
  [[ $upc != *missed* ]] || missed+=("upc:$(basename "$log" .log)")
done

if ((${#missed[@]})); then
  echo "targets missed (not a failure): ${missed[*]}"
fi
exit 0
