#!/usr/bin/env bash
# Draws mutant lines for the named units and appends them to the mutant table.
# Usage: draw.sh COUNT_CONTROL COUNT_DATA UNIT...
# Each row: id, unit, file, line, class, operator, old text, new text, test.
# Rows are only ever added; the table is committed before any mutant runs.
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
n_control=$1
n_data=$2
shift 2

control_words='valid|ready|state|ptr|count|full|empty|stall|flush|fire|busy|wait|hit|miss|stale|pending|req|grant|sel|en\b'
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT

# CANDIDATE LINES
# Logic lines only: assignments and conditions, outside comments, declarations
# and the assertion section.
for unit in "$@"; do
  for file in rtl/"$unit"/*.sv; do
    awk -v file="$file" -v unit="$unit" '
      /ASSERTIONS/ { stop = 1 }
      stop { next }
      /^[[:space:]]*\/\// { next }
      /(^|[^a-z_])for[[:space:]]*\(|genvar/ { next }
      /^[[:space:]]*(logic|input|output|localparam|parameter|typedef|import|module|endmodule|function|endfunction|wire|int)\b/ { next }
      /(<=|=|\?|==|!=|&&|\|\||<|>)/ && /;|\)[[:space:]]*begin|\?/ {
        printf "%s\t%s\t%d\t%s\n", unit, file, NR, $0
      }' "$file"
  done
done > "$candidates"

# OPERATORS
# Tried in this order; the first that applies to the drawn line is used.
mutate() {
  local text=$1
  local -a from=('==' '!=' '&&' '||' '<=' '>=' ' < ' ' > ' ' + ' ' - ' "1'b1" "1'b0" ' & ' ' | ' '!' '~')
  local -a to=('!=' '==' '||' '&&' '<' '>' ' <= ' ' >= ' ' - ' ' + ' "1'b0" "1'b1" ' | ' ' & ' '' '')
  local i
  for i in "${!from[@]}"; do
    local f=${from[$i]}
    # A non-blocking assignment keeps its arrow; only comparisons mutate.
    if [ "$f" = '<=' ]; then
      local rhs=${text#*<=}
      case "$rhs" in
        *'<='*) ;;
        *) continue ;;
      esac
      local lhs=${text%%<=*}
      echo "le-to-lt"$'\t'"${lhs}<=${rhs/<=/<}"
      return 0
    fi
    if [[ "$text" == *"$f"* ]]; then
      echo "${f// /}-to-${to[$i]// /}"$'\t'"${text/"$f"/"${to[$i]}"}"
      return 0
    fi
  done
  return 1
}

# Ids are never reused, so a row that left the table keeps its number.
next_id=$(( $(grep -o '^M[0-9]*' "$table" 2>/dev/null | tr -d M | sort -n | tail -1 | sed 's/^0*//') + 1 ))
[ -f "$table" ] || printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n' > "$table"

draw_class() {
  local class=$1 count=$2 picked=0
  local pattern
  if [ "$class" = control ]; then
    pattern=$(grep -P "\t.*($control_words)" "$candidates" || true)
  else
    pattern=$(grep -vP "\t.*($control_words)" "$candidates" || true)
  fi
  while IFS=$'\t' read -r unit file line text; do
    [ "$picked" -lt "$count" ] || break
    grep -qP "\t$file\t$line\t" "$table" && continue
    local result
    result=$(mutate "$text") || continue
    local operator=${result%%$'\t'*}
    local new=${result#*$'\t'}
    # The unit's first listed test is the one that must catch the mutant.
    local test
    test=$(awk '$1 == "test" { print $2; exit }' "dv/unit/$unit/unit.cfg")
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$class" \
      "$operator" "$text" "$new" "unit-$unit:$test" >> "$table"
    next_id=$((next_id + 1))
    picked=$((picked + 1))
  done < <(printf '%s\n' "$pattern" | shuf)
}

draw_class control "$n_control"
draw_class data "$n_data"
