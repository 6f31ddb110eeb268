#!/usr/bin/env bash
# usage: draw.sh UNIT COUNT_CONTROL COUNT_DATA
# appends COUNT_CONTROL control-logic and COUNT_DATA other mutants of UNIT to mutants.tsv
set -euo pipefail
cd "$(dirname "$0")/../.."
unit=$1
control=$2
data=$3
table=dv/mutants/mutants.tsv
seed_text=jurmala-fh-mutant-draw

[ -f "$table" ] || printf 'id\tunit\tfile\tline\told\tnew\ttest\n' >"$table"

# candidate lines hold an operator of the fixed list, outside comments and declarations
candidates() {
  grep -nE '(==|!=|&&|\|\||<=|>=| \+ | - |!|~|1'"'"'b[01])' rtl/jfh_${unit}.sv rtl/jfh_${unit}_*.sv 2>/dev/null |
    grep -vE '^[^:]+:[0-9]+:\s*(//|localparam|parameter|typedef|input|output|logic|import|assert|assume|cover)' |
    grep -vE ' <= .*;\s*$|^[^:]+:[0-9]+:\s*[a-z_]+\[?.*\]?\s*<=' || true
}

pick() {
  local class=$1 count=$2
  local pattern='(if|case|valid|ready|state|lock|enable|grant|start|last|end|busy|pending)'
  local lines
  if [ "$class" = control ]; then
    lines=$(candidates | grep -E "$pattern")
  else
    lines=$(candidates | grep -vE "$pattern")
  fi
  printf '%s\n' "$lines" | grep -v '^$' | shuf -n "$count" --random-source=<(yes "$seed_text")
}

mutate() {
  local text=$1
  local rules=(
    's/==/!=/' 's/!=/==/' 's/&&/||/' 's/||/\&\&/' 's/ >= / < /' 's/ <= / > /'
    's/ + / - /' 's/ - / + /' "s/1'b1/1'b0/" "s/1'b0/1'b1/" 's/!\([a-z_(]\)/\1/' 's/~\([a-z_(]\)/\1/'
  )
  local rule new
  for rule in "${rules[@]}"; do
    new=$(printf '%s' "$text" | sed "$rule")
    if [ "$new" != "$text" ]; then
      printf '%s' "$new"
      return 0
    fi
  done
  return 1
}

# ids continue after the highest one, since rows whose line is gone leave the table
next_id=$(($(cut -f1 "$table" | grep -o '[0-9]*' | sort -n | tail -1) + 1))
for class in control data; do
  count=$control
  [ "$class" = data ] && count=$data
  while IFS= read -r hit; do
    [ -n "$hit" ] || continue
    file=${hit%%:*}
    rest=${hit#*:}
    line=${rest%%:*}
    old=${rest#*:}
    new=$(mutate "$old") || continue
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$old" "$new" "-" >>"$table"
    next_id=$((next_id + 1))
  done < <(pick "$class" "$count")
done
