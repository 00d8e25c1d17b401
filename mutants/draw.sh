#!/usr/bin/env bash
# usage: mutants/draw.sh [--block slice|l2] [--list] UNIT...
#   appends the share of each named unit to the block's table (mutants/mutants.tsv for the home
#   slice, mutants/l2_mutants.tsv for the cluster cache); existing rows are never touched
#   --list prints the logic lines of every unit with their operators and draws nothing
set -euo pipefail
cd "$(dirname "$0")/.."

BLOCK=slice
if [[ ${1:-} == --block ]]; then
  BLOCK=${2:-}
  shift 2 || true
fi

SEED=rona-hn-mutants
TOTAL=30
CONTROL_TOTAL=15

case $BLOCK in
  slice)
    TABLE=mutants/mutants.tsv
    PREFIX=m

    UNITS=(ingress hazard sf flow snoop dbuf mem cfg)

    declare -A FILES=(
      [ingress]="rtl/rhn_ingress.sv rtl/rhn_ingress_alloc.sv rtl/rhn_ingress_retry.sv rtl/rhn_ingress_retry_queue.sv"
      [hazard]="rtl/rhn_hazard.sv"
      [sf]="rtl/rhn_sf.sv rtl/rhn_sf_bank.sv rtl/rhn_sf_clear.sv rtl/rhn_sf_victim.sv"
      [flow]="rtl/rhn_flow.sv rtl/rhn_flow_decide.sv rtl/rhn_flow_dir.sv rtl/rhn_flow_engine.sv rtl/rhn_flow_events.sv rtl/rhn_flow_jobs.sv rtl/rhn_flow_outcome.sv rtl/rhn_flow_queue.sv rtl/rhn_flow_retire.sv"
      [snoop]="rtl/rhn_snoop.sv"
      [dbuf]="rtl/rhn_dbuf.sv"
      [mem]="rtl/rhn_mem_order.sv rtl/rhn_mem_wdata.sv rtl/rhn_mem_dmt.sv rtl/rhn_mem_axi.sv"
      [cfg]="rtl/rhn_cfg.sv rtl/rhn_cfg_regs.sv rtl/rhn_cfg_walker.sv"
    )

    # catching test of each unit whose own tests pass, and of files that need another test
    declare -A TESTS=(
      [hazard]="make unit UNIT=hazard SEED=1"
      [sf]="make unit UNIT=sf SEED=1"
      [ingress]="make top VARIANT=dmt TEST=random SEED=1"
      [flow]="make top VARIANT=dmt TEST=random SEED=1"
      [snoop]="make top VARIANT=dmt TEST=random SEED=1"
      [dbuf]="make top VARIANT=dmt TEST=random SEED=1"
      [mem]="make top VARIANT=dmt TEST=random SEED=1"
      [cfg]="make top VARIANT=dmt TEST=random SEED=1"
    )
    declare -A FILE_TESTS=(
      [rtl/rhn_ingress_retry.sv]="make top VARIANT=dmt TEST=retry SEED=1"
      [rtl/rhn_ingress_retry_queue.sv]="make top VARIANT=dmt TEST=retry SEED=1"
      [rtl/rhn_mem_axi.sv]="make top VARIANT=axi TEST=random SEED=1"
      [rtl/rhn_cfg_regs.sv]="make top VARIANT=dmt TEST=errors SEED=1"
      [rtl/rhn_cfg_walker.sv]="make top VARIANT=dmt TEST=way_disable SEED=1"
    )
    ;;
  l2)
    TABLE=mutants/l2_mutants.tsv
    PREFIX=c

    UNITS=(l2_req l2_pipe l2_data l2_mshr l2_wb l2_snoop l2_link l2_cfg)

    declare -A FILES=(
      [l2_req]="rtl/rhn_l2_req.sv"
      [l2_pipe]="rtl/rhn_l2_pipe.sv rtl/rhn_l2_pipe_arb.sv rtl/rhn_l2_pipe_tags.sv rtl/rhn_l2_pipe_lookup.sv rtl/rhn_l2_pipe_victim.sv rtl/rhn_l2_pipe_decide.sv"
      [l2_data]="rtl/rhn_l2_data.sv rtl/rhn_l2_data_array.sv"
      [l2_mshr]="rtl/rhn_l2_mshr.sv rtl/rhn_l2_mshr_rx.sv rtl/rhn_l2_mshr_retry.sv"
      [l2_wb]="rtl/rhn_l2_wb.sv rtl/rhn_l2_wb_data.sv"
      [l2_snoop]="rtl/rhn_l2_snoop.sv"
      [l2_link]="rtl/rhn_l2_link.sv rtl/rhn_l2_link_arb.sv rtl/rhn_l2_link_route.sv"
      [l2_cfg]="rtl/rhn_l2_cfg.sv rtl/rhn_l2_cfg_walk.sv"
    )

    # The random test mixes every request, completion path, retry order and snoop. Snoops get the
    # test that sends them at any time, and the flush walker a flush test on the 64-set build.
    declare -A TESTS=(
      [l2_req]="make test BLOCK=l2 TEST=l2_random SEED=1"
      [l2_pipe]="make test BLOCK=l2 TEST=l2_random SEED=1"
      [l2_data]="make test BLOCK=l2 TEST=l2_random SEED=1"
      [l2_mshr]="make test BLOCK=l2 TEST=l2_random SEED=1"
      [l2_wb]="make test BLOCK=l2 TEST=l2_random SEED=1"
      [l2_snoop]="make test BLOCK=l2 TEST=l2_snoop_any_time SEED=1"
      [l2_link]="make test BLOCK=l2 TEST=l2_random SEED=1"
      [l2_cfg]="make test BLOCK=l2 TEST=l2_random SEED=1"
    )
    declare -A FILE_TESTS=(
      [rtl/rhn_l2_cfg_walk.sv]="make test BLOCK=l2 TEST=l2_flush_waits_for_outstanding_miss SEED=1"
    )
    ;;
  *)
    echo "draw: unknown block $BLOCK" >&2
    exit 2
    ;;
esac

HEADER='# Deliberate test bugs: each row is one fault applied by mutants/run.sh to a copy of rtl/ and dv/
# in the build folder, never to the working tree, and none of them is part of the design.
# Rows are appended by mutants/draw.sh and never rewritten. A row leaves only when it does not build
# or its line is gone. The status column is empty, or holds "test:" and a further test written for
# the row, or "equivalent:" and the proof, or "waived:" and the reason.'
COLUMNS=$'id\tunit\tfile\tline\told\tnew\toperator\tclass\ttest\tstatus'

# reproducible byte stream for shuf, as the coreutils manual suggests
stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null
}

# one output row per logic line and applicable operator:
# file, line, class, operator, old text, new text (both trimmed)
scan() {
  awk -v OFS='\t' -v sq="'" '
    function trim(s) { sub(/^[ \t]+/, "", s); sub(/[ \t]+$/, "", s); return s }
    function nest(s,   i, c, d) {
      d = 0
      for (i = 1; i <= length(s); i++) {
        c = substr(s, i, 1)
        if (c == "(" || c == "{" || c == "[") d++
        else if (c == ")" || c == "}" || c == "]") d--
      }
      return d
    }
    function conditional(s) {
      return s ~ /==|!=|&&|\|\||\?|![^=]|[^<]<[^<]|[^>=-]>[^>]/
    }

    # operators, each on the expression part of the line; "" when it does not apply
    function op_not_drop(e,   i) {
      for (i = 1; i <= length(e); i++)
        if (substr(e, i, 1) == "!" && substr(e, i + 1, 1) != "=")
          return substr(e, 1, i - 1) substr(e, i + 1)
      return ""
    }
    function op_and_or(e,   a, o) {
      a = index(e, "&&"); o = index(e, "||")
      if (a && (!o || a < o)) return substr(e, 1, a - 1) "||" substr(e, a + 2)
      if (o) return substr(e, 1, o - 1) "&&" substr(e, o + 2)
      return ""
    }
    function op_eq_ne(e,   i, c) {
      for (i = 1; i < length(e); i++) {
        c = substr(e, i, 2)
        if ((c == "==" || c == "!=") && substr(e, i + 2, 1) != "=" && substr(e, i - 1, 1) != "=")
          return substr(e, 1, i - 1) (c == "==" ? "!=" : "==") substr(e, i + 2)
      }
      return ""
    }
    function op_rel_edge(e,   i, c, p, n) {
      for (i = 1; i <= length(e); i++) {
        c = substr(e, i, 1); p = substr(e, i - 1, 1); n = substr(e, i + 1, 1)
        if (c != "<" && c != ">") continue
        if (n == c || p == c || p == "-" || p == "=") continue
        if (n == "=") return substr(e, 1, i) substr(e, i + 2)
        return substr(e, 1, i) "=" substr(e, i + 1)
      }
      return ""
    }
    function op_term_drop(e,   a, o, p, j, d, c, s, left, rest) {
      a = index(e, "&&"); o = index(e, "||")
      p = (a && (!o || a < o)) ? a : o
      if (!p) return ""
      d = 0
      for (j = p - 1; j >= 1; j--) {
        c = substr(e, j, 1)
        if (c == ")") d++
        else if (c == "(") { if (d == 0) break; d-- }
        else if (d == 0 && (c == "?" || c == ":" || c == ",")) break
      }
      s = j + 1
      left = trim(substr(e, s, p - s))
      if (left == "" || d != 0) return ""
      rest = substr(e, p + 2); sub(/^[ \t]+/, "", rest)
      return substr(e, 1, s - 1) (s > 1 && substr(e, s - 1, 1) != "(" ? " " : "") rest
    }
    function op_const_flip(e,   b, u, r) {
      b = match(e, "1" sq "b[01]"); r = RSTART
      u = match(e, "(^|[^A-Za-z0-9_])" sq "[01]([^0-9A-Za-z_]|$)")
      if (u) u = RSTART + (substr(e, RSTART, 1) == sq ? 0 : 1)
      if (b && (!u || r < u)) {
        return substr(e, 1, r + 2) (substr(e, r + 3, 1) == "1" ? "0" : "1") substr(e, r + 4)
      }
      if (u) return substr(e, 1, u) (substr(e, u + 1, 1) == "1" ? "0" : "1") substr(e, u + 2)
      return ""
    }
    function op_index_inc(e) {
      if (!match(e, /\[[a-z_][A-Za-z0-9_.]*\]/)) return ""
      return substr(e, 1, RSTART + RLENGTH - 2) " + 1" sq "b1" substr(e, RSTART + RLENGTH - 1)
    }
    function op_inv_drop(e,   i) {
      i = index(e, "~")
      if (!i) return ""
      return substr(e, 1, i - 1) substr(e, i + 1)
    }
    function op_bit_swap(e,   i, c, p, n) {
      for (i = 1; i <= length(e); i++) {
        c = substr(e, i, 1); p = substr(e, i - 1, 1); n = substr(e, i + 1, 1)
        if ((c == "|" || c == "&") && n != c && p != c && n != "=")
          return substr(e, 1, i - 1) (c == "|" ? "&" : "|") substr(e, i + 1)
      }
      return ""
    }
    function op_arith_swap(e,   i, c, p, n, d, before) {
      d = 0
      for (i = 1; i <= length(e); i++) {
        c = substr(e, i, 1); p = substr(e, i - 1, 1); n = substr(e, i + 1, 1)
        if (c == "[") d++
        else if (c == "]") d--
        if (d || (c != "+" && c != "-") || n == c || p == c || n == ">") continue
        before = substr(e, 1, i - 1); sub(/[ \t]+$/, "", before)
        if (before !~ /[A-Za-z0-9_)\]]$/) continue
        return substr(e, 1, i - 1) (c == "+" ? "-" : "+") substr(e, i + 1)
      }
      return ""
    }

    function emit(op, head, mutated) {
      if (mutated == "" || head mutated == text) return
      print FILENAME, FNR, class, op, text, head mutated
    }

    # every applicable operator of the line: kind is cond, assign, proc or cont
    function mutate(kind, head, expr, lhs, blocking,   m, q) {
      if (kind == "cond" && nest(expr) == -1) {
        q = expr; sub(/\)[ ]*begin$/, "", q); sub(/\)$/, "", q)
        m = substr(expr, length(q) + 1)
        if (q != expr) emit("not_cond", head, "!(" q ")" m)
      }
      emit("not_drop", head, op_not_drop(expr))
      emit("and_or", head, op_and_or(expr))
      emit("eq_ne", head, op_eq_ne(expr))
      emit("rel_edge", head, op_rel_edge(expr))
      emit("term_drop", head, op_term_drop(expr))
      emit("const_flip", head, op_const_flip(expr))
      emit("index_inc", head, op_index_inc(expr))
      emit("inv_drop", head, op_inv_drop(expr))
      emit("bit_swap", head, op_bit_swap(expr))
      emit("arith_swap", head, op_arith_swap(expr))
      if (kind == "proc" && !blocking && expr ~ /;$/ && expr != lhs ";")
        emit("stuck_hold", head, lhs ";")
    }

    FNR == 1 { header = 0; asserts = 0; macro = 0; open = 0 }

    {
      line = $0
      sub(/\/\/.*/, "", line)
      text = trim(line)
      if (text == "") next

      # checkers, macros and preprocessor lines
      if (asserts) {
        if (text ~ /^`if/) asserts++
        else if (text ~ /^`endif/) asserts--
        next
      }
      if (text ~ /^`ifdef[ ]+RHN_ASSERTIONS_ON/) { asserts = 1; next }
      if (macro) { macro += nest(text); next }
      if (text ~ /^`/) { macro = nest(text); if (macro < 0) macro = 0; next }

      # module header and port list
      if (text ~ /^module[ ]/) { header = 1; next }
      if (header) { if (text ~ /^\)[ ]*;/) header = 0; next }

      # continuation of an open statement
      if (open) {
        class = (open_class == "control" || conditional(text)) ? "control" : "data"
        mutate("cont", "", text, "", 1)
        if (open_kind == "cond") { open_depth += nest(text); if (open_depth <= 0) open = 0 }
        else if (text ~ /;$/) open = 0
        next
      }

      # if and else if; the reset branch of a register is template, not logic
      if (text ~ /^if[ ]*\(!rst_ni\)/) next
      if (match(text, /^(end[ ]+)?(else[ ]+)?if[ ]*\(/)) {
        class = "control"
        mutate("cond", substr(text, 1, RLENGTH), substr(text, RLENGTH + 1), "", 1)
        open_depth = nest(text)
        if (open_depth > 0) { open = 1; open_kind = "cond"; open_class = class }
        next
      }

      # continuous and procedural assignments, case items included
      label = ""
      body = text
      if (match(body, /^[A-Za-z_][A-Za-z0-9_]*([ ]*,[ ]*[A-Za-z_][A-Za-z0-9_]*)*[ ]*:[ ]+/)) {
        label = substr(body, 1, RLENGTH); body = substr(body, RLENGTH + 1)
      }
      kind = ""
      if (match(body, /^assign[ ]+[^=]*[^=!<>][ ]*=([ ]|$)/) && substr(body, RLENGTH + 1, 1) != "=") {
        kind = "assign"; blocking = 1
      } else if (match(body, /^[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])*(\.[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])*)*[ ]*(<=|=)([ ]|$)/) &&
                 substr(body, RLENGTH + 1, 1) != "=" && body !~ /^(if|for|else|return|case|assign|begin|end)[^A-Za-z0-9_]/) {
        kind = "proc"; blocking = (substr(body, 1, RLENGTH) !~ /<=[ ]*$/)
      }
      if (kind == "") next
      lhs = substr(body, 1, RLENGTH); sub(/(<=|=)[ ]*$/, "", lhs); lhs = trim(lhs); sub(/^assign[ ]+/, "", lhs)
      expr = substr(body, RLENGTH + 1)
      name = lhs; gsub(/\[[^]]*\]/, "", name)
      ctrl = "(^|[_.])(valid|ready|state|phase|en|enable|grant|granted|want|issue|stall|busy|full|empty|done|idle|hit|live|head|tail|sel|match|ack|retry|pending|fire|load|we|write|req|ok|change|last|start|flush|drain|hold|push|pop)([_.]|$)"
      class = (name ~ ctrl || conditional(expr)) ? "control" : "data"
      mutate(kind, label substr(body, 1, RLENGTH), expr, lhs, blocking)
      if (text !~ /;$/) { open = 1; open_kind = "stmt"; open_class = class }
    }
  ' "$@"
}

# The runner finds a line by its text, so a line whose text occurs twice in its file is left out.
applicable() {
  scan "$@" | awk -F'\t' '
    FNR == 1 && FILENAME != "-" { file = FILENAME }
    FILENAME != "-" {
      text = $0; sub(/\/\/.*/, "", text); sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text)
      count[file "\t" text]++
      next
    }
    count[$1 "\t" $5] == 1
  ' "$@" -
}

if [[ ${1:-} == --list ]]; then
  for unit in "${UNITS[@]}"; do
    # shellcheck disable=SC2086
    applicable ${FILES[$unit]} | sed "s/^/$unit\t/"
  done
  exit 0
fi

[[ $# -ge 1 ]] || { echo "usage: $0 [--block slice|l2] [--list] UNIT..." >&2; exit 2; }
for unit in "$@"; do
  [[ -n ${FILES[$unit]:-} ]] || { echo "draw: unknown unit $unit" >&2; exit 2; }
  [[ -n ${TESTS[$unit]:-} ]] || { echo "draw: no catching test for $unit" >&2; exit 2; }
done

if [[ ! -f $TABLE ]]; then
  { echo "$HEADER"; echo "$COLUMNS"; } > "$TABLE"
fi

rows() { grep -v '^#' "$TABLE" | tail -n +2; }

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# logic lines of every unit; a unit with rows has been drawn
: > "$work/counts"
for unit in "${UNITS[@]}"; do
  # shellcheck disable=SC2086
  applicable ${FILES[$unit]} > "$work/$unit.ops"
  lines=$(cut -f1,2 "$work/$unit.ops" | sort -u | wc -l)
  drawn=$(rows | awk -F'\t' -v u="$unit" '$2 == u' | wc -l)
  echo "$unit $lines $drawn" >> "$work/counts"
done

# Shares of the units not drawn yet split what is left of the total in proportion to logic lines,
# with a floor per unit and largest remainders. Control targets split what is left of the control
# total in proportion to the shares.
used=$(rows | wc -l)
used_control=$(rows | awk -F'\t' '$8 == "control"' | wc -l)
awk -v left=$((TOTAL - used)) -v control_left=$((CONTROL_TOTAL - used_control)) -v floor=3 '
  # whole numbers in proportion to weight over the units not fixed, largest remainders first
  function apportion(amount, weight, result,   u, sum, given, best) {
    sum = 0; given = 0
    for (u = 1; u <= n; u++) if (!(u in fixed)) sum += weight[u]
    for (u = 1; u <= n; u++) {
      if (u in fixed) continue
      result[u] = int(amount * weight[u] / sum)
      remainder[u] = amount * weight[u] / sum - result[u]
      given += result[u]
    }
    while (given < amount) {
      best = 0
      for (u = 1; u <= n; u++) if (!(u in fixed) && (best == 0 || remainder[u] > remainder[best])) best = u
      result[best]++; remainder[best] = -1; given++
    }
  }
  $3 == 0 { n++; name[n] = $1; size[n] = $2 }
  END {
    if (n == 0) exit
    do {
      changed = 0
      rest = left
      for (u in fixed) rest -= floor
      apportion(rest, size, share)
      for (u = 1; u <= n; u++) {
        if (!(u in fixed) && share[u] < floor) { fixed[u] = 1; share[u] = floor; changed = 1 }
      }
    } while (changed)
    for (u = 1; u <= n; u++) delete fixed[u]
    apportion(control_left, share, control)
    for (u = 1; u <= n; u++) print name[u], size[u], share[u], control[u]
  }
' "$work/counts" > "$work/shares"

echo "unit logic_lines share control"
cat "$work/shares"

next_id=$(rows | awk -F'\t' '{ sub(/^[a-z]+/, "", $1); if ($1 + 0 > max) max = $1 + 0 } END { print max + 1 }')

for unit in "$@"; do
  read -r _ _ share control < <(awk -v u="$unit" '$1 == u' "$work/shares") || true
  if [[ -z ${share:-} ]]; then
    echo "draw: $unit already has rows, nothing added" >&2
    continue
  fi
  data=$((share - control))

  # one shuffle of the unit's logic lines, then control and data lines in shuffled order
  cut -f1,2,3 "$work/$unit.ops" | sort -u > "$work/$unit.lines"
  shuf --random-source=<(stream "$SEED:$unit") "$work/$unit.lines" > "$work/$unit.order"
  awk -F'\t' -v c="$control" -v d="$data" -v table="$TABLE" '
    BEGIN {
      while ((getline row < table) > 0) {
        if (row ~ /^#/) continue
        split(row, f, "\t"); taken[f[3] "\t" f[4]] = 1
      }
    }
    ($1 "\t" $2) in taken { next }
    { all[++n] = $0; kind[n] = $3 }
    END {
      for (i = 1; i <= n; i++) {
        if (kind[i] == "control" && c > 0) { print all[i]; c--; pick[i] = 1 }
        else if (kind[i] == "data" && d > 0) { print all[i]; d--; pick[i] = 1 }
      }
      for (i = 1; i <= n && c + d > 0; i++) if (!(i in pick)) { print all[i]; if (c > 0) c--; else d-- }
    }
  ' "$work/$unit.order" > "$work/$unit.picked"

  pick=0
  while IFS=$'\t' read -r file line class; do
    pick=$((pick + 1))
    awk -F'\t' -v f="$file" -v l="$line" '$1 == f && $2 == l' "$work/$unit.ops" > "$work/candidates"
    chosen=$(shuf -n 1 --random-source=<(stream "$SEED:$unit:$pick") "$work/candidates")
    IFS=$'\t' read -r _ _ _ operator old new <<< "$chosen"
    printf '%s%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$PREFIX" "$next_id" "$unit" "$file" "$line" "$old" "$new" \
      "$operator" "$class" "${FILE_TESTS[$file]:-${TESTS[$unit]}}" >> "$TABLE"
    echo "$PREFIX$(printf %02d "$next_id") $unit $file:$line $operator $class"
    next_id=$((next_id + 1))
  done < "$work/$unit.picked"
done
