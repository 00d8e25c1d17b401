#!/usr/bin/env bash
# usage: mutants/equiv/m15/prove.sh [id]
#   proves a row of rtl/rhn_flow* equivalent to the RTL from reset under the port rules of the slice,
#   with abc pdr on a miter of rhn_flow at four entries; id defaults to m15
#   id "control" applies a change of the UPDATE's invalidate bit at the decision, which must fail
set -euo pipefail
cd "$(dirname "$0")/../../.."

TABLE=mutants/mutants.tsv
id=${1:-m15}
work=build/mutants/equiv/m15/$id
root=$(pwd)

if [[ $id == control ]]; then
  file=rtl/rhn_flow.sv
  old="plan_d[decide_entry].update_invalidate = dec_update_invalidate;"
  new="plan_d[decide_entry].update_invalidate = 1'b0;"
else
  IFS=$'\t' read -r _ _ file _ old new _ < <(grep -v '^#' "$TABLE" | awk -F'\t' -v id="$id" '$1 == id')
fi
[[ $file == rtl/rhn_flow* ]] || { echo "prove: $id is not a row of rhn_flow" >&2; exit 2; }

rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"

# Entry identifiers and the head mask on the ports of rhn_flow are sized by the package, not by
# NumEntries, so the package is cut to four entries as well, to keep the ports as narrow as the tables.
sed -e 's/MaxEntries = 64;/MaxEntries = 4;/' -e 's/EntryIdWidth = 6;/EntryIdWidth = 2;/' \
  rtl/rhn_pkg.sv > "$work/rhn_pkg.sv"
grep -q 'MaxEntries = 4;' "$work/rhn_pkg.sv" && grep -q 'EntryIdWidth = 2;' "$work/rhn_pkg.sv" ||
  { echo "prove: package sizes not found" >&2; exit 1; }

flow=$(cd rtl && ls rhn_flow*.sv)
cp rtl/rhn_rr_arbiter.sv rtl/rhn_assert.svh "$work/"
for name in $flow; do cp "rtl/$name" "$work/gold/"; done

# gate copy with the row applied by its text, every flow module renamed
awk -v old="$old" -v new="$new" '
  { text = $0; sub(/\/\/.*/, "", text); gsub(/^[ \t]+|[ \t]+$/, "", text) }
  text == old { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) new; count++ }
  { print }
  END { if (count != 1) exit 1 }
' "$file" > "$work/row.sv" || { echo "prove: old text of $id not found once" >&2; exit 1; }
for name in $flow; do
  source=rtl/$name
  [[ $source == "$file" ]] && source=$work/row.sv
  sed 's/\<rhn_flow/rhn_flow_gate/g' "$source" > "$work/gate/${name/rhn_flow/rhn_flow_gate}"
done

gold_files=$(for name in $flow; do printf '%s/gold/%s ' "$root/$work" "$name"; done)
gate_files=$(for name in $flow; do printf '%s/gate/%s ' "$root/$work" "${name/rhn_flow/rhn_flow_gate}"; done)
cp mutants/equiv/m15/miter.sv "$work/"

# The initial state is the state after one cycle of reset, in both copies and in the port rules.
# Reset stays a free input, so it may be asserted again in any later cycle.
cat > "$work/miter.ys" <<YS
read_slang -D SYNTHESIS -I $root/$work $root/$work/rhn_pkg.sv $root/$work/rhn_rr_arbiter.sv $gold_files $gate_files $root/$work/miter.sv --top rhn_flow_miter
prep -top rhn_flow_miter
flatten
memory_map
opt -fast
async2sync
chformal -assume -early
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w rhn_flow_miter
setundef -zero -init
setundef -undriven -anyseq
opt -fast
techmap
opt -fast
formalff -clk2ff
simplemap
dffunmap
aigmap
opt_clean
stat
write_aiger -zinit $root/$work/miter.aig
YS

# abc folds the port rules into the property, merges the registers that the two copies share by
# induction, and runs pdr on what is left
yosys -q -l "$work/yosys.log" -s "$work/miter.ys" > /dev/null 2>&1
/usr/bin/time -v -o "$work/time.txt" yosys-abc -c "read_aiger $work/miter.aig; print_stats; fold; strash; scorr; print_stats; pdr -v" \
  > "$work/abc.log" 2>&1 || true
grep -E 'Property proved|was asserted|Abc_|[Ee]rror' "$work/abc.log" | tail -2
grep -E 'Maximum resident|Elapsed' "$work/time.txt"
grep -q 'Property proved' "$work/abc.log" && exit 0

# A failure may come from the strengthening alone, so the ports are compared once more on their own
# by bmc to show the first frame in which they differ.
sed -e 's/read_slang -D SYNTHESIS/read_slang -D SYNTHESIS -D PORTS_ONLY/' -e 's/miter.aig$/ports.aig/' \
  "$work/miter.ys" > "$work/ports.ys"
yosys -q -l "$work/ports_yosys.log" -s "$work/ports.ys" > /dev/null 2>&1
yosys-abc -c "read_aiger $work/ports.aig; fold; strash; scorr; bmc3 -F 30 -v" > "$work/ports.log" 2>&1 || true
grep -E 'was asserted|No output asserted|Abc_|[Ee]rror' "$work/ports.log" | tail -1
exit 1
