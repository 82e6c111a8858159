#!/usr/bin/env bash
set -u

if [ $# -ne 4 ]; then
  echo "usage: gate_list.sh OUTDIR NETLIST PACKAGES CELL_MODELS" >&2
  exit 2
fi
out=$1
netlist=$2
packages=$3
cell_models=$4

if [ ! -f "$netlist" ]; then
  echo "no netlist at $netlist" >&2
  exit 1
fi
if [ -z "$cell_models" ]; then
  echo "no cell models" >&2
  exit 1
fi
for file in $cell_models; do
  [ -f "$file" ] || { echo "no cell model $file" >&2; exit 1; }
done

# The list stands in for rtl/bfa.f in a test's run folder, so every path in it
# is absolute. The packages come first, as the benches import them.
mkdir -p "$out"
{
  for file in $packages; do
    realpath "$file"
  done
  realpath "$netlist"
  for file in $cell_models; do
    echo "-v $file"
  done
  echo "-nospecify"
} > "$out/bfa.f"
