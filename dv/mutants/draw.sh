#!/usr/bin/env bash
# Draw mutant lines from the unit RTL and append them to mutants.tsv.
# Usage: dv/mutants/draw.sh COUNT SEED [FILE ...]
# Half the draw comes from control lines and half from datapath lines.
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:?count}
seed=${2:?seed}
shift 2
files=("$@")
[ ${#files[@]} -gt 0 ] || files=(rtl/units/*.v)
table=dv/mutants/mutants.tsv
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# CANDIDATE LINES
# Statements only: declarations, port connections, comments, includes, loop
# headers, generate conditions, resets and constant fills are left out, and so
# is every line a mutant already uses.
for file in "${files[@]}"; do
  awk -v file="$file" '
    /^[ \t]*\/\// { next }
    /^[ \t]*(input|output|wire|reg|integer|localparam|parameter|genvar|`)/ { next }
    /^[ \t]*\./ { next }
    /^[ \t]*for[ \t]*\(/ || /rst_ni/ || /: g_/ || /\{1'\''b[01]\}\}/ { next }
    /<=[ \t]*[0-9]+'\''[bdh][0-9a-fA-F_]+;/ { next }
    /(==|!=|&&|\|\||>=| \+ | - |1'\''b[01]|~|![^=]| & | \| | \^ )/ { print file "\t" NR "\t" $0 }
  ' "$file"
done > "$work/all"

if [ -f "$table" ]; then
  tail -n +2 "$table" | cut -f3,4 > "$work/used"
  grep -v -F -f <(sed 's/$/\t/' "$work/used") "$work/all" > "$work/free" || true
else
  printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n' > "$table"
  cp "$work/all" "$work/free"
fi

# A lock is a word of its own or after an underscore, so block and clock
# lines stay datapath.
control='(valid|state|count|ptr|(\b|_)lock|mask|armed|pending|run|resync|first|last|ready|done|busy|commit|bank|phase|seq|good|loaded|drop|active|pop|push|start|sel|keep|_ok)'
grep -E -i "^[^	]*	[0-9]+	.*$control" "$work/free" > "$work/control" || true
grep -v -E -i "^[^	]*	[0-9]+	.*$control" "$work/free" > "$work/data" || true

# A keyed stream makes the draw repeatable for a given seed.
random_source() { openssl enc -aes-256-ctr -pass "pass:$seed" -nosalt -pbkdf2 </dev/zero 2>/dev/null; }
# Each class is shuffled whole, and its lines are taken in that order until
# its share is filled, so a line that no operator fits gives way to the next.
half=$((count / 2))
{
  shuf --random-source=<(random_source) "$work/control" | sed 's/^/control\t/'
  shuf --random-source=<(random_source) "$work/data" | sed 's/^/data\t/'
} > "$work/drawn"

# OPERATORS
# The first operator of this fixed list that matches the line is applied to
# its first match.
# Ids continue from the highest one, since rows may have left the table.
next_id=$(($(tail -n +2 "$table" | cut -f1 | tr -d m | sed 's/^0*//' | sort -n | tail -n 1) + 1))
taken_control=0
taken_data=0
while IFS=$'\t' read -r class file line text; do
  if [ "$class" = control ]; then
    [ "$taken_control" -lt "$half" ] || continue
  else
    [ "$taken_data" -lt "$((count - half))" ] || continue
  fi
  new=$(python3 - "$text" <<'PY'
import re, sys
text = sys.argv[1]
ops = [("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"), (">=", ">"),
       (" + ", " - "), (" - ", " + "), ("1'b1", "1'b0"), ("1'b0", "1'b1"),
       (" & ", " | "), (" | ", " & "), (" ^ ", " & ")]
for old, new in ops:
    if old in text:
        print(f"{old}\t{text.replace(old, new, 1)}")
        sys.exit(0)
match = re.search(r"~|!(?!=)", text)
if match:
    print(f"{match.group(0)}\t{text[:match.start()]}{text[match.end():]}")
PY
)
  [ -n "$new" ] || continue
  operator=${new%%$'\t'*}
  mutated=${new#*$'\t'}
  unit=$(basename "$file" .v | sed -E 's/^amu_([a-z]+).*/\1/')
  case $unit in
    srt | jet | lnk | cfg | sum) test="$unit" ;;
    *) test="top" ;;
  esac
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$class" \
    "$operator" "$text" "$mutated" "$test" >> "$table"
  next_id=$((next_id + 1))
  if [ "$class" = control ]; then
    taken_control=$((taken_control + 1))
  else
    taken_data=$((taken_data + 1))
  fi
done < "$work/drawn"
echo "draw: $(($(tail -n +2 "$table" | wc -l))) rows in $table"
