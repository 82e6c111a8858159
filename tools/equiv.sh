#!/usr/bin/env bash
set -u

if [ $# -ne 8 ]; then
  echo "usage: equiv.sh TOP NETLIST OUTDIR LIBERTY SOURCES MACRO_MODELS CLOCKS SDC" >&2
  exit 2
fi
top=$1
netlist=$2
out=$3
liberty=$4
sources=$5
macro_models=$6
clocks=$7
sdc=$8
here=$(cd "$(dirname "$0")" && pwd)
wall=${EQUIV_WALL:-1800}
memory=${EQUIV_MEMORY:-8}
threads=${EQUIV_THREADS:-2}

if [ ! -f "$netlist" ]; then
  echo "$top: no netlist at $netlist" >&2
  exit 1
fi

# eqcheck refuses inputs reached through a link or lying in its own folder, so
# the inputs are real copies one folder below the folder it runs in.
rm -rf "$out"
mkdir -p "$out/in"
out=$(cd "$out" && pwd -P)
cp "$netlist" "$out/in/net.v"

# HINTS
# A synthesis of the same top writes the inner stages. The netlist of that run
# is not the one compared, so a stale layout still fails.
SYNTH_STAGES=$out/in/stages "$here/synth.sh" "$top" "$out/synth" "$liberty" "$sources" $sdc \
  > "$out/synth.out" 2>&1 || { tail -n 20 "$out/synth.out" >&2; exit 1; }

# REFERENCE
# Sources as the synthesis script reads them: "-v FILE" is a library file and a
# word ending in .f a file list.
# The macros are left out of the libraries here, and their simulation models
# are read as black boxes, so that the box file of the reference gives their
# pins to both designs.
macros=
for model in $macro_models; do
  model=${model##*/}
  macros+=" ${model%.*}"
done
cell_libraries=()
for file in $liberty; do
  for macro in $macros; do
    [[ ${file##*/} == "$macro".* ]] && continue 2
  done
  cell_libraries+=("$file")
done
arguments=()
for file in "${cell_libraries[@]}"; do
  arguments+=(--lib "$file")
done
for macro in $macros; do
  arguments+=(--blackbox "$macro")
done
arguments+=($macro_models)
library_next=0
for word in $sources; do
  if [ $library_next -eq 1 ]; then
    arguments+=(-v "$word")
    library_next=0
  elif [ "$word" = -v ]; then
    library_next=1
  elif [[ $word == *.f ]]; then
    arguments+=(-f "$word")
  else
    arguments+=("$word")
  fi
done
gatesyn ref --top "$top" --ignore-assertions --findings "$out/ref.findings" \
  -o "$out/in/ref.v" "${arguments[@]}" > "$out/ref.log" 2>&1 || { tail -n 20 "$out/ref.log" >&2; exit 1; }

# An undriven net, a z or a latch in the reference is a fault of the RTL here.
# Values the RTL leaves open (x, full_case, parallel_case) are only listed: the
# job keeps golden_x free, so the netlist must agree whatever they hold.
if grep -E '^(z|undriven|latch|stop) ' "$out/ref.findings" >&2; then
  echo "$top: the reference has undriven, three-state or latched values; see $out/ref.findings" >&2
  exit 1
fi
open_values=$(grep -cE '^(x|full_case|parallel_case) ' "$out/ref.findings")
[ "$open_values" -eq 0 ] || echo "$top: $open_values findings of open values in the reference, checked under golden_x: free"

# JOB
library_list=
for file in "${cell_libraries[@]}"; do
  library_list+="${library_list:+, }'$file'"
done
clock_list=
for clock in $clocks; do
  clock_list+="${clock_list:+, }'$clock'"
done
cat > "$out/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$library_list]
mode: replace
golden_x: free
coarse_cells: true
clock: [$clock_list]
hints: ['in/stages']
budget_wall_s: $wall
budget_rss_gb: $memory
threads: $threads
report_json: 'report.json'
log_file: 'check.log'
EOF

# Exit 0 is a proof; 1 is a difference and 2 no answer, and both fail
cd "$out" || exit 2
eqcheck --config job.yaml > run.log 2>&1
status=$?
grep -m 1 'Verdict:' run.log | sed 's/^.*Verdict: /'"$top"': /'
[ $status -eq 0 ] || { tail -n 20 run.log >&2; echo "$top: exit $status" >&2; exit 1; }
