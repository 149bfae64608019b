#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
mode=check
if [ "${1:-}" = "--faults" ]; then mode=faults; shift; fi
out=$(mkdir -p "${1:-build/model}" && cd "${1:-build/model}" && pwd)

command -v rumur >/dev/null || { echo "rumur not found (Debian package rumur)" >&2; exit 1; }
command -v cc >/dev/null || { echo "no C compiler" >&2; exit 1; }

# ONE MODEL
check() {
  local name=$1 src=$2 log=$out/$1.log start rc
  rm -f "$out/$name" "$out/$name.c" "$log"
  rumur --deadlock-detection stuck --output "$out/$name.c" "$src" || return 2
  cc -std=gnu11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread || return 2
  start=$(date +%s)
  rc=0
  "$out/$name" >"$log" 2>&1 || rc=$?
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1 || true)
  secs=$(($(date +%s) - start))
  if [ -z "$states" ]; then
    echo "$name: no result in $log" >&2
    return 2
  fi
  if [ $rc -eq 0 ] && grep -q 'No error found' "$log"; then
    echo "$name: pass, $states, ${secs} s"
    return 0
  fi
  echo "$name: FAIL, $states, ${secs} s, see $log"
  return 1
}

# BOTH MODELS
status=0
if [ $mode = check ]; then
  for model in cancel_msg cancel_pipe; do
    check "$model" "$here/$model.m" || status=1
  done
  exit $status
fi

# PLANTED FAULTS
# A line of faults.tsv holds id, model, expected message, old text and new
# text, with \n standing for a line break. The message "equivalent" means the
# copy must pass with exactly the states of the model itself, because the
# changed line is never reached.
declare -A base
while IFS=$'\t' read -r id model expect old new; do
  case "$id" in ''|'#'*) continue ;; esac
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
