#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: draw.sh [-s SEED] [-c COMMIT] [-x REGEX] COUNT rtl/FILE[=TEST]..." >&2
  echo "The test of a file defaults to its unit's name. With -c, only lines added or" >&2
  echo "changed since COMMIT are drawn. With -x, lines whose text matches the extended" >&2
  echo "regular expression are left out." >&2
  exit 1
}

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/table.tsv

seed=
since=
exclude=
while getopts s:c:x: option; do
  case $option in
    s) seed=$OPTARG ;;
    c) since=$OPTARG ;;
    x) exclude=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[ $# -ge 2 ] || usage
count=$1
shift

# A fixed byte stream per word, so that every draw can be repeated
stream() {
  openssl enc -aes-256-ctr -md sha256 -nosalt -pass pass:"$1" < /dev/zero 2> /dev/null
}

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs. Each row is applied only to a copy of rtl/ under build/mutants/, never to the design."
    echo "# Rows are only appended. A row leaves only when it does not build or its line is gone."
    printf '# id\tfile\tline\told\tnew\ttest\tunit\twaiver\n'
  } > "$table"
fi

next=$(awk -F '\t' '!/^#/ && NF { n = substr($1, 2) + 0; if (n > last) last = n } END { print last + 1 }' "$table")
: "${seed:=$next}"

files=()
tests=()
for word in "$@"; do
  file=${word%%=*}
  case $file in
    rtl/*.sv) ;;
    *) echo "draw.sh: $file is not an RTL file under rtl/" >&2 && exit 1 ;;
  esac
  unit=${file##*/}
  unit=${unit%.sv}
  unit=${unit#bfa_}
  files+=("$file")
  if [ "$word" = "$file" ]; then tests+=("$unit"); else tests+=("${word#*=}"); fi
done

# CANDIDATE LINES
# Left out: comments, declarations, loop headers, reset tests, system calls and
# the assertion section. A line is control logic if it holds if, case, ?, a
# comparison, && or || or !, or assigns a signal whose name holds state, valid,
# ready or grant. Every other line with an operator below is data logic.
library='
function trim(s) { sub(/^[ \t]+/, "", s); sub(/[ \t]+$/, "", s); return s }

function split_comment(text,    at) {
  at = index(text, "//")
  code = at ? substr(text, 1, at - 1) : text
  comment = at ? substr(text, at) : ""
}

# Fixed operator list: name, text found, text put in its place
BEGIN {
  n = split("eq ne lt gt ge and or land lor add sub bit0 bit1 fill0", names, " ")
  split(" == ; != ; < ; > ; >= ; & ; | ; && ; || ; + ; - ;1\047b0;1\047b1;\0470", finds, ";")
  split(" != ; == ; <= ; >= ; > ; | ; & ; || ; && ; - ; + ;1\047b1;1\047b0;\0471", puts, ";")
}

function find_not(s, mark,    i, c) {
  for (i = 1; i <= length(s); i++) {
    if (substr(s, i, 1) != mark) continue
    c = substr(s, i + 1, 1)
    if (mark == "!" && c != "=") return i
    if (mark == "~" && c !~ /[&|^]/) return i
  }
  return 0
}

function find_if(s,    at) {
  at = match(s, /(^|[^A-Za-z0-9_])if \(/)
  if (!at) return 0
  return at + RLENGTH - 1
}

function close_paren(s, open,    i, depth, c) {
  depth = 0
  for (i = open; i <= length(s); i++) {
    c = substr(s, i, 1)
    if (c == "(") depth++
    else if (c == ")" && --depth == 0) return i
  }
  return 0
}

function operators(s,    i, list) {
  list = ""
  for (i = 1; i <= n; i++) if (index(s, finds[i])) list = list "," names[i]
  if (find_if(s)) list = list ",if"
  if (find_not(s, "~")) list = list ",tilde"
  if (find_not(s, "!")) list = list ",bang"
  return substr(list, 2)
}

function mutate(s, op,    i, at, open, shut) {
  for (i = 1; i <= n; i++) {
    if (names[i] != op) continue
    at = index(s, finds[i])
    return substr(s, 1, at - 1) puts[i] substr(s, at + length(finds[i]))
  }
  if (op == "if") {
    open = find_if(s)
    shut = close_paren(s, open)
    return substr(s, 1, open) "!(" substr(s, open + 1, shut - open - 1) ")" substr(s, shut)
  }
  at = find_not(s, op == "tilde" ? "~" : "!")
  return substr(s, 1, at - 1) substr(s, at + 1)
}
'

candidates=$(awk -F '\t' "$library"'
  FILENAME == table { if (!/^#/ && NF) done[$2 "\t" $4] = 1; next }
  FNR == 1 { guard = 0; depth = 0; block = 0 }
  {
    text = trim($0)
    split_comment(text)
    code = trim(code)
    if (block) { if (index(text, "*/")) block = 0; next }
    if (index(code, "/*")) { block = !index(code, "*/"); next }
    if (code ~ /^`ifndef[ \t]+SYNTHESIS/) { guard = 1; depth = 0; next }
    if (guard) {
      if (code ~ /^`if/) depth++
      else if (code ~ /^`endif/ && depth-- == 0) guard = 0
      next
    }
    if (code == "" || index($0, "\t") || done[FILENAME "\t" text]) next
    if (code ~ /^(module|endmodule|parameter|localparam|input|output|inout|logic|wire|reg|typedef|import|package|for|genvar|assert|assume|cover|function|task|`)/) next
    if (code ~ /rst_n|\$[a-z]/) next
    ops = operators(code)
    if (ops == "") next
    control = code ~ /(^|[^A-Za-z0-9_])(if|case|casez|unique)[ (]/ || index(code, " ? ") ||
      code ~ / (==|!=|<|>|>=|&&|\|\|) / || find_not(code, "!") ||
      code ~ /^(assign +)?[A-Za-z0-9_.]*(state|valid|ready|grant)[A-Za-z0-9_.\[\]]* *<?= /
    print FILENAME "\t" FNR "\t" (control ? "control" : "data") "\t" ops "\t" text
  }
' table="$table" "$table" "${files[@]}")

# Lines added or changed since the given commit, as "file<TAB>line"
if [ -n "$since" ]; then
  changed=$(for file in "${files[@]}"; do
    git diff -U0 "$since" -- "$file" | awk -v file="$file" '
      /^@@/ {
        split($3, range, ",")
        first = substr(range[1], 2) + 0
        count = (2 in range) ? range[2] + 0 : 1
        for (i = 0; i < count; i++) print file "\t" first + i
      }
    '
  done)
  candidates=$(awk -F '\t' 'NR == FNR { keep[$1 "\t" $2] = 1; next } keep[$1 "\t" $2]' \
    <(printf '%s\n' "$changed") <(printf '%s\n' "$candidates"))
fi

if [ -n "$exclude" ]; then
  candidates=$(awk -F '\t' -v pattern="$exclude" '$5 !~ pattern' <<< "$candidates")
fi

# DRAW
want_control=$(((count + 1) / 2))
control=$(awk -F '\t' '$3 == "control"' <<< "$candidates")
data=$(awk -F '\t' '$3 == "data"' <<< "$candidates")
have_control=$(grep -c . <<< "$control" || true)
have_data=$(grep -c . <<< "$data" || true)
[ "$have_data" -lt $((count - want_control)) ] && want_control=$((count - have_data))
[ "$have_control" -lt "$want_control" ] && want_control=$have_control
want_data=$((count - want_control))
[ "$have_data" -lt "$want_data" ] && want_data=$have_data

drawn=$(
  if [ "$want_control" -gt 0 ]; then
    shuf -n "$want_control" --random-source=<(stream "$seed control") <<< "$control"
  fi
  if [ "$want_data" -gt 0 ]; then
    shuf -n "$want_data" --random-source=<(stream "$seed data") <<< "$data"
  fi
)
drawn=$(sort -t $'\t' -k1,1 -k2,2n <<< "$drawn")
if [ -z "$drawn" ]; then
  echo "draw.sh: no candidate lines" >&2
  exit 1
fi

# ROWS
while IFS=$'\t' read -r file line class ops text; do
  op=$(tr , '\n' <<< "$ops" | shuf -n 1 --random-source=<(stream "$seed $file $line"))
  for i in "${!files[@]}"; do
    [ "${files[$i]}" = "$file" ] && check=${tests[$i]}
  done
  unit=${file##*/}
  unit=${unit%.sv}
  printf 'm%03d\t%s\t%s\t%s\n' "$next" "$file" "$line" "$text" | awk -F '\t' "$library"'
    {
      split_comment($4)
      printf "%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n", $1, $2, $3, $4, trim(mutate(code, op) comment), check, unit
    }
  ' op="$op" check="$check" unit="${unit#bfa_}" | tee -a "$table"
  next=$((next + 1))
done <<< "$drawn"
