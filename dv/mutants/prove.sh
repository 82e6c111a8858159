#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
table=dv/mutants/table.tsv

if [ $# -ne 2 ]; then
  echo "usage: prove.sh ID FOLDER" >&2
  exit 2
fi
id=$1
folder=$(mkdir -p "$2" && cd "$2" && pwd)

row=$(awk -F '\t' -v id="$id" '!/^#/ && $1 == id' "$table")
if [ -z "$row" ]; then
  echo "prove.sh: no row $id" >&2
  exit 2
fi
IFS=$'\t' read -r _ file line old new _ <<< "$row"
top=${file##*/}
top=${top%.sv}

# SIZES
# Proofs run at the formal sizes of the specification, or at 8 slots where a unit
# takes its slot count as a plain parameter. The home clean-up exists only with peer
# threads, which the formal sizes lack, so it is proved at the dual-die sizes.
case $top in
  bfa_resp_read_return) sizes=(-G NumSlots=8) ;;
  bfa_lock_cleanup) sizes=(-G Cfg=bfa_pkg::BfaDualDieCfg) ;;
  *) sizes=(-G Cfg=bfa_pkg::BfaFormalCfg) ;;
esac

# UNMATCHED NETS
# Only the ports are matched by default, so the proof covers the whole unit from
# reset. Where that is too slow, the register outputs are matched too, except
# those that the faulty line can make differ in states never reached after reset.
unmatched="dut.*"
case $top in
  bfa_resp_slots) unmatched="dut.*need_b* dut.*busy* dut.*b_requests* dut_* /^dut\..*[^q]$/ /^dut\..*[^_]q$/" ;;
esac

# QUALIFIED OUTPUTS
# An output listed as OUTPUT=VALID is compared only while VALID is high, because
# every consumer of it samples it only then. VALID may join outputs with |, and
# @NAME stands for output NAME one cycle earlier with no reset since. With
# OUTPUT=>VALID the output is compared one cycle late, while VALID is high in that
# next cycle, for a consumer whose sample shows only through VALID rising.
qualified=
case $top in
  bfa_dispatch)
    qualified="alloc_slot_o=alloc_valid_o alloc_wait_o=alloc_valid_o alloc_wait_slot_o=alloc_valid_o
      answer_kind_o=answer_valid_o snoop_mark_slot_o=snoop_mark_valid_o"
    ;;
  bfa_lock_intake)
    # The lock engine reads the moved node's source only beside the requeue slot's valid
    # bit, and the second descriptor read only when it selects it. The presented mutex is
    # read by a WAIT's second step and by a SIGNAL or BROADCAST in S1, which S0 accepted in
    # the cycle before.
    qualified="requeue_source_o=requeue_valid_o second_lock_o=second_select_o
      presented_mutex_o=wait_ready_o|@accept_o"
    ;;
  bfa_lock_cleanup)
    # The lock table's revoke read of read_lock_o is latched only in the read state, which
    # always moves to the offer, and the revoke leaves only while offered.
    qualified="revoke_o=revoke_valid_o read_lock_o=>revoke_valid_o"
    ;;
esac

# MUTANT COPY
rm -rf "$folder/gate"
mkdir -p "$folder/gate"
cp -r rtl "$folder/gate/rtl"
target=$(OLD=$old awk -v line="$line" '
  { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
  text == ENVIRON["OLD"] { found[++count] = FNR; if (FNR == line) exact = FNR }
  END { print exact ? exact : (count == 1 ? found[1] : 0) }
' "$file")
if [ "${target:-0}" = 0 ]; then
  echo "prove.sh: $id line gone" >&2
  exit 2
fi

# PROPERTY PROOF
# A row whose equivalence rests on the lock engine's environment has an SBY file of its
# own here. It proves by induction that the value the faulty line changes is never read,
# so the design with that line behaves as the design without it.
if [ -f "dv/mutants/$id.sby" ]; then
  (cd dv/mutants && sby -f --prefix "$folder/$id" "$id.sby") > "$folder/sby.log" 2>&1
  status=$?
  grep 'DONE (' "$folder/sby.log"
  [ $status = 0 ] && grep -q 'DONE (PASS' "$folder/sby.log" &&
    ! grep 'DONE (' "$folder/sby.log" | grep -qv 'DONE (PASS'
  exit
fi

NEW=$new awk -v target="$target" '
  FNR == target { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
  { print }
' "$file" > "$folder/gate/$file"

# WRAPPER
# Both designs start in reset: the wrapper holds rst_ni low in the first cycle
# and every flop without a reset starts at zero in both, so the two start in one
# state and differ only by what the changed line does from there.
read_design() {
  echo "read_slang -D SYNTHESIS ${sizes[*]} --top $top $(sed "s|^rtl/|$1/|" rtl/bfa.f | tr '\n' ' ')"
  echo "hierarchy -top $top"
  echo "proc"
  echo "memory"
  echo "flatten"
  echo "rename $top dut"
}

if ! yosys -q -p "$(read_design "$root/rtl"); write_json $folder/ports.json" > "$folder/ports.log" 2>&1; then
  echo "prove.sh: $top does not read" >&2
  exit 2
fi
python3 - "$folder/ports.json" "$qualified" > "$folder/wrapper.v" << 'EOF' || exit 2
import json
import sys

ports = json.load(open(sys.argv[1]))["modules"]["dut"]["ports"]
qualified = dict(pair.split("=") for pair in sys.argv[2].split())
declarations = ["    output [OBSERVED-1:0] observed"]
wires = []
connections = []
observed = []
earlier = set()
late = set()


def condition(terms):
    names = []
    for term in terms.split("|"):
        if term.startswith("@"):
            earlier.add(term[1:])
            names.append(f"(past_{term[1:]} && rst_ni)")
        else:
            names.append(f"dut_{term}")
    return "(" + " || ".join(names) + ")"


for name, port in ports.items():
    width = len(port["bits"])
    bits = f"[{width - 1}:0] " if width > 1 else ""
    if port["direction"] == "input":
        declarations.append(f"    input {bits}{name}")
        value = f"{name} && started" if name == "rst_ni" else name
    else:
        wires.append(f"  wire {bits}dut_{name};")
        value = f"dut_{name}"
        if name not in qualified:
            observed.append(f"dut_{name}")
        elif qualified[name].startswith(">"):
            late.add(name)
            observed.append(f"({condition(qualified[name][1:])} && late_valid) ? late_{name} : {width}'d0")
        else:
            observed.append(f"{condition(qualified[name])} ? dut_{name} : {width}'d0")
    connections.append(f"      .{name}({value})")
unknown = (set(qualified) | earlier) - set(ports)
if unknown:
    sys.exit(f"no outputs {sorted(unknown)}")
width = sum(len(port["bits"]) for port in ports.values() if port["direction"] != "input")
print("module proof (")
print(",\n".join(declarations).replace("OBSERVED", str(width)))
print(");")
print("\n".join(wires))
print("  reg started = 1'b0;")
print("  always @(posedge clk_i) started <= 1'b1;")
if late:
    print("  reg late_valid = 1'b0;")
    print("  always @(posedge clk_i) late_valid <= started && rst_ni;")
for name in sorted(late):
    width = len(ports[name]["bits"])
    print(f"  reg [{width - 1}:0] late_{name} = {width}'d0;")
    print(f"  always @(posedge clk_i) late_{name} <= dut_{name};")
for name in sorted(earlier):
    print(f"  reg past_{name} = 1'b0;")
    print(f"  always @(posedge clk_i) past_{name} <= dut_{name};")
print("  dut dut (")
print(",\n".join(connections))
print("  );")
print("  assign observed = {" + ",\n      ".join(f"({term})" for term in observed) + "};")
print("endmodule")
EOF

# EQUIVALENCE
# The outputs leave as one vector, so no output is cut as an internal net.
{
  for side in gold gate; do
    source=$root/rtl
    [ $side = gate ] && source=$folder/gate/rtl
    echo "[$side]"
    read_design "$source"
    echo "read_verilog $folder/wrapper.v"
    echo "hierarchy -top proof"
    echo "proc"
    echo "flatten"
    echo "setundef -init -zero"
    echo
  done
  echo "[match proof]"
  set -f
  for pattern in $unmatched; do
    echo "gold-nomatch $pattern"
    echo "gate-nomatch $pattern"
  done
  set +f
  for pattern in started 'past_*' 'late_*'; do
    echo "gold-nomatch $pattern"
    echo "gate-nomatch $pattern"
  done
  echo
  echo "[collect proof]"
  echo "join *"
  echo
  echo "[strategy pdr]"
  echo "use sby"
  echo "engine abc pdr"
  echo "xprop off"
} > "$folder/$id.eqy"

cd "$folder" || exit 2
eqy -f -j "${PROOF_JOBS:-1}" "$id.eqy" > eqy.log 2>&1
status=$?
tail -n 1 eqy.log
[ $status = 0 ] && grep -q "DONE (PASS" eqy.log
