#!/bin/sh
# usage: sh formal/run.sh BUILD_DIR
set -u

build=${1:?usage: run.sh BUILD_DIR}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)

command -v sby >/dev/null 2>&1 || { echo "FAIL formal: sby not found"; exit 1; }

jobs_file="$build/jobs.txt"
: > "$jobs_file"
for sby_file in "$here"/*.sby; do
  name=$(basename "$sby_file" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$sby_file" | grep -v '^\[' | awk 'NF { print $1 }')
  [ -n "$tasks" ] || { echo "FAIL $name: no tasks"; exit 1; }
  for task in $tasks; do
    echo "$name $task" >> "$jobs_file"
  done
done

run_one() {
  (cd "$here" && sby -f -d "$build/$1_$2" "$1.sby" "$2" > "$build/$1_$2.log" 2>&1)
  rc=$?
  if [ "$rc" -eq 0 ] && grep -q "DONE (PASS" "$build/$1_$2.log"; then
    echo "PASS $1_$2"
  else
    echo "FAIL $1_$2 (sby exit $rc, log $build/$1_$2.log)"
    grep -E "failed assertion|summary: engine|DONE" "$build/$1_$2.log" | sed 's/^/  /'
  fi
}

running=0
while read -r name task; do
  run_one "$name" "$task" > "$build/${name}_$task.result" &
  running=$((running + 1))
  if [ "$running" -ge 2 ]; then
    wait
    running=0
  fi
done < "$jobs_file"
wait

status=0
while read -r name task; do
  cat "$build/${name}_$task.result"
  grep -q "^PASS" "$build/${name}_$task.result" || status=1
done < "$jobs_file"

exit $status
