#!/usr/bin/env bash
# usage: mutants/equiv/prove.sh id
#   proves a row's mutant equivalent to the RTL from reset on a yosys miter of the two, with abc dprove
set -euo pipefail
cd "$(dirname "$0")/../.."

TABLE=mutants/mutants.tsv
id=$1
work=build/mutants/equiv/$id

IFS=$'\t' read -r _ _ file _ old new _ < <(grep -v '^#' "$TABLE" | awk -F'\t' -v id="$id" '$1 == id')

# The miter holds the unit that contains every reader of the mutated register, at a reduced size
# as for the other formal proofs.
case $file in
  rtl/rhn_flow*) top=rhn_flow; sizes="-G NumEntries=4" ;;
  rtl/rhn_mem_dmt.sv) top=rhn_mem_dmt; sizes="-G NumEntries=4 -G WriteSlots=2" ;;
  *) echo "prove: no miter for $file" >&2; exit 2 ;;
esac

sources=$(grep -v '^-f' rtl/rhn_lib.f; grep -v '^-f' rtl/rhn_core.f; grep -v '^-f' rtl/rhn_top_dmt.f | grep -v rhn_top_dmt)

# gate copy with the row applied by its text
rm -rf "$work"
mkdir -p "$work/gate"
cp -r rtl "$work/gate/"
awk -v old="$old" -v new="$new" '
  { text = $0; sub(/\/\/.*/, "", text); gsub(/^[ \t]+|[ \t]+$/, "", text) }
  text == old { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) new; count++ }
  { print }
  END { if (count != 1) exit 1 }
' "rtl/${file#rtl/}" > "$work/gate/$file" || { echo "prove: old text of $id not found once" >&2; exit 1; }

root=$(pwd)
gold_files=$(for f in $sources; do printf '%s/%s ' "$root" "$f"; done)
gate_files=$(for f in $sources; do printf '%s/%s/gate/%s ' "$root" "$work" "$f"; done)

cat > "$work/$id.ys" <<YS
read_slang -D SYNTHESIS -I $root/rtl $sizes $gold_files --top $top
design -stash gold_design
read_slang -D SYNTHESIS -I $root/rtl $sizes $gate_files --top $top
design -stash gate_design
design -copy-from gold_design -as gold $top
design -copy-from gate_design -as gate $top
proc
memory_map
async2sync
miter -equiv -flatten gold gate miter
hierarchy -top miter
opt -fast

# start from the state at the end of reset, with registers that have no reset at 0 in both copies;
# reset may be asserted again at any later cycle
sim -clock in_clk_i -resetn in_rst_ni -rstlen 1 -n 1 -w miter
setundef -zero -init
setundef -undriven -anyseq
techmap
opt -fast
formalff -clk2ff
simplemap
dffunmap
aigmap
opt_clean
write_aiger -zinit $root/$work/miter.aig
YS

# abc merges the registers the two copies share by induction, then proves the trigger output stays 0
yosys -q -l "$work/yosys.log" -s "$work/$id.ys" > /dev/null
yosys-abc -c "read_aiger $work/miter.aig; strash; dprove -v" > "$work/abc.log" 2>&1 || true
tail -3 "$work/abc.log"
grep -q 'Networks are equivalent' "$work/abc.log"
