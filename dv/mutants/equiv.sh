#!/usr/bin/env bash
# Usage: equiv.sh ID. Proves a surviving mutant equal to the design with eqy.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
id=$1
IFS=$'\t' read -r _ unit file line class old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$here/mutants.tsv")
[[ -n ${file:-} ]] || { echo "equiv: no row $id" >&2; exit 1; }

dir=${MUTANT_BUILD:-$root/${BUILD:-build}/mutants}/equiv/$id
rm -rf "$dir"
mkdir -p "$dir"
cd "$dir"
cp "$root"/rtl/tk_pkg.sv "$root"/rtl/tk_isa_pkg.sv "$root"/rtl/tk_assert.svh .
cp "$root/$file" gold.sv

# The line is found by its text, as the mutant runs find it
source "$here/place.sh"
at=$(locate gold.sv "$old" "$line" $(drawn_place "$id" "$file" "$line" "$old"))
((at > 0)) || { echo "equiv: line of $id is gone" >&2; exit 1; }
NEW="$new" awk -v at="$at" 'FNR == at { match($0, /^[ ]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
  gold.sv >gate.sv

module=$(basename "$file" .sv)
for side in gold gate; do
  printf '[%s]\nread_slang -DSYNTHESIS tk_pkg.sv tk_isa_pkg.sv %s.sv --top %s\nprep -top %s\n\n' \
    "$side" "$side" "$module" "$module"
done >"$id.eqy"
printf '[strategy sat]\nuse sat\ndepth 5\n' >>"$id.eqy"

TMPDIR=/tmp eqy -f "$id.eqy" >eqy.log 2>&1 || { tail -5 eqy.log; echo "equiv: $id not proved"; exit 1; }
echo "equiv: $id proved equal to the design ($(grep -c 'Successfully proved equivalence of partition' eqy.log) partitions)"
