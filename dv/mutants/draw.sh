#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
cd "$root"

# UNIT SHARES
# unit, mutants, of which control, the test named on its new rows
shares="tk_ftq 5 3 test-redirect_stages
tk_icache 6 3 test-fence_i
tk_aligner 4 2 aligner:random_mixed
tk_decoder 5 2 test-decode_sweep
tk_uop_queue 2 1 kernel-crc32
tk_uop_cache 5 3 kernel-crc32-uoc
tk_path_ctrl 3 1 kernel-crc32-uoc"

# A unit's files: its own, those named after it (tk_uop_cache_tags) and the
# modules it instantiates, but for the shared wrappers. A unit joins the draw
# once its own file is in the design's file list.
listed() {
  grep -qx "$1.sv" rtl/tk_frontend.f
}

unit_files() {
  listed "$1" && [[ -f rtl/$1.sv ]] || return 0
  {
    walk "$1"
    for file in $(grep -xE "$1_[a-z0-9_]+\.sv" rtl/tk_frontend.f); do
      walk "${file%.sv}"
    done
  } | awk '!seen[$0]++'
}

walk() {
  local module
  [[ -f rtl/$1.sv ]] || return 0
  echo "rtl/$1.sv"
  for module in $(grep -oE '^ *tk_[a-z0-9_]+ +(#\(|u_)' "rtl/$1.sv" | grep -oE 'tk_[a-z0-9_]+' | sort -u); do
    [[ $module == tk_ram_1p || $module == tk_clock_gate ]] || walk "$module"
  done
}

# Repeatable byte stream for shuf, from a seed
seeded() {
  local i=0 hex
  while hex=$(printf '%s:%d' "$1" "$i" | sha256sum); do
    printf "$(sed 's/ .*//; s/../\\x&/g' <<<"$hex")" || return 0
    i=$((i + 1))
  done
}

# Candidate lines as file, line, class and trimmed text. Control lines sit
# inside always_ff or always_comb and decide, or steer state, enables, valids,
# readys or the next state. Steering is judged on whole parts of a name, so
# that line_entry holds no enable. Every other assignment is data.
candidates() {
  awk '
    BEGIN {
      split("valid ready enable en state flush stall busy full empty credit count ptr grant mode hit ack req request", list, " ")
      for (i in list) steering[list[i]] = 1
    }
    function count(s, word,   n) {
      n = gsub("(^|[^A-Za-z0-9_$])" word "([^A-Za-z0-9_$]|$)", "", s)
      return n
    }
    {
      text = $0
      sub(/\/\/.*/, "", text)
      gsub(/^[ ]+|[ ]+$/, "", text)
      if (text ~ /^always_(ff|comb)/) { inside = 1; depth = 0 }
      opened = count(text, "begin") + count(text, "case") + count(text, "casez") + count(text, "casex")
      closed = count(text, "end") + count(text, "endcase")
      depth += opened - closed
      line_inside = inside
      if (inside && depth <= 0 && (opened || closed)) inside = 0
      if (text == "" || text ~ /\t|`|\$(display|error|fatal|info|warning|finish|stop)|assert|cover|localparam|parameter|typedef|import|rst_n/) next
      assigns = text ~ /^(assign )?[A-Za-z_][^=<>!;]*(<=|=) .*;$/
      decides = text ~ /^(end )?(else )?if \(.*\)( begin)?$/
      if (!assigns && !decides) next
      steers = 0
      words = text
      gsub(/[^A-Za-z0-9_]+/, " ", words)
      n = split(words, names, " ")
      for (i = 1; i <= n && !steers; i++) {
        if (names[i] ~ /_d$/) steers = 1
        parts = split(names[i], part, "_")
        for (j = 1; j <= parts; j++)
          if (part[j] in steering) steers = 1
      }
      class = (line_inside && (decides || steers)) ? "control" : "data"
      print FILENAME "\t" FNR "\t" class "\t" text
    }' "$@"
}

# FAULT OPERATORS
operators=(
  's/^((end )?(else )?if \()(.*)\)( begin)?$/\1!(\4))\5/'
  's/ == / != /'
  's/ != / == /'
  's/ && / || /'
  's/ \|\| / \&\& /'
  's/ & / | /'
  's/ \| / \& /'
  's/ \+ / - /'
  's/ - / + /'
  "s/1'b0/1'b1/"
  "s/1'b1/1'b0/"
  "s/'0([^0-9]|$)/'1\\1/"
  "s/'1([^0-9]|$)/'0\\1/"
  's/ && !?[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])?//'
  's/ \|\| !?[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])?//'
  's/ < / <= /'
  's/ > / >= /'
  's/ >= / > /'
  "s/^([^=]*[^=!<>])(<=|=) [^;]*;$/\\1\\2 '0;/"
)

# A rewrite that cannot change behaviour is no fault. Both lines are put in
# one form, with every zero written as 0 and double negations removed, and
# must still differ.
canonical() {
  sed -E "
    s/[A-Za-z_][A-Za-z0-9_:]*'\\(0\\)/0/g
    s/([0-9]+)?'[sS]?[bBoOdDhH]0[0_]*([^0-9A-Fa-fxXzZ_?]|$)/0\\2/g
    s/'0([^0-9]|$)/0\\1/g
    s/\\{[A-Za-z0-9_]+ *\\{0\\}\\}/0/g
    s/'\\{default: *0\\}/0/g
    s/!\\(!\\(([^()]*)\\)\\)/\\1/g
    s/!\\(!([A-Za-z_][A-Za-z0-9_.]*(\\[[^]]*\\])?)\\)/\\1/g
    s/!!//g
    s/~~//g
    s/ +/ /g"
}

mutate() {
  local text=$1 seed=$2 op new choices=()
  for op in "${operators[@]}"; do
    new=$(sed -E "$op" <<<"$text")
    [[ $(canonical <<<"$new") != "$(canonical <<<"$text")" ]] || continue
    choices+=("$new")
  done
  ((${#choices[@]})) || return 1
  printf '%s\n' "${choices[@]}" | shuf -n 1 --random-source=<(seeded "$seed")
}

# A fault must build with Verilator's default warnings, since the tests treat
# them as errors
scratch=$(mktemp -d)
trap 'rm -rf "$scratch"' EXIT
builds() {
  local file=$1 line=$2
  rm -rf "$scratch/rtl"
  cp -r rtl "$scratch/rtl"
  [[ -z ${3:-} ]] || NEW="$3" awk -v at="$line" 'FNR == at { match($0, /^[ ]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$file" >"$scratch/$file"
  verilator --lint-only --top-module "$(basename "$file" .sv)" -F "$scratch/rtl/tk_frontend.f" \
    $(ls dv/models/fake*.sv 2>/dev/null) >/dev/null 2>&1
}

# DRAW
[[ -f $table ]] || printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\n' >"$table"
short=0
# Ids are never reused, so the next one follows every id the table has held
next=$({
  cut -f1 "$table"
  git log -p --format= -- "$table" 2>/dev/null | grep -oE '^[-+]M[0-9]+' | cut -c2-
} | awk '/^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }')

while read -r unit share control test; do
  files=$(unit_files "$unit")
  [[ -n $files ]] || continue
  for class in control data; do
    want=$control
    [[ $class == data ]] && want=$((share - control))
    have=$(awk -F'\t' -v u="$unit" -v c="$class" '$2 == u && $5 == c' "$table" | wc -l)
    need=$((want - have))
    ((need > 0)) || continue

    # Lines already in the table are never drawn twice
    pool=$(candidates $files | awk -F'\t' -v c="$class" 'NR == FNR { used[$3 "\t" $6] = 1; next }
      $3 == c && !used[$1 "\t" $4]' "$table" -)
    [[ -n $pool ]] || { echo "draw: $unit has no $class line left" >&2; short=1; continue; }
    for file in $files; do
      builds "$file" 0 || { echo "draw: $file does not build" >&2; short=1; continue 2; }
    done

    drawn=0
    declare -A taken=()
    while IFS=$'\t' read -r file line _ text; do
      ((drawn < need)) || break
      [[ -z ${taken[$file:$text]:-} ]] || continue
      new=$(mutate "$text" "$unit:$file:$line") || continue
      builds "$file" "$line" "$new" || continue
      taken[$file:$text]=1
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' \
        "$next" "$unit" "$file" "$line" "$class" "$text" "$new" "$test" >>"$table"
      next=$((next + 1))
      drawn=$((drawn + 1))
    done < <(shuf --random-source=<(seeded "$unit:$class") <<<"$pool")
    ((drawn == need)) || { echo "draw: $unit has only $drawn of $need $class faults" >&2; short=1; }
  done
done <<<"$shares"
((!short))
