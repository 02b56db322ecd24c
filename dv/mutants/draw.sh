#!/usr/bin/env bash
# Draws mutant lines with shuf and appends them to mutants.tsv.
# Usage: draw.sh COUNT KIND FILE:TEST [FILE:TEST ...]   (KIND is control or data)
set -euo pipefail
cd "$(dirname "$0")/../.."

count=$1
kind=$2
shift 2
table=dv/mutants/mutants.tsv
control_re='valid|ready|state|enable|count|pointer|pop|push|grant|full|empty|pending|busy|idle|commit|lock|hold|stall|last|armed|_we|write|select'

# Fault operators, tried in a random order per line: pattern and replacement
operators=(
  $' == \t != '
  $' != \t == '
  $' && \t || '
  $' || \t && '
  $' < \t >= '
  $' >= \t < '
  $' > \t <= '
  $' + \t - '
  $' - \t + '
  $' & \t | '
  $' | \t & '
  $'1\'b1\t1\'b0'
  $'1\'b0\t1\'b1'
  $'!(\t('
  $'~(\t('
)

candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for pair in "$@"; do
  file=${pair%%:*}
  test=${pair#*:}
  awk -v file="$file" -v test="$test" -v re="$control_re" -v kind="$kind" '
    /^[[:space:]]*\/\// { next }
    /^[[:space:]]*(input|output|logic|localparam|parameter|typedef|import|module|endmodule|function|endfunction|assert|cover|property|`)/ { next }
    {
      is_control = ($0 ~ re) ? "control" : "data"
      if (is_control == kind) print file "\t" NR "\t" test "\t" kind
    }' "$file" >> "$candidates"
done

[ -f "$table" ] || printf '# Deliberate test bugs (mutants). Each row is applied to a copy of the RTL, never to the product.\n# id\tfile\tline\tkind\told\tnew\ttest\n' > "$table"
# Ids are never reused, so a row that left the table keeps its number
last_id=$(grep -v '^#' "$table" | cut -f1 | tr -d 'M' | sort -n | tail -n 1)
next_id=$(( 10#${last_id:-0} + 1 ))
drawn=0
while IFS=$'\t' read -r file line test kind_of_line; do
  [ "$drawn" -lt "$count" ] || break
  text=$(sed -n "${line}p" "$file")
  while IFS= read -r operator; do
    old=${operator%%$'\t'*}
    new=${operator#*$'\t'}
    if [[ "$text" == *"$old"* ]]; then
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$kind_of_line" "$old" "$new" "$test" >> "$table"
      next_id=$((next_id + 1))
      drawn=$((drawn + 1))
      break
    fi
  done < <(printf '%s\n' "${operators[@]}" | shuf)
done < <(shuf "$candidates")
echo "drew $drawn of $count $kind lines"
