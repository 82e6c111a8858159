#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
table=dv/mutants/table.tsv
work=build/mutants

all=1
units=
ids=
while getopts u:i: option; do
  case $option in
    u) all=0 units=$OPTARG ;;
    i) all=0 ids=$OPTARG ;;
    *)
      echo "usage: run.sh [-u 'UNIT...'] [-i 'ID...'], where neither runs every row" >&2
      exit 1
      ;;
  esac
done

rows=
if [ -f "$table" ]; then
  rows=$(awk -F '\t' -v all=$all -v units=" $units " -v ids=" $ids " '
    /^#/ || !NF { next }
    all || index(units, " " $7 " ") || index(ids, " " $1 " ")
  ' "$table")
elif [ $all = 1 ] || [ -n "${units// /}${ids// /}" ]; then
  echo "no mutant table $table" >&2
  exit 1
fi

# BASELINES
# Each test must pass on the unchanged design first, or its kills mean nothing.
# Its run time, five times over, bounds each mutant's run.
rm -rf "$work"
mkdir -p "$work"
broken=0
for check in $(awk -F '\t' 'NF { print $6 }' <<< "$rows" | sort -u); do
  start=$SECONDS
  if ! dv/run_test.sh -o "$work/baseline/$check" sim "$check"; then
    echo "baseline $check fails, so its rows were not run"
    broken=1
    continue
  fi
  limit=$((5 * (SECONDS - start)))
  echo "$check $((limit > 60 ? limit : 60))" >> "$work/limits"
done

# MUTANT RUNS
mutate() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 check=$6 waiver=$7
  local folder=$work/$id
  mkdir -p "$folder"
  cp -r rtl "$folder/rtl"

  # The line is found by its text if it has moved since the draw
  local target
  target=$(OLD=$old awk -v line="$line" '
    { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] { found[++count] = FNR; if (FNR == line) exact = FNR }
    END { print exact ? exact : (count == 1 ? found[1] : 0) }
  ' "$folder/$file" 2> /dev/null)
  if [ "${target:-0}" = 0 ]; then
    echo "line gone" > "$folder/result"
    return
  fi
  NEW=$new awk -v target="$target" '
    FNR == target { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
    { print }
  ' "$root/$file" > "$folder/$file"

  local limit
  limit=$(awk -v check="$check" '$1 == check { print $2 }' "$work/limits")
  TEST_TIMEOUT=$limit dv/run_test.sh -r "$folder/rtl" -o "$folder/sim" sim "$check"
  case $? in
    0) echo survived ;;
    1) echo killed ;;
    2) echo "no build" ;;
    *) echo "survived, out of time" ;;
  esac > "$folder/result"

  # A survivor that its row calls equivalent must pass its proof again
  if [ "$(cat "$folder/result")" = survived ] && [ "${waiver%%:*}" = equivalent ]; then
    if dv/mutants/prove.sh "$id" "$folder/proof" > "$folder/proof.log" 2>&1; then
      echo "survived, proved equivalent"
    else
      echo "survived, equivalence not proved"
    fi > "$folder/result"
  fi
}
export -f mutate
export work root

touch "$work/limits"
awk -F '\t' 'NF' <<< "$rows" | while IFS=$'\t' read -r id file line old new check _ waiver; do
  grep -q "^$check " "$work/limits" && printf '%s\0' "$id" "$file" "$line" "$old" "$new" "$check" "${waiver:--}"
done | xargs -0 -r -n 7 -P "${JOBS:-$(nproc)}" bash -c 'mutate "$@"' _

# SUMMARY
killed=0
proved=0
survived=0
unbuilt=0
unwaived=0
while IFS=$'\t' read -r id _ _ _ _ check unit waiver; do
  [ -n "$id" ] && [ -f "$work/$id/result" ] || continue
  result=$(cat "$work/$id/result")
  case $result in
    killed) killed=$((killed + 1)) ;;
    "survived, proved equivalent") proved=$((proved + 1)) ;;
    survived*)
      survived=$((survived + 1))
      if [ "${waiver:--}" = - ] || [ "${waiver%%:*}" = equivalent ]; then
        unwaived=$((unwaived + 1))
      else
        result="$result, waived: $waiver"
      fi
      ;;
    *) unbuilt=$((unbuilt + 1)) ;;
  esac
  echo "$id $unit $check: $result"
done <<< "$rows"

waivers=$(awk -F '\t' '!/^#/ && NF && $8 != "-" && $8 != "" && $8 !~ /^equivalent:/' "$table" 2> /dev/null | wc -l)
[ "$waivers" -gt 2 ] && echo "$waivers waived rows, where at most 2 are allowed"

echo "$killed killed, $proved proved equivalent, $survived survived, $unbuilt no build"
[ $broken = 0 ] && [ $unwaived = 0 ] && [ $unbuilt = 0 ] && [ "$waivers" -le 2 ]
