#!/usr/bin/env bash
# =============================================================================
# draw.sh
# Draws one-line RTL faults into the mutant table
# =============================================================================
#
# usage: dv/mutants/draw.sh COUNT [SEED]
#
# Half of the faults go on control lines and half on datapath lines of the
# units in rtl/ (wrappers excepted). Rows are only ever added to the table.
# UNITS limits the draw to some units (UNITS="jk_ad jk_ctx"), and RTL_DIR and
# TABLE name another source folder and table.

set -euo pipefail

if [ $# -lt 1 ] || ! [[ $1 =~ ^[0-9]+$ ]]; then
  echo "usage: $0 COUNT [SEED]" >&2
  exit 2
fi
count=$1
seed=${2:-jackstay}

cd "$(dirname "$0")/../.."
rtl_dir=${RTL_DIR:-rtl}
table=${TABLE:-dv/mutants/table.csv}
wrappers=" jk_ram_1r1w.v jk_fifo.v jk_clock_gate.v jk_sync.v "
operators=(negate_condition equal_to_not_equal swap_and_or change_constant plus_to_minus
  drop_term stuck_enable shift_comparison drop_negation)

for tool in shuf openssl; do
  command -v "$tool" > /dev/null || { echo "draw.sh: $tool is missing" >&2; exit 1; }
done
[ -f "$table" ] || { echo "draw.sh: no table $table" >&2; exit 1; }

# The same seed gives the same byte stream, so the same draw
random_source() {
  openssl enc -aes-256-ctr -pass "pass:$1" -nosalt -pbkdf2 -iter 1 < /dev/zero 2> /dev/null
}

# -----------------------------------------------------------------------------
# Line parts
# -----------------------------------------------------------------------------
# Sets head, expression, tail and the assigned name (target). Only the
# expression is ever changed: the condition of an if, or the right-hand side
# of an assignment.
split_code() {
  local code=$1
  target=""
  local if_line='^([[:space:]]*(end[[:space:]]+)?(else[[:space:]]+)?if[[:space:]]*\()(.*)(\)[[:space:]]*(begin)?[[:space:]]*)$'
  local assignment='^([^=<>!]*[^=<>![:space:]][[:space:]]*(<=|=)[[:space:]]*)([^=].*;)[[:space:]]*$'
  if [[ $code =~ $if_line ]]; then
    kind=condition
    head=${BASH_REMATCH[1]}
    expression=${BASH_REMATCH[4]}
    tail=${BASH_REMATCH[5]}
  elif [[ $code =~ $assignment ]]; then
    kind=assignment
    head=${BASH_REMATCH[1]}
    expression=${BASH_REMATCH[3]}
    tail=""
    local name='([A-Za-z_][A-Za-z0-9_]*)(\[[^]]*\])*[[:space:]]*(<=|=)[[:space:]]*$'
    [[ $head =~ $name ]] && target=${BASH_REMATCH[1]}
  else
    return 1
  fi
}

# -----------------------------------------------------------------------------
# Operators: each prints the changed expression or fails
# -----------------------------------------------------------------------------
negate_condition() {
  [ "$kind" = condition ] || return 1
  echo "!($1)"
}

equal_to_not_equal() {
  local result
  result=$(sed -E 's/([^=!<>])==([^=])/\1!=\2/' <<< "$1")
  [ "$result" != "$1" ] || result=$(sed -E 's/([^=!<>])!=([^=])/\1==\2/' <<< "$1")
  [ "$result" != "$1" ] && echo "$result"
}

swap_and_or() {
  local result
  result=$(sed -E 's/&&/||/' <<< "$1")
  [ "$result" != "$1" ] || result=$(sed -E 's/\|\|/\&\&/' <<< "$1")
  [ "$result" != "$1" ] && echo "$result"
}

change_constant() {
  local sized="^(.*[^0-9A-Za-z_])?([0-9]+)'([dhb])([0-9A-Fa-f_]+)(.*)$"
  local bare='^(.*[ (])([0-9]+)([ );].*)$'
  if [[ $1 =~ $sized ]]; then
    local before=${BASH_REMATCH[1]} width=${BASH_REMATCH[2]} base=${BASH_REMATCH[3]}
    local digits=${BASH_REMATCH[4]//_/} after=${BASH_REMATCH[5]} value next
    case $base in
      d) value=$((10#$digits)) ;;
      h) value=$((16#$digits)) ;;
      b) value=$((2#$digits)) ;;
    esac
    if [ "$base" = b ]; then
      next=$((value ^ 1))
    elif [ "$width" -lt 63 ] && [ $((value + 1)) -ge $((1 << width)) ]; then
      next=$((value - 1))
    else
      next=$((value + 1))
    fi
    case $base in
      d) digits=$next ;;
      h) digits=$(printf '%X' "$next") ;;
      b) digits=${digits:0:-1}$((1 - ${digits: -1})) ;;
    esac
    echo "${before}${width}'${base}${digits}${after}"
  elif [[ $1 =~ $bare ]]; then
    echo "${BASH_REMATCH[1]}$((BASH_REMATCH[2] + 1))${BASH_REMATCH[3]}"
  else
    return 1
  fi
}

plus_to_minus() {
  local result
  result=$(sed -E 's/ \+ / - /' <<< "$1")
  [ "$result" != "$1" ] || result=$(sed -E 's/ - / + /' <<< "$1")
  [ "$result" != "$1" ] && echo "$result"
}

drop_term() {
  local last_term='^(.*[^[:space:]])[[:space:]]+[-+|^][[:space:]]+[A-Za-z0-9_'"'"'.]+(\[[^]]*\])?[[:space:]]*;$'
  [ "$kind" = assignment ] || return 1
  [[ $1 =~ $last_term ]] || return 1
  echo "${BASH_REMATCH[1]};"
}

stuck_enable() {
  [ "$kind" = assignment ] || return 1
  [[ ${target,,} =~ (valid|ready|enable) ]] || return 1
  if [ "$1" = "1'b0;" ]; then echo "1'b1;"; else echo "1'b0;"; fi
}

shift_comparison() {
  local result
  result=$(sed -E 's/([^<>=!])(<|>)=([^=])/\1\2\3/' <<< "$1")
  [ "$result" != "$1" ] || result=$(sed -E 's/([^<>=!-])(<|>)([^<>=])/\1\2=\3/' <<< "$1")
  [ "$result" != "$1" ] && echo "$result"
}

drop_negation() {
  local result
  result=$(sed -E 's/!([^=])/\1/' <<< "$1")
  [ "$result" != "$1" ] || result=$(sed -E 's/~([^&|^])/\1/' <<< "$1")
  [ "$result" != "$1" ] && echo "$result"
}

# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------
constant_only="^(([0-9]+)?'[bdh]?[0-9A-Fa-f_]+|\{.*\{1'b[01]\}\}|[A-Z][A-Z0-9_]*|\`[A-Z][A-Z0-9_]*);$"
skip_words='^[[:space:]]*(module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam|parameter|function|endfunction|task|endtask|generate|endgenerate|always|initial|default|`)'

units=()
for file in "$rtl_dir"/jk_*.v; do
  [ -f "$file" ] || continue
  [[ $wrappers == *" $(basename "$file") "* ]] && continue
  if [ -n "${UNITS:-}" ] && [[ " $UNITS " != *" $(basename "$file" .v) "* ]]; then
    continue
  fi
  units+=("$file")
done
if [ ${#units[@]} -eq 0 ]; then
  echo "draw.sh: no units in $rtl_dir" >&2
  exit 1
fi

# Lines "class<TAB>file<TAB>line" of every line that some operator can change
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for file in "${units[@]}"; do
  number=0
  while IFS= read -r text || [ -n "$text" ]; do
    number=$((number + 1))
    code=${text%%//*}
    [[ $code =~ [^[:space:]] ]] || continue
    [[ $code =~ $skip_words ]] && continue
    split_code "$code" || continue
    # A fault on the reset breaks every test at once, so it tells nothing
    [[ $code =~ rst_n ]] && continue
    if [[ $code =~ (^|[^A-Za-z0-9_])(if|case|casez)([^A-Za-z0-9_]|$) ]] || [[ ${code,,} =~ (state|valid|ready|enable) ]]; then
      class=control
    else
      class=datapath
      # Constant loads of data registers are mostly reset values nobody reads
      [[ $head =~ \<=[[:space:]]*$ && $expression =~ $constant_only ]] && continue
    fi
    printf '%s\t%s\t%s\n' "$class" "$file" "$number" >> "$candidates"
  done < "$file"
done

# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
csv_field() {
  local text=${1//\"/\"\"}
  printf '"%s"' "$text"
}

last_id=$(grep -v '^#' "$table" | tail -n +2 | cut -d, -f1 | sed 's/^M//' | sort -n | tail -1)
next_id=$((10#${last_id:-0} + 1))
taken=$(grep -v '^#' "$table" | tail -n +2 | cut -d, -f3,4 || true)

want_control=$((count / 2))
want_datapath=$((count - want_control))
drawn_control=0
drawn_datapath=0

while IFS=$'\t' read -r class file number; do
  if [ "$class" = control ] && [ $drawn_control -ge $want_control ]; then continue; fi
  if [ "$class" = datapath ] && [ $drawn_datapath -ge $want_datapath ]; then continue; fi
  grep -qxF "$file,$number" <<< "$taken" && continue

  text=$(sed -n "${number}p" "$file")
  code=${text%%//*}
  comment=${text:${#code}}
  split_code "$code" || continue

  applicable=()
  for operator in "${operators[@]}"; do
    if changed=$($operator "$expression") && [ -n "$changed" ] && [ "$changed" != "$expression" ]; then
      applicable+=("$operator")
    fi
  done
  [ ${#applicable[@]} -gt 0 ] || continue
  operator=$(printf '%s\n' "${applicable[@]}" |
    shuf -n 1 --random-source=<(random_source "$seed:$file:$number"))
  changed=$($operator "$expression")

  old_text=$(sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//' <<< "$text")
  new_text=$(sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//' <<< "$head$changed$tail$comment")
  id=$(printf 'M%03d' "$next_id")
  unit=$(basename "$file" .v)
  row="$id,$unit,$file,$number,$operator,$(csv_field "$old_text"),$(csv_field "$new_text"),,drawn"
  echo "$row" >> "$table"
  echo "$row"
  next_id=$((next_id + 1))
  if [ "$class" = control ]; then
    drawn_control=$((drawn_control + 1))
  else
    drawn_datapath=$((drawn_datapath + 1))
  fi
  [ $((drawn_control + drawn_datapath)) -ge "$count" ] && break
done < <(shuf --random-source=<(random_source "$seed") "$candidates")

echo "drew $drawn_control control and $drawn_datapath datapath faults into $table"
if [ $((drawn_control + drawn_datapath)) -lt "$count" ]; then
  echo "draw.sh: only $((drawn_control + drawn_datapath)) of $count lines could take a fault" >&2
  exit 1
fi
