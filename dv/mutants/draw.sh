#!/usr/bin/env bash
# Draw one unit's share of mutant lines and append them to the table: draw.sh UNIT. A row whose
# line is gone is replaced by a later draw of its unit and kind: draw.sh UNIT KIND COUNT.
set -eu -o pipefail
cd "$(dirname "$0")/../.."
unit=$1
table=dv/mutants/mutants.tsv
row=$(grep -E "^$unit[[:space:]]" dv/mutants/units.txt) || { echo "unknown unit $unit" >&2; exit 1; }
read -r _ share test files <<<"$(echo "$row" | awk '{printf "%s %s %s ", $1, $2, $3; for (i = 4; i <= NF; i++) printf "%s ", $i}')"
[ -f "$table" ] || printf 'id\tunit\tkind\tfile\tline\told\tnew\ttest\n' >"$table"
replace_kind=${2:-}
replace_count=${3:-0}
if [ -z "$replace_kind" ] && grep -qP "^[0-9]+\t$unit\t" "$table"; then
  echo "unit $unit already drawn" >&2
  exit 1
fi

# Candidate lines: statements inside the logic, before the assertion section. A file given as
# FILE@COMMIT offers only the lines added or changed since that commit.
candidates=$(mktemp)
for spec in $files; do
  f=${spec%%@*}
  [ -f "$f" ] || { echo "missing $f" >&2; exit 1; }
  since=""
  restrict=0
  if [ "$spec" != "$f" ]; then
    restrict=1
    since=$(git diff -U0 "${spec#*@}" -- "$f" | awk '
      /^@@/ {
        split($3, range, ",")
        first = substr(range[1], 2) + 0
        count = (2 in range) ? range[2] + 0 : 1
        for (i = 0; i < count; i++) printf "%d ", first + i
      }') || { echo "no diff of $f since ${spec#*@}" >&2; exit 1; }
  fi
  awk -v file="$f" -v since="$since" -v restrict="$restrict" '
    BEGIN { n = split(since, list, " "); for (i = 1; i <= n; i++) allowed[list[i]] = 1 }
    /\/\/ ASSERTIONS/ { stop = 1 }
    stop { next }
    restrict && !(NR in allowed) { next }
    /^[[:space:]]*(\/\/|$)/ { next }
    /^[[:space:]]*(module|endmodule|import|parameter|localparam|input|output|logic|typedef|function|endfunction|task|endtask|begin|end|else|endcase|default|genvar|`)/ { next }
    /(assert|assume|cover|property|genvar|\$(display|error|fatal|warning))/ { next }
    /(==|!=|&&|\|\||<|>|\+|-|~|!|&|\||\^|1'\''b[01])/ {
      kind = ($0 ~ /(if \(|case|state|valid|ready|_en\b|busy|done|credit|stall|start|abort|count|==|!=|<|>)/) ? "control" : "data"
      printf "%s\t%d\t%s\n", kind, NR, file
    }' "$f" >>"$candidates"
done

# Half of every two units' shares are control lines
ncontrol=$(((share + 1) / 2))
case "$unit" in access | addr_gen | collar | bira | online | scrub_engine) ncontrol=$((share - share / 2)) ;; *) ncontrol=$((share / 2)) ;; esac
ndata=$((share - ncontrol))
seed_stream() { yes "algedi-mbist-$unit"; }
if [ -n "$replace_kind" ]; then
  case "$replace_kind" in
    control) ncontrol=$replace_count ndata=0 ;;
    data) ncontrol=0 ndata=$replace_count ;;
    *) echo "kind must be control or data" >&2; exit 1 ;;
  esac
  drawn=$(grep -cP "^[0-9]+\t$unit\t" "$table" || true)
  seed_stream() { yes "algedi-mbist-$unit-$drawn"; }
fi

# Fixed operator list, tried in order from a start drawn from the file and line
ops=(' == / != ' ' != / == ' ' && / || ' ' || / && ' ' < / <= ' ' > / >= ' "1'b1/1'b0" "1'b0/1'b1" ' + / - ' ' - / + ' ' & / | ' ' | / & ' ' ^ / & ' '(!/(' '(~/(' ' = !/ = ' ' = ~/ = ')
mutate() {
  local file=$1 line=$2 old start k op from to
  old=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')
  start=$(printf '%s' "$file:$line" | cksum | awk '{print $1}')
  for k in $(seq 0 $((${#ops[@]} - 1))); do
    op=${ops[$(((start + k) % ${#ops[@]}))]}
    from=${op%%/*}
    to=${op#*/}
    if [[ "$old" == *"$from"* ]]; then
      printf '%s\t%s\n' "$old" "${old/"$from"/"$to"}"
      return 0
    fi
  done
  return 1
}

# Walk each kind's shuffled lines and keep the first ones an operator applies to
next_id=$(($(awk -F'\t' 'NR > 1 { if ($1 > m) m = $1 } END { print m + 0 }' "$table") + 1))
for pick in "control $ncontrol" "data $ndata"; do
  read -r kind want <<<"$pick"
  taken=0
  while IFS=$'\t' read -r _ line file; do
    [ "$taken" -lt "$want" ] || break
    if awk -F'\t' -v f="$file" -v l="$line" 'NR > 1 && $4 == f && $5 == l { found = 1 } END { exit !found }' "$table"; then
      continue
    fi
    pair=$(mutate "$file" "$line") || continue
    case "$file" in
      rtl/hub/amb_fail_fifo.sv) row_test=unit:fifo ;;
      rtl/hub/amb_online.sv) row_test=unit:online ;;
      *) row_test=$test ;;
    esac
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$kind" "$file" "$line" "$pair" "$row_test" >>"$table"
    next_id=$((next_id + 1))
    taken=$((taken + 1))
  done < <(grep -P "^$kind\t" "$candidates" | shuf --random-source=<(seed_stream) || true)
done
rm -f "$candidates"
grep -P "^[0-9]+\t$unit\t" "$table"
