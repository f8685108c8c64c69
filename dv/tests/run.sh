#!/usr/bin/env bash
# ============================================================================
# run.sh : run the top-level test list and summarize
# ============================================================================
set -u
list=$1
known="$(dirname "$list")/known_failures.txt"
out="$BUILD/results"
mkdir -p "$out"
rm -f "$out"/*.res "$out"/*.log

# one line of the list: index, build, test, plusargs
run_one() {
  local n=$1 build=$2 test=$3
  shift 3
  local args="$*"
  [ -n "${SEED:-}" ] && args="$args +seed=$SEED"
  local log="$out/$n.$build.$test.log"
  (cd "$BUILD/$build" && ./Vshn_tb_top +test="$test" $args > "$log" 2>&1)
  local line
  line=$(grep -m1 "^TEST $test " "$log")
  if [ -z "$line" ]; then
    echo "FAIL $build $test $args (no result line, see $log)" > "$out/$n.res"
  else
    echo "$line" | awk -v b="$build" -v t="$test" -v a="$args" \
      '{r=$3; $1=$2=$3=""; sub(/^ +/,""); print r, b, t, a, $0}' > "$out/$n.res"
  fi
}
export -f run_one
export out BUILD SEED

grep -v '^\s*#' "$list" | grep -v '^\s*$' | awk -v only="${ONLY:-}" \
  'only == "" || $2 == only {print NR, $0}' > "$out/selected"
xargs -P "${JOBS:-2}" -L1 bash -c 'run_one "$@"' _ < "$out/selected"

fail=0
while read -r n b t rest; do
  res=$(cat "$out/$n.res")
  reason=$(grep -E "^$b +$t( |$)" "$known" 2>/dev/null | head -1 | sed -E "s/^$b +$t +//")
  case "$res" in
    PASS*) echo "$res" ;;
    *) if [ -n "$reason" ]; then echo "$res [known: $reason]"; else echo "$res"; fail=1; fi ;;
  esac
done < "$out/selected"
exit $fail
