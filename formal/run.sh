#!/bin/sh
# usage: sh formal/run.sh BUILD_DIR (FORMAL_JOBS tasks at a time, 2 by default)
set -u

if [ "${1:-}" = "--one" ]; then
  build=$2 name=$3 task=$4
  here=$(cd "$(dirname "$0")" && pwd)
  (cd "$here" && sby -f -d "$build/${name}_$task" "$name.sby" "$task" > "$build/${name}_$task.log" 2>&1)
  rc=$?
  if [ "$rc" -eq 0 ] && grep -q "DONE (PASS" "$build/${name}_$task.log"; then
    echo "PASS ${name}_$task"
  else
    echo "FAIL ${name}_$task (sby exit $rc, log $build/${name}_$task.log)"
    grep -E "failed assertion|summary: engine|DONE" "$build/${name}_$task.log" | sed 's/^/  /'
  fi > "$build/${name}_$task.result"
  exit 0
fi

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

# each task starts as soon as a slot is free
xargs -P "${FORMAL_JOBS:-2}" -L 1 sh "$0" --one "$build" < "$jobs_file"

status=0
while read -r name task; do
  cat "$build/${name}_$task.result"
  grep -q "^PASS" "$build/${name}_$task.result" || status=1
done < "$jobs_file"

exit $status
