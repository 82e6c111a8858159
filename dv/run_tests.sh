#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
registry=$(realpath "${REGISTRY:-dv/tests.txt}")
export REGISTRY=$registry

# SELECTION
entries=$(awk -v names=" $* " '
  /^#/ || !NF { next }
  names == "  " || index(names, " " $1 " ") { print }
' "$registry")
duplicates=$(awk '{ print $1 }' <<< "$entries" | sort | uniq -d)
if [ -n "$duplicates" ]; then
  echo "tests named twice in $registry: $duplicates" >&2
  exit 1
fi

# RUNS
awk 'NF { print "build/test/" $1 }' <<< "$entries" | xargs -r rm -rf
rm -rf build/test/.verilator

# The simulator and Verilator runs of one test are separate jobs. One Verilator
# run of each bench goes first, benches with the most tests ahead, so that every
# build starts at once. The simulations come next and the other Verilator runs
# last, because a run queued behind its bench's build holds a job slot while it
# waits on the lock.
started=$(date +%s)
awk '
  NF {
    sim[++count] = "sim " $1
    verilated = 0
    start = ""
    for (i = 5; i <= NF; i++) {
      if ($i == "v") verilated = 1
      if ($i ~ /^random-start=/) start = $i
    }
    if (!verilated) next
    bench = $2 " " $3 " " start
    if (!(bench in first)) {
      first[bench] = $1
      order[++benches] = bench
    } else {
      later[++others] = "verilator " $1
    }
    tests[bench]++
  }
  END {
    for (i = 1; i <= benches; i++) print tests[order[i]], i, "verilator " first[order[i]]
    for (i = 1; i <= count; i++) print 0, benches + i, sim[i]
    for (i = 1; i <= others; i++) print -1, benches + count + i, later[i]
  }
' <<< "$entries" | sort -k1,1nr -k2,2n | cut -d" " -f3- |
  xargs -r -P "${JOBS:-$(nproc)}" -L 1 dv/run_test.sh

# SUMMARY
passed=0
failed=0
while read -r name _ _ _ flags; do
  [ -n "$name" ] || continue
  kinds=sim
  known=no
  for flag in $flags; do
    case $flag in
      v) kinds="sim verilator" ;;
      xfail) known=yes ;;
    esac
  done

  problems=
  for kind in $kinds; do
    result=$(cat "build/test/$name/$kind/result" 2>/dev/null || echo "no result")
    [ "$result" = passed ] || problems="$problems, $kind $result"
  done

  if [ $known = yes ]; then
    if [ -z "$problems" ]; then
      echo "known issue: $name now passes"
    else
      echo "known issue: $name failed"
    fi
  elif [ -z "$problems" ]; then
    passed=$((passed + 1))
    echo "passed $name"
  else
    failed=$((failed + 1))
    echo "FAILED $name (${problems#, }), logs in build/test/$name"
  fi
done <<< "$entries"

# TIMES
echo "test stage took $(($(date +%s) - started)) s; longest runs in seconds (wait and build, run):"
awk '{ print $1 }' <<< "$entries" | while read -r name; do
  for file in build/test/"$name"/*/seconds; do
    [ -f "$file" ] && echo "$(cat "$file") ${file%/seconds}"
  done
done | sort -k2,2nr | head -n 10 | awk '{ printf "  %5d %5d  %s\n", $1, $2, $3 }'

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
