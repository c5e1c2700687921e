#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
units_file=$here/ci_units.txt
waivers=$here/waivers.tsv
equivalent=$here/equivalent.tsv
out=$root/build/mutants
limit=${MUTANT_TIMEOUT:-1200}
jobs=${JOBS:-$(nproc)}
seed=${SEED:-11}
unset MAKEFLAGS MFLAGS MAKELEVEL BUILD VERILATOR

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$1" -xf -
}

# ONE MUTANT
if [[ ${1:-} == --one ]]; then
  id=$2
  IFS=$'\t' read -r _ unit file line class old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  dir=$out/$id
  copy_tree "$dir"

  # A moved line is found by its text, at the place nearest the drawn one
  at=0
  [[ ! -f $dir/$file ]] || at=$(OLD="$old" awk -v want="$line" '
    { text = $0; gsub(/^[ ]+|[ ]+$/, "", text) }
    text == ENVIRON["OLD"] { d = FNR - want; if (d < 0) d = -d; if (!best || d < bestd) { best = FNR; bestd = d } }
    END { print best + 0 }' "$dir/$file")
  status=killed
  if ((at == 0)); then
    status=gone
  else
    NEW="$new" awk -v at="$at" 'FNR == at { match($0, /^[ ]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
      "$dir/$file" >"$dir/$file.mutant"
    mv "$dir/$file.mutant" "$dir/$file"
    module=$(basename "$file" .sv)
    if ! (cd "$dir" && verilator --lint-only --top-module "$module" \
      -F rtl/tk_frontend.f $(ls dv/models/fake*.sv 2>/dev/null)) >"$dir.log" 2>&1; then
      status=nobuild
    else
      rc=0
      timeout "$limit" make -C "$dir" "$test" SEED="$seed" JOBS=1 >>"$dir.log" 2>&1 || rc=$?
      if ((rc == 0)); then
        status=survived
      elif ((rc == 124)); then
        status=timeout
      fi
    fi
  fi
  echo "$status" >"$dir.status"
  printf '%s\t%s\t%s:%s\t%s\t%s\n' "$id" "$unit" "$file" "$at" "$class" "$status"
  exit 0
fi

# SELECTION
if [[ ${1:-} == --ci ]]; then
  units=$(grep -v '^$' "$units_file" || true)
  if [[ -z $units ]]; then
    echo "mutants: no unit is listed in $(basename "$units_file"), so none joins CI yet"
    exit 0
  fi
  [[ -f $table ]] || { echo "mutants: $table is missing" >&2; exit 1; }
  ids=$(awk -F'\t' 'NR == FNR { want[$1] = 1; next } FNR > 1 && want[$2] { print $1 }' <(echo "$units") "$table")
  for unit in $units; do
    awk -F'\t' -v u="$unit" '$2 == u { found = 1 } END { exit !found }' "$table" ||
      { echo "mutants: $unit has no row in the table" >&2; exit 1; }
  done
elif (($#)); then
  ids="$*"
else
  [[ -f $table ]] || { echo "mutants: $table is missing" >&2; exit 1; }
  ids=$(awk -F'\t' 'FNR > 1 { print $1 }' "$table")
fi
[[ -n $ids ]] || { echo "mutants: no row selected" >&2; exit 1; }

# BASELINE
# Every test must pass on the unchanged design, or a kill means nothing.
mkdir -p "$out"
copy_tree "$out/base"
for test in $(for id in $ids; do awk -F'\t' -v id="$id" '$1 == id { print $8 }' "$table"; done | sort -u); do
  if ! timeout "$limit" make -C "$out/base" "$test" SEED="$seed" JOBS="$jobs" >"$out/base-$test.log" 2>&1; then
    echo "mutants: $test fails without a mutant, see $out/base-$test.log" >&2
    exit 1
  fi
done

# MUTANTS
rm -f "$out"/*.status
printf '%s\n' $ids | xargs -P "$jobs" -I{} "$0" --one {}

# SUMMARY
# A survivor listed in equivalent.tsv is proved equal to the design again
# here, so the list is never taken on trust.
killed=0 proved=0 waived=0 failed=0
for id in $ids; do
  status=$(cat "$out/$id.status")
  if [[ $status == killed ]]; then
    killed=$((killed + 1))
  elif [[ $status == survived ]] && [[ -f $equivalent ]] && awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$equivalent"; then
    if "$here/equiv.sh" "$id"; then
      proved=$((proved + 1))
    else
      failed=$((failed + 1))
    fi
  elif [[ $status == survived ]] && [[ -f $waivers ]] && awk -F'\t' -v id="$id" '$1 == id && $2 != "" { found = 1 } END { exit !found }' "$waivers"; then
    waived=$((waived + 1))
  else
    echo "mutants: $id $status"
    failed=$((failed + 1))
  fi
done
if [[ -f $waivers ]] && (($(grep -c . "$waivers") > 2)); then
  echo "mutants: more than two waivers" >&2
  failed=$((failed + 1))
fi
echo "mutants: $killed killed, $proved proved equal, $waived waived, $failed not killed"
((failed == 0))
