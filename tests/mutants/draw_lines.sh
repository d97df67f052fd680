#!/usr/bin/env bash
# Draws the lines to mutate in a block: the statement lines (assignments,
# declarations with an assignment, decisions) of every RTL file of
# rtl/<block>.f, common units included, in a control and a datapath pool.
# Each file gets a share of the 30 lines in proportion to its statement
# lines, at least one; 15 control and 15 datapath overall. Each share is
# drawn by shuf with a fixed random source made from the seed, the file and
# the pool. Prints file:line<TAB>pool<TAB>text.
# Usage: draw_lines.sh [-s SEED] [-x TABLE] [-f FILE -p POOL -n COUNT] BLOCK
# -x leaves out the lines of a mutant table; -f/-p/-n draw COUNT lines of one
# file's pool only (a row redrawn from its unit).
set -euo pipefail
seed=20261219 table=/dev/null file= pool= count=
while getopts s:x:f:p:n: opt; do
  case $opt in
    s) seed=$OPTARG ;; x) table=$(realpath "$OPTARG") ;; f) file=$OPTARG ;;
    p) pool=$OPTARG ;; n) count=$OPTARG ;; *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
block=${1:?usage: draw_lines.sh [-s SEED] [-x TABLE] [-f FILE -p POOL -n COUNT] BLOCK}
cd "$(dirname "$0")/../.."
files=$(grep -v '^+incdir' "rtl/$block.f")
tmp=$(mktemp -d)
trap 'rm -rf "$tmp"' EXIT
control_re='state|valid|ready|ptr|gray|bin|count|expired|lock|poison|lost|flag|tlr|pop|push|grant|load_slot|accept|drop|rst|older|pending|trip|release|owned|shift|capture|update|instr|activity|full|empty|fault|req|ack|send|busy|inflight|resync|stale|commit|clear|start|done'
# Control: a decision, or a name with one of these words. Not statements:
# comments, ports, parameters and constants, declarations
# without an assignment, instance connections, generate loops, attributes and
# parameter checks.
awk -v re="$control_re" -v used="$table" '
  BEGIN { FS = "\t"; while ((getline row < used) > 0) if (row !~ /^#/) { split(row, col, "\t"); skip[col[2] ":" col[3]] = 1 } }
  { code = $0; sub(/\/\/.*/, "", code) }
  code ~ /^[ \t]*(\/\*|\*|input|output|inout|parameter|localparam|reg|integer|genvar|\.|`)/ { next }
  FNR == 1 || code ~ /^[ \t]*(end|generate)([^a-z_]|$)/ { block_start = FNR }
  code ~ /param_error/ { for (back = block_start; back < FNR; back++) delete pick[FILENAME ":" back] }
  code ~ /param_error|for \(|\(\*/ || (FILENAME ":" FNR) in skip { next }
  code ~ /(<=|[^=!<>]=[^=]|(^|[^a-z0-9_])(if|case[zx]?) *\(|\?)/ {
    order[++lines] = FILENAME ":" FNR
    control = code ~ ("(^|[^a-z])(" re ")") || code ~ /(^|[^a-z0-9_])(if|case[zx]?) *\(/
    pick[FILENAME ":" FNR] = (control ? "control" : "data") "\t" $0
  }
  END { for (i = 1; i <= lines; i++) if (order[i] in pick) print order[i] "\t" pick[order[i]] }' $files > "$tmp/pools"
draw() { # file pool count
  awk -F'\t' -v f="$1" -v p="$2" 'index($1, f ":") == 1 && $2 == p' "$tmp/pools" \
    | shuf -n "$3" --random-source=<(yes "$seed:$1:$2")
}
if [ -n "$file" ]; then
  draw "$file" "${pool:?-p POOL}" "${count:?-n COUNT}"
  exit
fi
# Shares: at least one a file, the rest by largest remainder of 30 x its
# statement lines / all; then each share split into control and datapath by
# its own ratio, adjusted so that 15 of the 30 are control. Files in list order.
awk -F'\t' '{ split($1, at, ":"); if (!(at[1] in n)) name[++units] = at[1]; n[at[1]]++; c[at[1]] += ($2 == "control"); all++ }
  function adjust(want, have, lo, hi, ideal, q,   i, best, step) {
    while (have != want) {
      best = 0; step = have < want ? 1 : -1
      for (i = 1; i <= units; i++)
        if ((step > 0 ? q[i] < hi[i] : q[i] > lo[i]) && (!best || step * (ideal[i] - q[i]) > step * (ideal[best] - q[best]))) best = i
      if (!best) { print "draw_lines.sh: no split of the draw fits" > "/dev/stderr"; exit 1 }
      q[best] += step; have += step
    }
  }
  END {
    for (i = 1; i <= units; i++) { f = name[i]; ideal[i] = 30 * n[f] / all; q[i] = int(ideal[i]); if (q[i] < 1) q[i] = 1
      lo[i] = 1; hi[i] = n[f]; sum += q[i] }
    adjust(30, sum, lo, hi, ideal, q)
    for (i = 1; i <= units; i++) { f = name[i]; cideal[i] = q[i] * c[f] / n[f]; cq[i] = int(cideal[i] + 0.5)
      clo[i] = q[i] - (n[f] - c[f]); if (clo[i] < 0) clo[i] = 0; chi[i] = q[i] < c[f] ? q[i] : c[f]
      cq[i] = cq[i] < clo[i] ? clo[i] : (cq[i] > chi[i] ? chi[i] : cq[i]); csum += cq[i] }
    adjust(15, csum, clo, chi, cideal, cq)
    for (i = 1; i <= units; i++) print name[i], cq[i], q[i] - cq[i]
  }' "$tmp/pools" > "$tmp/shares"
for pool_name in control data; do
  while read -r unit controls datas; do
    share=$([ "$pool_name" = control ] && echo "$controls" || echo "$datas")
    [ "$share" -eq 0 ] || draw "$unit" "$pool_name" "$share"
  done < "$tmp/shares"
done
