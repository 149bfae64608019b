#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
mode=check
if [ "${1:-}" = "--faults" ]; then mode=faults; shift; fi
out=$(mkdir -p "${1:-build/model}" && cd "${1:-build/model}" && pwd)
only=${2:-}
threads=${MODEL_THREADS:-0}
limit=300

command -v rumur >/dev/null || { echo "rumur not found (Debian package rumur)" >&2; exit 1; }
command -v cc >/dev/null || { echo "no C compiler" >&2; exit 1; }

# ONE MODEL
check() {
  local name=$1 src=$2 log=$out/$1.log rc
  rm -f "$out/$name" "$out/$name.c" "$log"
  rumur --deadlock-detection stuck --threads "$threads" --output "$out/$name.c" "$src" || return 2
  cc -std=gnu11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread || return 2
  rc=0
  TIMEFORMAT='%R %U'
  { time "$out/$name" >"$log" 2>&1 || rc=$?; } 2>"$out/$name.time"
  read -r wall cpu <"$out/$name.time"
  secs=${wall%.*}
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1 || true)
  if [ -z "$states" ]; then
    echo "$name: no result in $log" >&2
    return 2
  fi
  if [ $rc -eq 0 ] && grep -q 'No error found' "$log"; then
    if [ "$mode" = check ] && [ "$secs" -gt "$limit" ]; then
      echo "$name: FAIL, $states, ${wall} s (CPU ${cpu} s), past the limit of ${limit} s"
      return 1
    fi
    echo "$name: pass, $states, ${wall} s (CPU ${cpu} s)"
    return 0
  fi
  echo "$name: FAIL, $states, ${wall} s (CPU ${cpu} s), see $log"
  return 1
}

# EVERY MODEL
# A verifier runs on every core unless MODEL_THREADS says otherwise, and the
# limit is on its own wall time.
status=0
if [ $mode = check ]; then
  for model in cancel_msg cancel_pipe cancel_smt; do
    check "$model" "$here/$model.m" || status=1
  done
  exit $status
fi

# PLANTED FAULTS
# A line of faults.tsv holds id, model, expected message, old text and new
# text, with \n standing for a line break. A second argument after the output
# folder runs the faults of one model only. The message "equivalent" means the
# copy must pass with exactly the states of the model itself, because the
# changed line is never reached.
declare -A base
while IFS=$'\t' read -r id model expect old new; do
  case "$id" in ''|'#'*) continue ;; esac
  if [ -n "$only" ] && [ "$model" != "$only" ]; then continue; fi
  copy=$out/$id.m
  export OLD NEW
  OLD=$(printf '%b' "$old")
  NEW=$(printf '%b' "$new")
  if [ "$(perl -0ne '$n = () = /\Q$ENV{OLD}\E/g; print $n' "$here/$model.m")" != 1 ]; then
    echo "$id: text to replace not found exactly once" >&2
    status=1
    continue
  fi
  perl -0pe 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$here/$model.m" >"$copy"
  if [ "$expect" = equivalent ] && [ -z "${base[$model]:-}" ]; then
    if ! check "$model" "$here/$model.m" >/dev/null; then
      echo "$id: $model itself does not pass, see $out/$model.log"
      status=1
      continue
    fi
    base[$model]=${states%% states*}
  fi
  rc=0
  check "$id" "$copy" >/dev/null || rc=$?
  if [ "$expect" = equivalent ]; then
    if [ $rc -eq 0 ] && [ "${states%% states*}" = "${base[$model]}" ]; then
      echo "$id: equivalent (${base[$model]} states)"
    else
      echo "$id: NOT EQUIVALENT ($states, model ${base[$model]} states)"
      status=1
    fi
  elif [ $rc -eq 1 ] && grep -qF -- "$expect" "$out/$id.log"; then
    echo "$id: caught ($expect)"
  else
    echo "$id: NOT CAUGHT (wanted: $expect)"
    status=1
  fi
done <"$here/faults.tsv"
exit $status
