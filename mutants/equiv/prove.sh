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
# Data outputs that are listed as data:valid are compared only while their valid is high.
masks=
case $file in
  rtl/rhn_flow*)
    top=rhn_flow
    sizes="-G NumEntries=4"
    masks="sf_req_o:sf_req_valid_o snp_job_o:snp_job_valid_o mem_read_o:mem_read_valid_o
           mem_write_o:mem_write_valid_o rsp_flit_o:rsp_valid_o tx_job_o:tx_job_valid_o retire_o:retire_valid_o
           err_o:err_valid_o"
    ;;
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

# view of the unit with its port list and masked data outputs
view=$top
if [[ -n $masks ]]; then
  view=${top}_view
  {
    awk -v top="$top" -v view="$view" '
      $0 ~ "^module " top "$" { on = 1; print "module " view; next }
      on { print }
      on && /^\);/ { exit }
    ' "rtl/$top.sv"
    for pair in $masks; do printf '  var type(%s) %s_raw;\n' "${pair%%:*}" "${pair%%:*}"; done
    printf '  %s #(\n      .NumEntries(NumEntries),\n      .HomeNodeId(HomeNodeId)\n  ) u_unit (\n' "$top"
    for pair in $masks; do printf '      .%s(%s_raw),\n' "${pair%%:*}" "${pair%%:*}"; done
    printf '      .*\n  );\n'
    for pair in $masks; do
      printf '  assign %s = %s ? %s_raw : '"'"'0;\n' "${pair%%:*}" "${pair##*:}" "${pair%%:*}"
    done
    printf 'endmodule\n'
  } > "$work/view.sv"
fi

root=$(pwd)
gold_files=$(for f in $sources; do printf '%s/%s ' "$root" "$f"; done)
gate_files=$(for f in $sources; do printf '%s/%s/gate/%s ' "$root" "$work" "$f"; done)
if [[ -n $masks ]]; then
  gold_files="$gold_files $root/$work/view.sv"
  gate_files="$gate_files $root/$work/view.sv"
fi

cat > "$work/$id.ys" <<YS
read_slang -D SYNTHESIS -I $root/rtl $sizes $gold_files --top $view
design -stash gold_design
read_slang -D SYNTHESIS -I $root/rtl $sizes $gate_files --top $view
design -stash gate_design
design -copy-from gold_design -as gold $view
design -copy-from gate_design -as gate $view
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
