#!/usr/bin/env bash
# usage: mutants/equiv/l2/prove.sh id|control
#   proves a cluster cache row's mutant equivalent to the RTL with eqy
set -euo pipefail
cd "$(dirname "$0")/../../.."

TABLE=mutants/l2_mutants.tsv
id=$1
work=build/mutants/equiv/$id

# "control" makes a change that is not equivalent, which the same flow must refuse
if [[ $id == control ]]; then
  file=rtl/rhn_l2_pipe_lookup.sv
  old='lookup_o.wb_hit       = wb_match_i.hit;'
  new="lookup_o.wb_hit       = 1'b0;"
else
  IFS=$'\t' read -r _ _ file _ old new _ < <(grep -v '^#' "$TABLE" | awk -F'\t' -v id="$id" '$1 == id')
fi
[[ -n ${file:-} ]] || { echo "prove: no row $id" >&2; exit 2; }

# c11 changes a reset value, which EQY cannot judge because it does not start from reset. The data
# unit, with its array cut out into shared ports, is proved instead on a miter by SymbiYosys
# (abc pdr), reset in the first cycle and free afterwards. A copy that holds P4 valid once set
# must fail the same miter.
if [[ $id == c11 ]]; then
  rm -rf "$work"
  mkdir -p "$work"
  cut=mutants/equiv/l2/c11/cut.py
  python3 "$cut" rtl/rhn_l2_data.sv rhn_l2_data_gold "$work/gold.sv"
  python3 "$cut" rtl/rhn_l2_data.sv rhn_l2_data_gate "$work/gate.sv" "$old" "$new"
  python3 "$cut" rtl/rhn_l2_data.sv rhn_l2_data_gate "$work/control.sv" \
    "p4_valid_q <= data_cmd_valid_i;" "p4_valid_q <= data_cmd_valid_i || p4_valid_q;"
  cp mutants/equiv/l2/c11/miter.sv "$work/"
  root=$(pwd)
  cat > "$work/c11.sby" << CONFIG
[tasks]
prove
control

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I$root/rtl --top rhn_l2_data_miter $root/rtl/rhn_pkg.sv $root/rtl/rhn_l2_pkg.sv gold.sv gate.sv miter.sv
prep -top rhn_l2_data_miter

[files]
gold.sv
miter.sv
prove: gate.sv
control: gate.sv control.sv
CONFIG
  (cd "$work" && sby -f c11.sby prove > prove.log 2>&1) || true
  (cd "$work" && sby -f c11.sby control > control.log 2>&1) || true
  grep -q "DONE (PASS" "$work/prove.log" || { echo "prove: c11 miter not proved, see $work/prove.log" >&2; exit 1; }
  grep -q "DONE (FAIL" "$work/control.log" || { echo "prove: c11 control did not fail, see $work/control.log" >&2; exit 1; }
  echo "c11: miter proved, control fails"
  exit 0
fi

case $id in
  c07 | control) top=rhn_l2_pipe_lookup; params= ;;
  c21) top=rhn_l2_top; params="-G NumSets=64" ;;
  *) echo "prove: no proof set up for $id" >&2; exit 2 ;;
esac

sources() {
  local list=$1 line
  while read -r line; do
    line=${line%%//*}
    [[ -z ${line// /} || $line == \#* ]] && continue
    if [[ $line == "-f "* ]]; then sources "${line#-f }"; else echo "$line"; fi
  done < "$list"
}

# gate copy with the row applied by its text
rm -rf "$work"
mkdir -p "$work/gate/rtl"
cp rtl/*.sv rtl/*.svh "$work/gate/rtl/"
awk -v old="$old" -v new="$new" '
  { text = $0; sub(/\/\/.*/, "", text); gsub(/^[ \t]+|[ \t]+$/, "", text) }
  text == old { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) new; count++ }
  { print }
  END { if (count != 1) exit 1 }
' "$file" > "$work/gate/$file" || { echo "prove: old text of $id not found once" >&2; exit 1; }

# The RAM macros are black boxes, matched by instance name, so both designs read the same data.
files=$(sources rtl/rhn_l2_top.f | tr '\n' ' ')
cat > "$work/macros.sv" << 'MACROS'
(* blackbox *)
module fakeram7_256x256 (
    output logic [255:0] rd_out,
    input logic [7:0] addr_in,
    input logic we_in,
    input logic [255:0] wd_in,
    input logic clk,
    input logic ce_in
);
endmodule

(* blackbox *)
module fakeram7_64x256 (
    output logic [255:0] rd_out,
    input logic [5:0] addr_in,
    input logic we_in,
    input logic [255:0] wd_in,
    input logic clk,
    input logic ce_in
);
endmodule

(* blackbox *)
module fakeregfile_64x64 (
    output logic [63:0] rdata_out,
    input logic [5:0] raddr_in,
    input logic ren_in,
    input logic rclk,
    input logic [63:0] wdata_in,
    input logic [5:0] waddr_in,
    input logic wen_in,
    input logic [63:0] wmask_in,
    input logic wclk
);
endmodule
MACROS

root=$(pwd)

# c21 drops the snoop valid from the slot allocation, so it is equivalent when the pipeline grants
# the snoop source only while the valid is high. EQY did not finish partitioning the whole cache,
# so that implication is proved instead by SAT on the flattened cache, for every register state,
# input and macro output. The same run with the valid high must find a grant, or the check is void.
if [[ $id == c21 ]]; then
  for check in "0 SUCCESS" "1 FAIL"; do
    read -r valid expected <<< "$check"
    cat > "$work/grant_$valid.ys" << SCRIPT
read_slang -DSYNTHESIS -I$root/rtl --top $top $params $root/$work/macros.sv $(for f in $files; do echo -n "$root/$f "; done)
hierarchy -top $top
proc
flatten
memory_map
opt_clean
async2sync
sat -ignore_unknown_cells -seq 1 -set snp_valid $valid -prove snp_ready 0 $top
SCRIPT
    yosys -q -l "$work/grant_$valid.log" -s "$work/grant_$valid.ys" > /dev/null 2>&1 || true
    if ! grep -q "SAT proof finished - .*: $expected!" "$work/grant_$valid.log"; then
      echo "prove: snoop grant with valid $valid did not end in $expected" >&2
      exit 1
    fi
    echo "snoop grant with valid $valid: $expected"
  done
  exit 0
fi

cat > "$work/$id.eqy" << CONFIG
[gold]
read_slang -DSYNTHESIS -I$root/rtl --top $top $params $root/$work/macros.sv $(for f in $files; do echo -n "$root/$f "; done)
prep -top $top
memory_map

[gate]
read_slang -DSYNTHESIS -I$root/$work/gate/rtl --top $top $params $root/$work/macros.sv $(for f in $files; do echo -n "$root/$work/gate/$f "; done)
prep -top $top
memory_map

[strategy sat]
use sat
depth 5
CONFIG

eqy -f -d "$work/eqy" "$work/$id.eqy" > "$work/eqy.log" 2>&1 || true
tail -5 "$work/eqy.log"
grep -q "Successfully proved designs equivalent" "$work/eqy.log"
