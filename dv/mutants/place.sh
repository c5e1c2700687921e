# Where a row's text stood among the lines of the same text when it was
# drawn, as the place and the count of those lines, read from the file as of
# the change that added the row
drawn_place() {
  local id=$1 file=$2 line=$3 old=$4 commit
  commit=$(git -C "$root" log --reverse --format=%H -S"$id	" -- dv/mutants/mutants.tsv 2>/dev/null | head -1)
  if [[ -z $commit ]] || ! git -C "$root" cat-file -e "$commit:$file" 2>/dev/null; then
    echo "0 0"
    return
  fi
  git -C "$root" show "$commit:$file" | OLD="$old" awk -v want="$line" '
    { text = $0; gsub(/^[ ]+|[ ]+$/, "", text) }
    text == ENVIRON["OLD"] { count++; if (FNR == want) place = count }
    END { print place + 0, count + 0 }'
}

# The line is found by its text. When the file holds as many lines of that
# text as it did at the draw, the one in the drawn place is taken, and
# otherwise the one nearest the drawn line number. Nearness alone picks the
# wrong twin once the code above both has grown.
locate() {
  [[ -f $1 ]] || { echo 0; return; }
  OLD="$2" awk -v want="$3" -v place="${4:-0}" -v drawn="${5:-0}" '
    { text = $0; gsub(/^[ ]+|[ ]+$/, "", text) }
    text == ENVIRON["OLD"] {
      count++
      at[count] = FNR
      d = FNR - want; if (d < 0) d = -d
      if (!best || d < bestd) { best = FNR; bestd = d }
    }
    END { print (place > 0 && count == drawn) ? at[place] : best + 0 }' "$1"
}
