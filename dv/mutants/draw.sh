#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv

# UNIT SHARES
# unit, mutants, of which control, the test named on its new rows
shares="tk_ftq 5 3 test-redirect_stages
tk_icache 6 3 test-fence_i
tk_aligner 4 2 aligner:random_mixed
tk_decoder 5 2 test-decode_sweep
tk_uop_queue 2 1 kernel-crc32
tk_uop_cache 5 3 kernel-crc32-uoc
tk_path_ctrl 3 1 kernel-crc32-uoc"

# A unit's files are its own, those named after it and the modules they
# instantiate, but for the shared wrappers. A unit joins once its own file is
# in the design's file list.
walk() {
  [[ -f rtl/$1.sv ]] || return 0
  echo "rtl/$1.sv"
  for module in $(grep -oE '^ *tk_[a-z0-9_]+ +(#\(|u_)' "rtl/$1.sv" | grep -oE 'tk_[a-z0-9_]+' | sort -u); do
    [[ $module == tk_ram_1p || $module == tk_clock_gate ]] || walk "$module"
  done
}
unit_files() {
  grep -qx "$1.sv" rtl/tk_frontend.f || return 0
  for file in "$1.sv" $(grep -xE "$1_[a-z0-9_]+\.sv" rtl/tk_frontend.f); do walk "${file%.sv}"; done | awk '!seen[$0]++'
}

# Repeatable byte stream for shuf
seeded() {
  local i=0
  while printf "$(printf '%s:%d' "$1" "$i" | sha256sum | sed 's/ .*//; s/../\\x&/g')" 2>/dev/null; do i=$((i + 1)); done
}

# Candidates as file, line, class and trimmed text: assignments and if
# conditions. A line inside always_ff or always_comb is control when it
# decides, or when a part of a name on it steers (or a name ends in _d).
candidates() {
  awk '
    BEGIN { split("valid ready enable en state flush stall busy full empty credit count ptr grant mode hit ack req request", w, " ")
            for (i in w) steering[w[i]] = 1 }
    function words(s, word) { return gsub("(^|[^A-Za-z0-9_$])" word "([^A-Za-z0-9_$]|$)", "", s) }
    {
      text = $0; sub(/\/\/.*/, "", text); gsub(/^ +| +$/, "", text)
      if (text ~ /^always_(ff|comb)/) { inside = 1; depth = 0 }
      opened = words(text, "begin") + words(text, "case") + words(text, "casez") + words(text, "casex")
      closed = words(text, "end") + words(text, "endcase")
      depth += opened - closed
      here = inside
      if (inside && depth <= 0 && (opened || closed)) inside = 0
      if (text == "" || text ~ /\t|`|\$(display|error|fatal|info|warning|finish|stop)|assert|cover|localparam|parameter|typedef|import|rst_n/) next
      assigns = text ~ /^(assign )?[A-Za-z_][^=<>!;]*(<=|=) .*;$/
      decides = text ~ /^(end )?(else )?if \(.*\)( begin)?$/
      if (!assigns && !decides) next
      steers = 0
      names = text; gsub(/[^A-Za-z0-9_]+/, " ", names)
      n = split(names, name, " ")
      for (i = 1; i <= n; i++) {
        if (name[i] ~ /_d$/) steers = 1
        k = split(name[i], part, "_")
        for (j = 1; j <= k; j++) if (part[j] in steering) steers = 1
      }
      print FILENAME "\t" FNR "\t" ((here && (decides || steers)) ? "control" : "data") "\t" text
    }' "$@"
}

# FAULT OPERATORS
operators=(
  's/^((end )?(else )?if \()(.*)\)( begin)?$/\1!(\4))\5/'
  's/ == / != /' 's/ != / == /' 's/ && / || /' 's/ \|\| / \&\& /' 's/ & / | /' 's/ \| / \& /'
  's/ \+ / - /' 's/ - / + /' "s/1'b0/1'b1/" "s/1'b1/1'b0/" "s/'0([^0-9]|$)/'1\\1/" "s/'1([^0-9]|$)/'0\\1/"
  's/ && !?[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])?//' 's/ \|\| !?[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])?//'
  's/ < / <= /' 's/ > / >= /' 's/ >= / > /' "s/^([^=]*[^=!<>])(<=|=) [^;]*;$/\\1\\2 '0;/"
)

# A rewrite must still differ once every zero is written as 0 and double
# negations are removed
canonical() {
  sed -E "s/[A-Za-z_][A-Za-z0-9_:]*'\\(0\\)/0/g
    s/([0-9]+)?'[sS]?[bBoOdDhH]0[0_]*([^0-9A-Fa-fxXzZ_?]|$)/0\\2/g
    s/'0([^0-9]|$)/0\\1/g
    s/\\{[A-Za-z0-9_]+ *\\{0\\}\\}/0/g
    s/'\\{default: *0\\}/0/g
    s/!\\(!\\(([^()]*)\\)\\)/\\1/g
    s/!\\(!([A-Za-z_][A-Za-z0-9_.]*(\\[[^]]*\\])?)\\)/\\1/g
    s/!!//g; s/~~//g; s/ +/ /g"
}
mutate() {
  for op in "${operators[@]}"; do
    new=$(sed -E "$op" <<<"$1")
    [[ $(canonical <<<"$new") == "$(canonical <<<"$1")" ]] || echo "$new"
  done | shuf -n 1 --random-source=<(seeded "$2")
}

# A fault must build with Verilator's default warnings
scratch=$(mktemp -d)
trap 'rm -rf "$scratch"' EXIT
builds() {
  rm -rf "$scratch/rtl" && cp -r rtl "$scratch/rtl"
  [[ -z ${3:-} ]] || NEW=$3 awk -v at="$2" 'FNR == at { match($0, /^ */); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } 1' \
    "$1" >"$scratch/$1"
  verilator --lint-only --top-module "$(basename "$1" .sv)" -F "$scratch/rtl/tk_frontend.f" dv/models/fake*.sv >/dev/null 2>&1
}

# DRAW
# Ids are never reused, so the next one follows every id the table has held.
[[ -f $table ]] || printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\n' >"$table"
next=$({ cut -f1 "$table"; git log -p --format= -- "$table" | grep -oE '^[-+]M[0-9]+' | cut -c2-; } |
  awk '/^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }')
short=0
while read -r unit share control test; do
  files=$(unit_files "$unit")
  [[ -n $files ]] || continue
  for class in control data; do
    want=$([[ $class == control ]] && echo "$control" || echo $((share - control)))
    need=$((want - $(awk -F'\t' -v u="$unit" -v c="$class" '$2 == u && $5 == c' "$table" | wc -l)))
    ((need > 0)) || continue
    for file in $files; do builds "$file" 0 || { echo "draw: $file does not build" >&2; short=1; continue 2; }; done
    declare -A taken=()
    while IFS=$'\t' read -r file line _ text && ((need > 0)); do
      [[ -z ${taken[$file:$text]:-} ]] && new=$(mutate "$text" "$unit:$file:$line") && [[ -n $new ]] || continue
      builds "$file" "$line" "$new" || continue
      taken[$file:$text]=1
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$file" "$line" "$class" "$text" "$new" "$test" >>"$table"
      next=$((next + 1)) need=$((need - 1))
    done < <(candidates $files | awk -F'\t' -v c="$class" 'NR == FNR { used[$3 "\t" $6] = 1; next } $3 == c && !used[$1 "\t" $4]' \
      "$table" - | shuf --random-source=<(seeded "$unit:$class"))
    ((need == 0)) || { echo "draw: $unit lacks $need $class faults" >&2; short=1; }
  done
done <<<"$shares"
((!short))
