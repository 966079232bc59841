#!/usr/bin/env bash
# Runs every task of every dv/formal/*.sby file in its own folder, in
# parallel, and prints one RESULT line per task. Only a PASS from sby counts.
set -u
out=${1:?output folder}
jobs=${JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-900}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)

run_one() {
  local here=$1 out=$2 limit=$3 file task name dir status
  read -r file task <<< "$4"
  name=formal_$(basename "$file" .sby)${task:+_$task}
  dir=$out/$name
  rm -rf "$dir"
  (cd "$here" && timeout "$limit" sby -f -d "$dir" "$file" $task) > "$out/$name.log" 2>&1
  status=$(awk 'NR == 1 { print $1 }' "$dir/status" 2> /dev/null)
  if [ "$status" = PASS ]; then
    echo "RESULT PASS $name"
  else
    echo "RESULT FAIL $name (${status:-no status}, see $name.log)"
  fi
}
export -f run_one

shopt -s nullglob
files=("$here"/*.sby)
if [ ${#files[@]} = 0 ]; then
  echo "RESULT FAIL formal (no .sby file)"
  exit 1
fi

# One line per task, or per file when it has no tasks
for file in "${files[@]}"; do
  base=$(basename "$file")
  tasks=$(cd "$here" && sby --dumptasks "$base")
  if [ -n "$tasks" ]; then
    for task in $tasks; do echo "$base $task"; done
  else
    echo "$base"
  fi
done | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_one "$@"' _ "$here" "$out" "$limit" {} \
  | tee "$out/results.txt"

! grep -q '^RESULT FAIL' "$out/results.txt"
