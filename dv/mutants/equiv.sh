#!/usr/bin/env bash
# Usage: equiv.sh [--check | --record] ID... Proves surviving mutants equal to
# the design with eqy.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
equivalent=$here/equivalent.tsv
out=${MUTANT_BUILD:-$root/${BUILD:-build}/mutants}/equiv
jobs=${JOBS:-$(nproc)}

# MODES
# A plain call proves each row. --check takes a row's recorded proof when the
# inputs of the proof are unchanged since it was recorded, and proves the row
# otherwise. --record proves each row and records its inputs.
mode=prove
case ${1:-} in
  --check | --record)
    mode=${1#--}
    shift
    ;;
esac
(($#)) || { echo "usage: equiv.sh [--check | --record] ID..." >&2; exit 2; }

source "$here/place.sh"

# Gold and gate files and the eqy script of one row, in $out/ID
prepare() {
  local id=$1 dir=$2 unit file line class old new test at module side
  IFS=$'\t' read -r _ unit file line class old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [[ -n ${file:-} ]] || { echo "equiv: no row $id" >&2; return 1; }
  rm -rf "$dir"
  mkdir -p "$dir"
  cp "$root"/rtl/tk_pkg.sv "$root"/rtl/tk_isa_pkg.sv "$root"/rtl/tk_assert.svh "$dir"
  cp "$root/$file" "$dir/gold.sv"

  # The line is found by its text, as the mutant runs find it
  at=$(locate "$dir/gold.sv" "$old" "$line" $(drawn_place "$id" "$file" "$line" "$old"))
  ((at > 0)) || { echo "equiv: line of $id is gone" >&2; return 1; }
  NEW="$new" awk -v at="$at" 'FNR == at { match($0, /^[ ]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$dir/gold.sv" >"$dir/gate.sv"

  module=$(basename "$file" .sv)
  for side in gold gate; do
    printf '[%s]\nread_slang -DSYNTHESIS tk_pkg.sv tk_isa_pkg.sv %s.sv --top %s\nprep -top %s\n\n' \
      "$side" "$side" "$module" "$module"
  done >"$dir/$id.eqy"
  printf '[strategy sat]\nuse sat\ndepth 5\n' >>"$dir/$id.eqy"
}

# Everything a proof depends on: the files it reads, its script and the tools
inputs() {
  {
    cat "$1"/tk_pkg.sv "$1"/tk_isa_pkg.sv "$1"/tk_assert.svh "$1"/gold.sv "$1"/gate.sv "$1/$2.eqy"
    yosys -V
    eqy --version
  } | sha256sum | cut -c1-16
}

recorded() {
  awk -F'\t' -v id="$1" '$1 == id { print $3 }' "$equivalent"
}

prove() {
  local id=$1 dir=$2
  (cd "$dir" && TMPDIR=/tmp eqy -j "$jobs" -f "$id.eqy" >eqy.log 2>&1) || {
    tail -5 "$dir/eqy.log"
    echo "equiv: $id not proved"
    return 1
  }
  echo "equiv: $id proved equal to the design ($(grep -c 'Successfully proved equivalence of partition' "$dir/eqy.log") partitions, inputs $3)"
}

record() {
  ID=$1 DIGEST=$2 awk -F'\t' -v OFS='\t' '$1 == ENVIRON["ID"] { $3 = ENVIRON["DIGEST"] } { print }' \
    "$equivalent" >"$equivalent.part"
  mv "$equivalent.part" "$equivalent"
}

status=0
for id in "$@"; do
  dir=$out/$id
  prepare "$id" "$dir" || { status=1; continue; }
  digest=$(inputs "$dir" "$id")
  if [[ $mode == check && $digest == "$(recorded "$id")" ]]; then
    echo "equiv: $id was proved equal on the same inputs ($digest), not proved again"
    continue
  fi
  if ! prove "$id" "$dir" "$digest"; then
    status=1
    continue
  fi
  if [[ $mode == record ]]; then
    record "$id" "$digest"
  elif [[ $mode == check ]]; then
    echo "equiv: $id has no proof recorded for these inputs, make mutants-equiv records one"
  fi
done
exit $status
