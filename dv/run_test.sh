#!/usr/bin/env bash
set -u

usage() {
  echo "usage: run_test.sh [-r RTL_FOLDER] [-o RUN_FOLDER] sim|verilator NAME" >&2
  exit 2
}

root=$(cd "$(dirname "$0")/.." && pwd)
rtl=$root/rtl
run=
while getopts r:o: option; do
  case $option in
    r) rtl=$(cd "$OPTARG" && pwd) ;;
    o) run=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[ $# -eq 2 ] || usage
kind=$1
name=$2
case $kind in
  sim | verilator) ;;
  *) usage ;;
esac
: "${run:=$root/build/test/$name/$kind}"
: "${SIM:=$root/tools/simulate.sh}"
: "${VERILATOR:=verilator}"
: "${TEST_TIMEOUT:=600}"
: "${BUILD_TIMEOUT:=1800}"

# REGISTRY ENTRY
read -r _ top list seed flags < <(awk -v name="$name" '!/^#/ && $1 == name' "${REGISTRY:-$root/dv/tests.txt}")
plusargs=()
random_start=
for flag in ${flags:-}; do
  case $flag in
    +*) plusargs+=("$flag") ;;
    random-start=*) random_start=${flag#*=} ;;
    v | xfail) ;;
    *) echo "$name: unknown flag $flag" >&2 ;;
  esac
done

# RUN FOLDER
# Links to the repository's folders let the file lists name paths from its root,
# and let a mutant run swap in its own copy of rtl/.
rm -rf "$run"
mkdir -p "$run"
cd "$run" || exit 2
ln -s "$rtl" rtl
for entry in "$root"/*/; do
  entry=${entry%/}
  case ${entry##*/} in
    build | rtl) ;;
    *) ln -s "$entry" "${entry##*/}" ;;
  esac
done

# Exit status 0 passed, 1 failed, 2 not built, 3 out of time. The seconds file
# holds the wait for and time of the build, then the run's own time.
started=$(date +%s)
built_at=$started
finish() {
  local now
  now=$(date +%s)
  echo "$((built_at - started)) $((now - built_at))" > seconds
  echo "$2" > result
  exit "$1"
}

passed() {
  [ "$1" -eq 0 ] || return 1
  local last
  last=$(grep -v -e '^- .*: Verilog \$finish$' -e '^[[:space:]]*$' "$2" | tail -n 1)
  [ "$last" = "TEST PASSED" ]
}

if [ -z "${seed:-}" ] || [ ! -f "$list" ]; then
  echo "$name: no registry entry or no file list ${list:-}" > build.log
  finish 2 "no build"
fi

# SIMULATOR
if [ "$kind" = sim ]; then
  timeout "$TEST_TIMEOUT" "$SIM" "$list" "$top" "$seed" \
    ${random_start:+"--random-start=$random_start"} "${plusargs[@]}" > sim.log 2>&1
  status=$?
  case $status in
    2) finish 2 "no build" ;;
    124) finish 3 "out of time" ;;
  esac
  passed "$status" sim.log && finish 0 passed
  finish 1 failed
fi

# VERILATOR
# Every build counts lines, branches and covergroup bins, and each run leaves its
# coverage.dat in the run folder for make coverage.
build=(--binary --timing --assert -Wall --build-jobs 4 -o sim --coverage-line --coverage-user)
[ -f rtl/lint_waivers.vlt ] && build+=(rtl/lint_waivers.vlt)
arguments=(+verilator+seed+"$seed" +verilator+quiet +verilator+coverage+file+coverage.dat)
if [ -n "$random_start" ]; then
  build+=(--x-initial unique --x-assign unique)
  arguments+=(+verilator+rand+reset+2)
fi

# Tests that share a bench and its start-state option share one build, made by
# whichever of them comes first while the others wait on the lock.
key=$(printf '%s %s %s %s' "$rtl" "$top" "$list" "$random_start" | md5sum | cut -c1-12)
shared=$root/build/test/.verilator/$key
mkdir -p "$shared"
(
  flock 9
  if [ ! -f "$shared/built" ]; then
    rm -rf "$shared/obj"
    timeout "$BUILD_TIMEOUT" "$VERILATOR" "${build[@]}" --Mdir "$shared/obj" \
      --top-module "$top" -f "$list" > "$shared/build.log" 2>&1
    status=$?
    echo $status > "$shared/built"
  fi
  exit "$(cat "$shared/built")"
) 9> "$shared/lock"
status=$?
cp "$shared/build.log" build.log 2>/dev/null
built_at=$(date +%s)
case $status in
  0) ;;
  124) finish 3 "out of time" ;;
  *) finish 2 "no build" ;;
esac

timeout "$TEST_TIMEOUT" "$shared/obj/sim" "${arguments[@]}" "${plusargs[@]}" > sim.log 2>&1
status=$?
[ $status -eq 124 ] && finish 3 "out of time"
passed "$status" sim.log && finish 0 passed
finish 1 failed
