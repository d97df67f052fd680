#!/usr/bin/env bash
# Draws the mutated lines once: every statement line of vox_scan's RTL (and
# the common units it uses), split into control and datapath pools, 15 each,
# by shuf with a fixed random source. Prints file:line<TAB>pool<TAB>text.
set -euo pipefail
cd "$(dirname "$0")/../.."
files=$(grep -v '^+incdir' rtl/vox_scan.f | grep -v 'rtl/vox_scan.v$')
tmp=$(mktemp -d)
trap 'rm -rf "$tmp"' EXIT
# Statement lines: assignments and decisions, not declarations, comments,
# port lists, instance connections or parameter checks.
grep -nE '(<=|[^=!<>]=[^=]|^\s*(if|else if|case)\b|\?)' $files \
  | grep -vE '^\S+:[0-9]+:\s*(//|/\*|\*|input|output|parameter|localparam|wire|reg|integer|genvar|\.)' \
  | grep -vE 'param_error|for \(|\(\*' > "$tmp/candidates" || true
control_re='state|valid|ready|ptr|gray|bin|count|expired|lock|poison|lost|flag|tlr|pop|push|grant|load_slot|accept|drop|rst|older|pending|trip|release|owned|shift|capture|update|instr|activity|full|empty|if \(|case'
awk -F: -v re="$control_re" '{line=$0; sub(/^[^:]+:[0-9]+:/, "", line); pool = (line ~ re) ? "control" : "data"; print $1 ":" $2 "\t" pool "\t" line}' \
  "$tmp/candidates" > "$tmp/pools"
for pool in control data; do
  grep -P "\t$pool\t" "$tmp/pools" \
    | shuf -n 15 --random-source=<(yes 20261219)
done
