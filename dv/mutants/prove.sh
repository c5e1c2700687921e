#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
equivalent=$here/equivalent.tsv
out=${MUTANT_BUILD:-$root/${BUILD:-build}/mutants}/proofs
limit=${PROOF_TIMEOUT:-1800}
export TMPDIR=/tmp
source "$here/place.sh"

# A plain call proves each row. --check takes a recorded proof while the
# digest of its inputs is unchanged, and --record writes the new digests.
mode=prove
case ${1:-} in --check | --record) mode=${1#--}; shift ;; esac
(($#)) || { echo "usage: prove.sh [--check | --record] ID..." >&2; exit 2; }

column() { awk -F'\t' -v id="$1" -v c="$2" '$1 == id { print $c }' "$equivalent"; }

# Gold and gate copies of the row's module and the scripts, in $out/ID. A
# mutant whose netlist is the design's, once elaborated, is equal from the
# same start. Otherwise a miter of the two is proved from reset.
prepare() {
  local id=$1 dir=$2 file line old new module at unread port reader
  IFS=$'\t' read -r _ _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [[ -n ${file:-} ]] || { echo "prove: no row $id" >&2; return 1; }
  rm -rf "$dir" && mkdir -p "$dir"
  cp "$root"/rtl/tk_pkg.sv "$root"/rtl/tk_isa_pkg.sv "$root"/rtl/*.svh "$dir"
  cp "$root/$file" "$dir/gold.sv"
  at=$(locate "$dir/gold.sv" "$old" "$line" $(drawn_place "$id" "$file" "$line" "$old"))
  ((at > 0)) || { echo "prove: the line of $id is gone" >&2; return 1; }
  NEW=$new awk -v at="$at" 'FNR == at { match($0, /^ */); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } 1' \
    "$dir/gold.sv" >"$dir/gate.sv"
  module=$(basename "$file" .sv)
  unread=$(column "$id" 2)
  for side in gold gate; do
    {
      echo "read_slang -DSYNTHESIS tk_pkg.sv tk_isa_pkg.sv $side.sv --top $module"
      echo "proc"
      for port in ${unread//,/ }; do echo "delete -port w:${port%%:*}"; done
      echo "opt_clean"
      echo "rename $module design"
      echo "attrmap -remove src"
      echo "attrmap -modattr -remove src"
      echo "write_rtlil $side.il"
    } >"$dir/$side.ys"
  done
  {
    for side in gold gate; do
      echo "read_slang -DSYNTHESIS tk_pkg.sv tk_isa_pkg.sv $side.sv --top $module"
      echo "proc"
      echo "memory"
      echo "rename $module $side"
      echo "design -stash $side"
    done
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    for port in ${unread//,/ }; do echo "delete -port gold/w:${port%%:*} gate/w:${port%%:*}"; done
    echo "miter -equiv -flatten -make_assert gold gate miter"
    echo "hierarchy -top miter"
    echo "async2sync"
    echo "opt_clean"
    echo "write_rtlil flat.il"
  } >"$dir/miter.ys"
  printf '[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\nread_rtlil miter.il\nprep -top miter\n\n[files]\nmiter.il\n' \
    >"$dir/proof.sby"

  # A port left out of the miter must have no reader in the design that is
  # built, which is checked on the module that takes it.
  : >"$dir/unread.ys"
  for port in ${unread//,/ }; do
    reader=${port#*:}
    cp "$root/rtl/${reader%%.*}.sv" "$dir/"
    echo "design -reset" >>"$dir/unread.ys"
    echo "read_slang -DSYNTHESIS tk_pkg.sv tk_isa_pkg.sv ${reader%%.*}.sv --top ${reader%%.*}" >>"$dir/unread.ys"
    echo "proc" >>"$dir/unread.ys"
    echo "opt_clean" >>"$dir/unread.ys"
    echo "select -assert-none w:${reader#*.} %co1 c:* %i" >>"$dir/unread.ys"
  done
}

# Everything a proof reads, and the tools
digest() {
  (cd "$1" && cat *.sv *.svh *.ys proof.sby "$here/reset_miter.py" && yosys -V && sby --version) | sha256sum | cut -c1-16
}

prove() {
  local dir=$1
  (
    cd "$dir"
    { [[ ! -s unread.ys ]] || yosys -q unread.ys; } >unread.log 2>&1 || { echo "a port left out of the miter is read"; exit 1; }
    yosys -q gold.ys >/dev/null 2>&1 && yosys -q gate.ys >/dev/null 2>&1 || { echo "a copy does not elaborate"; exit 1; }
    cmp -s gold.il gate.il && { echo "the same netlist once elaborated"; exit 0; }
    yosys -q -l miter.log miter.ys >/dev/null 2>&1 || { echo "the miter does not build"; exit 1; }
    python3 "$here/reset_miter.py" flat.il miter.il
    timeout "$limit" sby -f proof.sby >proof.log 2>&1 || { echo "$(tail -1 proof.log)"; exit 1; }
    grep -q 'DONE (PASS' proof.log || { echo "the proof did not pass"; exit 1; }
  )
}

status=0
for id in "$@"; do
  dir=$out/$id
  prepare "$id" "$dir" || { status=1; continue; }
  sum=$(digest "$dir")
  if [[ $mode == check && $sum == "$(column "$id" 4)" ]]; then
    echo "prove: $id was proved equal from reset on the same inputs ($sum), not proved again"
    continue
  fi
  if ! why=$(prove "$dir"); then
    echo "prove: $id not proved: $why ($dir)"
    status=1
    continue
  fi
  echo "prove: $id proved equal from reset ($why, inputs $sum)"
  if [[ $mode == record ]]; then
    ID=$id SUM=$sum awk -F'\t' -v OFS='\t' '$1 == ENVIRON["ID"] { $4 = ENVIRON["SUM"] } 1' "$equivalent" >"$equivalent.new"
    mv "$equivalent.new" "$equivalent"
  elif [[ $mode == check ]]; then
    echo "prove: $id has no proof recorded for these inputs, make mutants-equiv records one"
  fi
done
exit $status
