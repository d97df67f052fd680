#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to its own copy of the tree and runs the
# make target named for it (mk/mutants.mk first runs each of these targets on
# the unmutated tree, where they must pass). A mutant is killed only when its test
# reports a failing seed that is not a time-out; a build error or a wall-clock
# time-out is no kill. An equivalent row names an eqy target, which must prove
# the mutated copy equal to the original file (kept in build/gold/).
# Usage: run_mutants.sh TABLE WORKDIR JOBS [ID...]
set -u
table=$1 work=$2 jobs=$3
shift 3
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$work"
rows=$(grep -v '^#' "$table" | grep -v '^id	' | grep -v '^[[:space:]]*$')
[ -n "$rows" ] || { echo "FAIL mutants: no rows in $table"; exit 1; }

run_one() {
  local id=$1 file=$2 line=$3 kind=$4 old=$5 new=$6 target=$7 expect=$8
  local copy=$work/$id log=$work/$id.log
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar --exclude=./build --exclude=./.git -cf - .) | (cd "$copy" && tar -xf -)
  # The old text must occur exactly once on the named line.
  local text count
  text=$(sed -n "${line}p" "$copy/$file")
  count=$(python3 -c 'import sys; print(sys.argv[1].count(sys.argv[2]))' "$text" "$old")
  if [ "$count" != 1 ] || [ "$old" = "$new" ]; then
    echo "$id	$file:$line	$kind	$target	ERROR	old text found $count times on the line	BAD"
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
  (cd "$copy" && timeout 900 make -j2 "$target" BUILD=build) >"$log" 2>&1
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
  echo "$id	$file:$line	$kind	$target	$result	expected=$expect	$verdict"
  [ "$verdict" = ok ] && rm -rf "$copy"
}
export -f run_one
export root work

selected=$rows
if [ $# -gt 0 ]; then
  selected=$(echo "$rows" | awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")')
  [ -n "$selected" ] || { echo "FAIL mutants: no row has id $*"; exit 1; }
fi
results=$(echo "$selected" | tr '\t' '\037' | xargs -d '\n' -P "$jobs" -I{} bash -c \
  'IFS=$'"'"'\037'"'"' read -r -a f <<< "$1"; run_one "${f[@]}"' _ {})
echo "$results" | sort -V
total=$(echo "$selected" | wc -l)
good=$(echo "$results" | grep -c '	ok$')
count() { echo "$selected" | awk -F'\t' -v e="$1" '$8 == e' | wc -l; }
echo "MUTANTS total=$total killed=$(echo "$results" | grep -c '	KILLED	')" \
  "equivalent=$(count equivalent) waived=$(count waived) as_expected=$good"
[ "$good" -eq "$total" ] && echo "PASS mutants" || { echo "FAIL mutants"; exit 1; }
