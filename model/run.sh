#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
mode=check
case "${1:-}" in
  --faults) mode=faults; shift ;;
  --liveness) mode=liveness; shift ;;
  --two-slot) mode=two_slot; shift ;;
esac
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

# DERIVED COPY
# Every row of copies.tsv for the copy is applied in order to its model, and
# each old text must be found exactly once in the text so far.
copyof() {
  awk -F'\t' -v copy="$1" '$1 == copy { print $2; exit }' "$here/copies.tsv"
}

derive() {
  local copy=$1
  perl -e '
    my ($table, $copy, $src) = @ARGV;
    local $/;
    open my $in, "<", $src or die "$src: $!\n";
    my $text = <$in>;
    open my $rows, "<", $table or die "$table: $!\n";
    my $n = 0;
    for (split /\n/, <$rows>) {
      next if /^(#|$)/;
      my ($id, $model, $old, $new) = split /\t/, $_, -1;
      next if $id ne $copy;
      s/\\n/\n/g for $old, $new;
      my $count = () = $text =~ /\Q$old\E/g;
      die "$copy: text to replace found $count times\n" if $count != 1;
      $text =~ s/\Q$old\E/$new/;
      $n++;
    }
    die "$copy: no rows in $table\n" if !$n;
    print $text;
  ' "$here/copies.tsv" "$copy" "$here/$(copyof "$copy").m" >"$out/$copy.m"
}

# EVERY MODEL
# A verifier runs on every core unless MODEL_THREADS says otherwise, and the
# limit is on its own wall time.
status=0
ran=0
if [ $mode = check ]; then
  for model in cancel_msg cancel_pipe cancel_smt cancel_fp; do
    if [ -n "$only" ] && [ "$model" != "$only" ]; then continue; fi
    ran=1
    check "$model" "$here/$model.m" || status=1
  done
  [ $ran = 1 ] || { echo "no model named $only" >&2; exit 1; }
  exit $status
fi

# COPIES OUTSIDE MAKE MODEL
# These take the same checks as the models but no time limit. The liveness
# pass after the search runs on one thread whatever MODEL_THREADS says.
if [ $mode = liveness ] || [ $mode = two_slot ]; then
  if [ $mode = liveness ]; then
    copies="pipe_liveness smt_liveness fp_liveness"
  else
    copies="pipe_two_slot"
  fi
  for copy in $copies; do
    if [ -n "$only" ] && [ "$(copyof "$copy")" != "$only" ]; then continue; fi
    ran=1
    derive "$copy" || { status=1; continue; }
    check "$copy" "$out/$copy.m" || status=1
    if [ $mode = liveness ] && ! grep -q 'remaining liveness constraints' "$out/$copy.log"; then
      echo "$copy: no liveness pass in $out/$copy.log" >&2
      status=1
    fi
  done
  [ $ran = 1 ] || { echo "no copy of $only" >&2; exit 1; }
  exit $status
fi

# PLANTED FAULTS
# A line of faults.tsv holds id, model, expected message, old text and new
# text, with \n standing for a line break. A second argument after the output
# folder runs the faults of one model only. The message "equivalent" means the
# copy must pass with exactly the states of the model itself, because the
# changed line is never reached. A fault may also name a copy of copies.tsv,
# which is then made first.
declare -A base
while IFS=$'\t' read -r id model expect old new; do
  case "$id" in ''|'#'*) continue ;; esac
  if [ -n "$only" ] && [ "$model" != "$only" ]; then continue; fi
  ran=1
  copy=$out/$id.m
  src=$here/$model.m
  if [ ! -f "$src" ]; then
    derive "$model" || { echo "$id: no model or copy $model" >&2; status=1; continue; }
    src=$out/$model.m
  fi
  export OLD NEW
  OLD=$(printf '%b' "$old")
  NEW=$(printf '%b' "$new")
  if [ "$(perl -0ne '$n = () = /\Q$ENV{OLD}\E/g; print $n' "$src")" != 1 ]; then
    echo "$id: text to replace not found exactly once" >&2
    status=1
    continue
  fi
  perl -0pe 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$src" >"$copy"
  if [ "$expect" = equivalent ] && [ -z "${base[$model]:-}" ]; then
    if ! check "$model" "$src" >/dev/null; then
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
[ $ran = 1 ] || { echo "no faults of $only" >&2; exit 1; }
exit $status
