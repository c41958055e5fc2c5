#!/bin/sh
# Runs every protocol model configuration, or the ones named as arguments. A configuration
# marked pass must finish with no error, and one marked with a message must stop on exactly
# that counterexample. Any other result, a build failure or a run past the time limit fails.

set -u

here=$(cd "$(dirname "$0")" && pwd)
out=${MODEL_OUT:-$here/../build/model}
limit=${MODEL_LIMIT:-300}
threads=${MODEL_THREADS:-$(nproc)}
checker=${RUMUR:-rumur}
cc=${CC:-cc}

mkdir -p "$out" || exit 1
if ! command -v "$checker" > /dev/null 2>&1; then
  echo "FAIL model checker '$checker' not found"
  exit 1
fi

# name | model | expected result | constant overrides
# the message-level model runs at one read and one write in flight, except in the order
# run, and at one stored unit per granule where the run also injects errors or maintenance
host='READS=1 WRITES=1 VALUES=2 MNT_FLUSH=false MNT_ZERO=false GATHER_ERRORS=0 WRITE_ERRORS=0'
small='READS=1 WRITES=1 VALUES=2 MAX_SIZE=1 SECTORS=3 SUB_BLOCKS=2'
error="$small ENTRIES=1 MNT_FLUSH=false MNT_ZERO=false WRITE_ERRORS=0"
fullwrite="$error PARTIAL_WRITES=false"
oneline="$error LINES=1"
zero="$small SECTORS=2 LINES=1 PARTIAL_WRITES=false MNT_FLUSH=false GATHER_ERRORS=0 WRITE_ERRORS=0"
flush="$small SECTORS=2 LINES=1 PARTIAL_WRITES=false MNT_ZERO=false GATHER_ERRORS=0"
order="$small LINES=1 PARTIAL_WRITES=false ENTRIES=1 READS=2 WRITES=2 MNT_FLUSH=false MNT_ZERO=false GATHER_ERRORS=0 WRITE_ERRORS=0"
tagpipe='TAG_PIPE=true WRITE_PIPE=false MAX_OPS=8'
wrpipe='TAG_PIPE=false WRITE_PIPE=true'

runs() {
  cat <<EOF
granule_host|granule|pass|$host
granule_error|granule|pass|$error
granule_zero|granule|pass|$zero
granule_flush|granule|pass|$flush
granule_order|granule|pass|$order
pipeline_tag|pipeline|pass|$tagpipe
pipeline_write|pipeline|pass|$wrpipe
dr01|granule|deadlock|$order FIX_DR01=false
dr02|granule|deadlock|$host FIX_DR02=false
dr03|granule|deadlock|$host FIX_DR03=false
dr04|granule|fill returned stale data|$error GATHER_ERRORS=0 FIX_DR04=false
dr06|granule|deadlock|$zero FIX_DR06=false
dr08|granule|deadlock|$fullwrite FIX_DR08=false
dr09|granule|fill returned stale data|$flush FIX_DR09=false
dr10|granule|invariant "claims balanced" failed|$host FIX_DR10=false
dr15|granule|fill returned stale data|$zero FIX_DR15=false
wb_state|granule|fill returned stale data|$zero FIX_WB_STATE=false
zero_pass|granule|deadlock|$zero FIX_ZERO_PASS=false
invalidate_held|granule|deadlock|$flush FIX_ZERO_PASS=false
write_error|granule|invariant "sector owned once" failed|$flush FIX_WRITE_ERROR=false
tag_poison|granule|read of a poisoned granule returned data|$fullwrite FIX_TAG_POISON=false
fill_error_claim|granule|invariant "claims balanced" failed|$oneline FIX_FILL_ERROR_CLAIM=false
merge_before_wb|granule|invariant "host writes stay dirty" failed|$host FIX_MERGE_BEFORE_WB=false
invalidate_read|granule|deadlock|$flush FIX_INVALIDATE_READ=false
set_replay|pipeline|a granule was given a second tag|$tagpipe FIX_SET_REPLAY=false
write_bypass|pipeline|invariant "one entry per granule" failed|$wrpipe FIX_WRITE_BYPASS=false
wb_stall|pipeline|invariant "written lines are dirty" failed|$wrpipe FIX_WB_STALL=false
line_stall|pipeline|merge read a stale line|$wrpipe FIX_LINE_STALL=false
EOF
}

# sets "NAME: value;" constants; an override that matches nothing is an error
configure() {
  from=$1
  to=$2
  shift 2
  cp "$from" "$to" || return 1
  for setting in "$@"; do
    constant=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $constant: .*;" "$to"; then
      echo "no constant $constant in $from"
      return 1
    fi
    sed -i "s/^  $constant: .*;/  $constant: $value;/" "$to" || return 1
  done
}

failed=0
filter=" $* "
printf '%-18s %-12s %10s %8s  %s\n' run expected states seconds result
for line in $(runs | tr ' ' '~'); do
  line=$(echo "$line" | tr '~' ' ')
  name=$(echo "$line" | cut -d'|' -f1)
  model=$(echo "$line" | cut -d'|' -f2)
  expect=$(echo "$line" | cut -d'|' -f3)
  settings=$(echo "$line" | cut -d'|' -f4)
  case $filter in
    "  ") ;;
    *" $name "*) ;;
    *) continue ;;
  esac

  case $model in
    granule) deadlock=stuttering ;;
    *) deadlock=stuck ;;
  esac

  # shellcheck disable=SC2086
  if ! configure "$here/$model.m" "$out/$name.m" $settings > "$out/$name.log" 2>&1 \
     || ! "$checker" --threads "$threads" --pack-state off --deadlock-detection "$deadlock" \
            --output "$out/$name.c" "$out/$name.m" >> "$out/$name.log" 2>&1 \
     || ! "$cc" -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >> "$out/$name.log" 2>&1; then
    printf '%-18s %-12s %10s %8s  %s\n' "$name" "-" "-" "-" "FAIL build, see $out/$name.log"
    failed=1
    continue
  fi

  start=$(date +%s)
  timeout "$limit" "$out/$name" > "$out/$name.out" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -Eo '^[[:space:]]*[0-9]+ states' "$out/$name.out" | tail -1 | tr -dc '0-9')
  states=${states:-?}

  if [ "$status" -eq 124 ]; then
    result="FAIL time limit of $limit s"
    failed=1
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$out/$name.out"; then
      result=pass
    else
      result="FAIL $(grep -m1 -A2 'error trace for the error' "$out/$name.out" | sed -n 3p | sed 's/^[[:space:]]*//')"
      failed=1
    fi
  else
    if [ "$status" -ne 0 ] && grep -q "$expect" "$out/$name.out"; then
      result="reproduced"
    else
      result="FAIL expected: $expect"
      failed=1
    fi
  fi
  label=pass
  [ "$expect" = pass ] || label=counterexample
  printf '%-18s %-12s %10s %8s  %s\n' "$name" "$label" "$states" "$seconds" "$result"
done

exit $failed
