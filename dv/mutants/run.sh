#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
out=${MUTANT_BUILD:-$root/${BUILD:-build}/mutants}
limit=${MUTANT_TIMEOUT:-900}
jobs=${JOBS:-$(nproc)}
build_jobs=${MUTANT_BUILD_JOBS:-2}
seed=${SEED:-11}
export MUTANT_BUILD=$out CCACHE_DIR=${CCACHE_DIR:-$root/${BUILD:-build}/ccache}
unset MAKEFLAGS MFLAGS MAKELEVEL BUILD VERILATOR
source "$here/place.sh"

# Paths inside a copy, which builds with BUILD=build
RUNS=build/harness/runs
ALIGNER=build/aligner/Vtb_aligner
UOP_CACHE=build/uop_cache/32x8/Vtb_uop_cache
ASSERTION='%Error: .*Assertion failed in '

field() { awk -F'\t' -v id="$1" -v c="$2" '$1 == id { print $c }' "$table"; }
listed() { [[ -f $here/$1 ]] && awk -F'\t' -v id="$2" '$1 == id { found = 1 } END { exit !found }' "$here/$1"; }

copy_tree() {
  rm -rf "$2" && mkdir -p "$2"
  tar -C "$1" --exclude=./build --exclude=./.git -cf - . | tar -C "$2" -xf -
}

# What make builds in a copy for one test: the prerequisites of a top-level
# run's status file, or a unit testbench
target() {
  case $1 in
    aligner:*) echo "$ALIGNER" ;;
    uop_cache:*) echo "$UOP_CACHE" ;;
    *) { make -C "$2" --no-print-directory -pq "$RUNS/$1.status" 2>/dev/null || true; } |
      awk -v rule="$RUNS/$1.status:" '$1 == rule { $1 = ""; print; exit }' ;;
  esac
}

# Runs one test in a built copy and prints its status and the line that
# decided it. Only a check line or an assertion is a kill. A top-level run
# gets the mutant time limit rather than the test suite's, because rows run
# beside each other's builds, and a hang is caught by the cycle watchdog. The aligner
# testbench runs whole, and an assertion that stops it is charged to the
# first test of the baseline's order that has no result line.
judge() {
  local dir=$1 test=$2 name=${2#*:} log code=0 line running
  case $test in
    aligner:* | uop_cache:*)
      log=$dir/unit.log
      if [[ $test == aligner:* ]]; then
        timeout "$limit" "$dir/$ALIGNER" --seed "$seed" >"$log" 2>&1 || code=$?
      else
        timeout "$limit" "$dir/$UOP_CACHE" --seed "$seed" --only "$name" >"$log" 2>&1 || code=$?
      fi
      if line=$(grep -m1 -E "^$name +(pass|FAIL)( |$)" "$log"); then
        [[ $line =~ \ pass ]] && { echo "survived	passed"; return; }
        line=$(grep -m1 -E "^FAIL $name cycle [0-9]+: " "$log") && { echo "killed	$line"; return; }
        echo "error	$name failed with no check line"
        return
      fi
      running=$(awk 'NR == FNR { seen[$1] = 1; next } !seen[$1] { print $1; exit }' "$log" "$out/aligner.order")
      if [[ $test == aligner:* && $running != "$name" ]]; then
        echo "error	the testbench stopped in $running, before $name ran"
        return
      fi
      ;;
    *)
      log=$dir/$RUNS/$test.log
      rm -f "$dir/$RUNS/$test.status"
      timeout "$limit" make -C "$dir" --no-print-directory "$RUNS/$test.status" SEED="$seed" JOBS=1 \
        HARNESS_TIMEOUT="$((limit - 10))" >"$dir/run.log" 2>&1 || code=$?
      [[ -f $dir/$RUNS/$test.status ]] || { echo "error	make gave no status: $(tail -1 "$dir/run.log")"; return; }
      code=$(cat "$dir/$RUNS/$test.status")
      ((code)) || { echo "survived	passed"; return; }
      line=$(grep -m1 -E '^FAIL [^ ]+ cycle [0-9]+ commit [0-9]+: ' "$log") && { echo "killed	$line"; return; }
      ;;
  esac
  if line=$(grep -m1 -E "$ASSERTION" "$log"); then
    echo "killed	$line"
  elif ((code == 124)); then
    echo "timeout	no result within the time limit"
  else
    echo "error	exit $code: $(grep -v ' with no result$' "$log" | tail -1)"
  fi
}

# ONE ROW
# A copy of the baseline, with its programs, takes the row's line, found
# again by its text. A build that fails is nobuild, never a kill.
if [[ ${1:-} == --row ]]; then
  id=$2 dir=$out/$2 code=0
  file=$(field "$id" 3) line=$(field "$id" 4) old=$(field "$id" 6) test=$(field "$id" 8)
  copy_tree "$out/base" "$dir"
  mkdir -p "$dir/build/harness"
  cp -a "$out/base/build/sw" "$out/base/build/harness/cases" "$dir/build/" 2>/dev/null || true
  [[ ! -d $dir/build/cases ]] || mv "$dir/build/cases" "$dir/build/harness/"
  at=$(locate "$dir/$file" "$old" "$line" $(drawn_place "$id" "$file" "$line" "$old"))
  if ((at == 0)); then
    verdict="gone	the drawn line is not in $file"
  else
    NEW=$(field "$id" 7) awk -v at="$at" 'FNR == at { match($0, /^ */); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } 1' \
      "$dir/$file" >"$dir/$file.new" && mv "$dir/$file.new" "$dir/$file"
    make -C "$dir" --no-print-directory $(target "$test" "$dir") JOBS="$build_jobs" >"$dir/build.log" 2>&1 || code=$?
    if ((code)); then
      verdict="nobuild	$(grep -m1 -E '%Error|error:' "$dir/build.log" || tail -1 "$dir/build.log")"
    else
      verdict=$(judge "$dir" "$test")
    fi
  fi

  # A judged copy keeps its logs but not its objects
  find "$dir/build" -type f \( -name '*.o' -o -name '*.a' -o -name '*.cpp' \) -delete 2>/dev/null || true
  printf '%s\t%s\t%s:%s\t%s\t%s\n' "$id" "$(field "$id" 2)" "$file" "$at" "$test" "$verdict" >"$dir.result"
  exit 0
fi

# SELECTION
ids=${*:-$(awk -F'\t' 'FNR > 1 { print $1 }' "$table")}
for id in $ids; do
  [[ -n $(field "$id" 1) ]] || { echo "mutants: no row $id" >&2; exit 1; }
done
tests=$(for id in $ids; do field "$id" 8; done | sort -u)
if grep -qxE 'test|test-top|test-aligner|test-uop-cache' <<<"$tests"; then
  echo "mutants: a row names a suite, not one test" >&2
  exit 1
fi

# BASELINE
# Every named test must pass on the unchanged design, or a kill means
# nothing. The aligner testbench's own output gives its order of tests.
started=$SECONDS
mkdir -p "$out"
copy_tree "$root" "$out/base"
targets=$(for test in $tests; do target "$test" "$out/base"; done | tr ' ' '\n' | sort -u)
if ! make -C "$out/base" --no-print-directory -j"$jobs" $targets JOBS="$jobs" >"$out/base.log" 2>&1; then
  echo "mutants: the unchanged design does not build, see $out/base.log" >&2
  exit 1
fi
: >"$out/aligner.order"
if grep -q '^aligner:' <<<"$tests"; then
  "$out/base/$ALIGNER" --seed "$seed" >"$out/aligner.log" 2>&1 || true
  awk '$2 == "pass" || $2 == "FAIL" { print $1 }' "$out/aligner.log" >"$out/aligner.order"
fi
failed=0
for test in $tests; do
  verdict=$(judge "$out/base" "$test")
  [[ $verdict == survived* ]] || { echo "mutants: $test fails without a mutant: ${verdict#*	}" >&2; failed=1; }
done
((!failed)) || exit 1
echo "mutants: every named test passes without a mutant ($((SECONDS - started)) s)"

# ROWS
# Rows on the top-level harness start first, because their builds take
# longest.
rm -f "$out"/M*.result
{
  for id in $ids; do [[ $(field "$id" 8) == *:* ]] || echo "$id"; done
  for id in $ids; do [[ $(field "$id" 8) != *:* ]] || echo "$id"; done
} | xargs -P "$jobs" -I{} "$0" --row {}
cat "$out"/M*.result | sort >"$out/results.tsv"

# SUMMARY
# A survivor counts when it is proved equal from reset (equivalent.tsv) or
# waived (waivers.tsv, at most two rows).
killed=0 proved=0 waived=0 failed=0
for id in $ids; do
  IFS=$'\t' read -r _ _ _ _ status why < <(grep "^$id	" "$out/results.tsv" || printf '%s\t\t\t\terror\tno result\n' "$id")
  if [[ $status == killed ]]; then
    killed=$((killed + 1))
  elif [[ $status == survived ]] && listed equivalent.tsv "$id"; then
    if "$here/prove.sh" --check "$id"; then proved=$((proved + 1)); else failed=$((failed + 1)); fi
  elif [[ $status == survived ]] && listed waivers.tsv "$id"; then
    waived=$((waived + 1))
  else
    echo "mutants: $id $status: $why"
    failed=$((failed + 1))
  fi
done
cat "$out/results.tsv"
if (($(grep -c . "$here/waivers.tsv") > 2)); then
  echo "mutants: more than two rows are waived" >&2
  failed=$((failed + 1))
fi
echo "mutants: $killed killed, $proved proved equal, $waived waived, $failed neither ($((SECONDS - started)) s)"
((failed == 0))
