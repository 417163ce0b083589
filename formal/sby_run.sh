#!/usr/bin/env bash
# =============================================================================
# sby_run.sh : run one proof task and print its result line
# =============================================================================
#
# Usage: sby_run.sh SBY_FILE TASK OUT_DIR TIMEOUT_S
# TASK is "-" for a file without tasks. The exit code is 0 only for a pass.

set -u

sby_file=$1
task=$2
out_dir=$3
limit=$4

name=$(basename "$sby_file" .sby)
[ "$task" != "-" ] && name="$name:$task"
work="$out_dir/$(echo "$name" | tr ':' '_')"
log="$work.log"

# Mode, depth and engine of this task. A line of the form "task: key value"
# holds for that task only and wins over a plain "key value".
opt() {
  awk -v t="$task:" -v sect="$1" -v key="$2" '
    /^\[/ { in_sect = ($0 == "[" sect "]"); next }
    !in_sect || NF == 0 { next }
    sect == "engines" && $1 == t { own = $2; next }
    sect == "engines" && $1 !~ /:$/ && plain == "" { plain = $1; next }
    $1 == t && $2 == key { own = $3; next }
    $1 == key { plain = $2 }
    END { print (own != "" ? own : plain) }' "$sby_file"
}
mode=$(opt options mode)
depth=$(opt options depth)
engine=$(opt engines -)
[ -z "$depth" ] && depth=20

rm -rf "$work"
start=$(date +%s)
args=(-f -d "$work" "$(basename "$sby_file")")
[ "$task" != "-" ] && args+=("$task")
( cd "$(dirname "$sby_file")" && timeout "$limit" sby "${args[@]}" ) > "$log" 2>&1
rc=$?
secs=$(( $(date +%s) - start ))

status=$(cat "$work/status" 2>/dev/null | awk '{ print $1 }')
[ $rc -eq 124 ] && status=TIMEOUT
[ -z "$status" ] && status=ERROR

# what a pass means for this engine and mode
case "$mode:$engine" in
  prove:abc)   scope="unbounded" ;;
  prove:*)     scope="k-induction, depth $depth" ;;
  *)           scope="bounded, depth $depth" ;;
esac

case "$status" in
  PASS) result="proved" ; [ "$mode" = "bmc" ] && result="bounded" ;;
  *)    result="$status" ;;
esac

printf '%-28s %-8s %-28s %4ss\n' "$name" "$result" "$scope" "$secs"
if [ "$status" != "PASS" ]; then
  grep -E "failed assertion|Assert failed|ERROR" "$log" | head -n 5 | sed 's/^/    /'
  exit 1
fi
exit 0
