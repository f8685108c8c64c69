#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each planted fault to a copy and run its test
# ============================================================================
# A row counts only when its unit is marked for CI in units.tsv. A fault is
# killed when its test fails by a check, an assertion or the cycle watchdog. A
# failed copy, a build error, a full disk or a wall-clock time-out is reported
# and is never a kill.
# MUTANT_IDS, a list of ids separated by spaces, runs those rows alone.
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${1:-$root/build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
pick=" ${MUTANT_IDS:-} "
mkdir -p "$out"

# Unchanged model files of every copy come from one compiler cache.
export OBJCACHE=${OBJCACHE-$(command -v ccache)}
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 test=$5 old=$6 new=$7
  local copy=$out/m$id
  rm -rf "$copy"
  mkdir -p "$copy"
  if ! (cd "$root" && tar cf - Makefile rtl dv) | (cd "$copy" && tar xf -); then
    echo "broken $id $unit copy failed"
    return
  fi
  if ! "$copy/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    echo "gone $id $unit line $file:$line no longer holds the drawn text"
    return
  fi
  local target=${test%%:*} name=${test#*:}
  local cmd
  if [ "$target" = unit ]; then
    cmd=(make -C "$copy/dv/unit/$name" run BUILD="$copy/build" JOBS=1)
  else
    cmd=(make -C "$copy/dv" run TEST="$name" BUILD="$copy/build" JOBS=1)
  fi
  CCACHE_BASEDIR=$copy /usr/bin/time -o "$out/m$id.time" -f "%e %U %S" \
    timeout 1800 "${cmd[@]}" >"$copy/run.log" 2>&1
  local rc=$?
  if [ $rc -eq 124 ]; then
    echo "timeout $id $unit wall-clock time-out, not a kill"
  elif grep -rqs --include="*.log" "No space left on device" "$copy/run.log" "$copy/build"; then
    echo "broken $id $unit ran out of disk space, see m$id/run.log"
  elif grep -q "^FAIL build" "$copy/run.log" ||
       { grep -qE "Exiting due to [0-9]+ error|error: " "$copy/run.log" &&
         ! grep -qE "^(PASS|FAIL)|Assertion failed|watchdog" "$copy/run.log"; }; then
    echo "broken $id $unit does not build, see m$id/run.log"
  elif [ $rc -ne 0 ] && grep -qE "FAIL|Assertion failed|watchdog|%Fatal" "$copy/run.log"; then
    local why
    why=$(grep -m1 -E "ERROR|FAIL|Assertion failed|watchdog|%Fatal" "$copy/run.log" | cut -c1-160)
    echo "killed $id $unit by $test, first report: $why"
    rm -rf "$copy"
  elif [ $rc -eq 0 ]; then
    echo "survived $id $unit $test"
  else
    echo "broken $id $unit failed with no kill report, see m$id/run.log"
  fi
}
export -f run_one
export out root

declare -A in_ci
while IFS=$'\t' read -r unit test paths ci; do
  case "$unit" in \#*|"") continue ;; esac
  in_ci[$unit]=$ci
done < "$here/units.tsv"

declare -A known
if [ -f "$here/known_survivors.tsv" ]; then
  while IFS=$'\t' read -r id reason; do
    case "$id" in \#*|"") continue ;; esac
    known[$id]=$reason
  done < "$here/known_survivors.tsv"
fi

declare -A waived
if [ -f "$here/waivers.tsv" ]; then
  while IFS=$'\t' read -r id reason; do
    case "$id" in \#*|"") continue ;; esac
    waived[$id]=$reason
  done < "$here/waivers.tsv"
fi

# The first row of every unit goes ahead of the others, so that the later
# copies of a unit find its unchanged files in the compiler cache.
declare -A queued
: > "$out/rows.first"
: > "$out/rows.rest"
while IFS=$'\t' read -r id unit file line op kind test old new; do
  case "$id" in \#*|"") continue ;; esac
  if [ "$pick" != "  " ] && [[ "$pick" != *" $id "* ]]; then
    continue
  fi
  if [ "${in_ci[$unit]:-no}" = yes ]; then
    queue=rest
    [ -z "${queued[$unit]:-}" ] && queue=first
    queued[$unit]=1
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$test" "$old" "$new" >> "$out/rows.$queue"
  else
    echo "mutant $id ($unit): not run, the unit is not in CI yet (see units.tsv)"
  fi
done < "$here/table.tsv"

cat "$out/rows.first" "$out/rows.rest" > "$out/rows"
xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _ < "$out/rows" > "$out/results"

failed=0
while read -r verdict id unit rest; do
  t=$(tail -1 "$out/m$id.time" 2>/dev/null | awk '{printf "%.0f s, cpu %.0f s", $1, $2 + $3}')
  [ -n "$t" ] && rest="$rest ($t)"
  case "$verdict" in
    killed) echo "mutant $id ($unit): killed $rest" ;;
    survived)
      if [ -n "${waived[$id]:-}" ]; then
        echo "mutant $id ($unit): survived, waived: ${waived[$id]}"
      elif [ -n "${known[$id]:-}" ]; then
        echo "mutant $id ($unit): survived, listed as a known issue: ${known[$id]}"
      else
        echo "mutant $id ($unit): FAIL, survived $rest"
        failed=1
      fi ;;
    *) echo "mutant $id ($unit): FAIL, $verdict: $rest"; failed=1 ;;
  esac
done < <(sort -n -k2 "$out/results")
echo "mutants: $(grep -c '^killed' "$out/results") killed of $(grep -c . "$out/results") run"
exit $failed
