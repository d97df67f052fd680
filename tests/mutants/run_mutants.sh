#!/usr/bin/env bash
# Applies each mutant of the tables (tests/mutants/<block>.tsv) to its own
# copy of the tree and runs the make target named for it (mk/mutants.mk first
# runs each of these targets on the unmutated tree, where they must pass). A
# mutant is killed only when its test reports a failing seed that is not a
# time-out; a build error or a wall-clock time-out is no kill. An equivalent
# row names an eqy target, which must prove the mutated copy equal to the
# original file (kept in build/gold/). A table needs 30 rows, at most two
# waived. Copies run JOBS at a time, each one make job with single-threaded
# Verilator builds (VSIM_JOBS=1), so JOBS is the number of cores to use.
# Usage: run_mutants.sh WORKDIR JOBS TABLE... [-- ID...]
set -u
work=$1 jobs=$2
shift 2
tables=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do tables+=("$1"); shift; done
[ "${1:-}" = "--" ] && shift
root=$(cd "$(dirname "$0")/../.." && pwd)
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-900}
bad=0 rows=
for table in "${tables[@]}"; do
  block=$(basename "$table" .tsv)
  own=$(grep -v '^#' "$table" | grep -v '^id	' | grep -v '^[[:space:]]*$' | sed "s/^/$block	/")
  total=$(echo "$own" | grep -c .)
  waived=$(echo "$own" | awk -F'\t' '$9 == "waived"' | grep -c .)
  if [ "$total" -ne 30 ] || [ "$waived" -gt 2 ]; then
    echo "FAIL mutants: $table has $total rows ($waived waived); 30 rows, at most 2 waived"
    bad=1
  fi
  rows+=$own$'\n'
done
rows=$(echo "$rows" | grep -v '^$')
[ -n "$rows" ] || { echo "FAIL mutants: no rows in ${tables[*]}"; exit 1; }

run_one() {
  local block=$1 id=$2 file=$3 line=$4 kind=$5 old=$6 new=$7 target=$8 expect=$9
  local copy=$work/$block/$id log=$work/$block/$id.log
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar --exclude=./build --exclude=./.git -cf - .) | (cd "$copy" && tar -xf -)
  # The old text must occur exactly once on the named line.
  local text count
  text=$(sed -n "${line}p" "$copy/$file")
  count=$(python3 -c 'import sys; print(sys.argv[1].count(sys.argv[2]))' "$text" "$old")
  if [ "$count" != 1 ] || [ "$old" = "$new" ]; then
    echo "$block	$id	$file:$line	$kind	$target	ERROR	old text found $count times on the line	BAD"
    return
  fi
  mkdir -p "$copy/build/gold/$(dirname "$file")"
  cp "$copy/$file" "$copy/build/gold/$file"
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  local start=$SECONDS
  (cd "$copy" && timeout "$MUTANT_TIMEOUT" make -j1 VSIM_JOBS=1 "$target" BUILD=build) >"$log" 2>&1
  local rc=$? result
  if [ $rc -eq 124 ]; then
    result=TIMEOUT
  elif grep -E '^FAIL .* seed=[^ ]+ rc=' "$log" | grep -vq ' rc=124 '; then
    result=KILLED
  elif grep -q '^FAIL .* seed=' "$log"; then
    result=TIMEOUT
  elif grep -q '^FAIL eqy ' "$log"; then
    result=NOT_PROVED
  elif [ $rc -ne 0 ]; then
    result=BUILD_ERROR
  elif grep -q '^PASS eqy ' "$log"; then
    result=PROVED
  elif grep -q '^PASS .* seed=' "$log"; then
    result=SURVIVED
  else
    result=NO_TEST_RUN
  fi
  local verdict=BAD
  case "$expect:$result" in
    killed:KILLED | equivalent:PROVED | waived:SURVIVED) verdict=ok ;;
  esac
  echo "$block	$id	$file:$line	$kind	$target	$result	expected=$expect	$((SECONDS - start)) s	$verdict"
  [ "$verdict" = ok ] && rm -rf "$copy"
}
export -f run_one
export root work

selected=$rows
if [ $# -gt 0 ]; then
  selected=$(echo "$rows" | awk -F'\t' -v ids=" $* " 'index(ids, " " $2 " ")')
  [ -n "$selected" ] || { echo "FAIL mutants: no row has id $*"; exit 1; }
fi
# Top-level targets first: they take longest, so the pool ends evenly.
results=$(echo "$selected" | awk -F'\t' '{ print ($8 ~ /^top-/ ? 0 : 1) "\t" $0 }' | sort -s -k1,1 \
  | cut -f2- | tr '\t' '\037' | xargs -d '\n' -P "$jobs" -I{} bash -c \
  'IFS=$'"'"'\037'"'"' read -r -a f <<< "$1"; run_one "${f[@]}"' _ {})
echo "$results" | sort -V
# Per block: killed, proved equivalent, waived survivors, and every other
# outcome (a survivor not waived, a time-out, a build error) as not_ok.
for block in $(echo "$selected" | cut -f1 | sort -u); do
  echo "$results" | awk -F'\t' -v b="$block" '$1 == b { n++; k += ($6 == "KILLED"); e += ($6 == "PROVED")
    w += ($6 == "SURVIVED" && $NF == "ok"); bad += ($NF != "ok") }
    END { printf "MUTANTS %s total=%d killed=%d equivalent=%d waived=%d not_ok=%d\n", b, n, k, e, w, bad }'
done
good=$(echo "$results" | grep -c '	ok$')
[ "$good" -eq "$(echo "$selected" | grep -c .)" ] && [ $bad -eq 0 ] && echo "PASS mutants" || {
  echo "FAIL mutants"
  exit 1
}
