#!/usr/bin/env bash
# ============================================================================
# run.sh : run top-level test list lines and summarize
# ============================================================================
# run.sh select LIST   numbered lines of LIST, longest first, to stdout
# run.sh one N LIST    run line N of LIST
# run.sh sum LIST      print the results and fail on an unlisted failure
set -u
mode=$1
list=${*: -1}
known="$(dirname "$list")/known_failures.txt"
out="$BUILD/results"
mkdir -p "$out"

lines() {
  grep -n . "$list" | grep -vE '^[0-9]+:\s*(#|$)' | sed 's/:/ /' |
    awk -v only="${ONLY:-}" 'only == "" || $3 == only'
}

# A known failure names a build and a test, then optionally plusargs that the
# list line must carry (such as +seed=21), then its reason.
known_reason() {
  awk -v b="$1" -v t="$2" -v args=" $3 " '
    /^[[:space:]]*(#|$)/ || $1 != b || $2 != t { next }
    {
      i = 3
      while (i <= NF && $i ~ /^\+/) { if (index(args, " " $i " ") == 0) next; i++ }
      r = ""
      for (; i <= NF; i++) r = r (r == "" ? "" : " ") $i
      print r
      exit
    }' "$known" 2>/dev/null
}

case "$mode" in

  # Random and target tests run for minutes and the others for seconds. They
  # start first, so no long run is left alone at the end.
  select)
    lines | awk '{w = ($3 ~ /^test_(random|target_)/) ? 0 : 1; print w, $0}' |
      sort -s -k1,1n | cut -d' ' -f2-
    ;;

  one)
    n=$2
    read -r _ build test args < <(lines | awk -v n="$n" '$1 == n')
    [ -n "${SEED:-}" ] && args="$args +seed=$SEED"
    # Random initial state
    # Flops, variables and RAM rows start random. The Verilator seed is a
    # checksum of the line, so a line keeps its start when others are added.
    init=$(echo "$build $test $args" | cksum | awk '{print $1 % 2147483646 + 1}')
    args="$args +shn_ram_random +verilator+rand+reset+2 +verilator+seed+$init"
    [ -n "${COVERAGE:-}" ] && mkdir -p "$COVERAGE" &&
      args="$args +coverage +verilator+coverage+file+$COVERAGE/$n.dat"
    log="$out/$n.$build.$test.log"
    rm -f "$out/$n.res" "$log"
    (cd "$BUILD/$build" && /usr/bin/time -o "$out/$n.time" -f "%e %U %S" \
      ./Vshn_tb_top +test="$test" $args > "$log" 2>&1)
    line=$(grep -m1 "^TEST $test " "$log")
    if [ -z "$line" ]; then
      echo "FAIL $build $test $args (no result line, see $log)" > "$out/$n.res"
    else
      echo "$line" | awk -v b="$build" -v t="$test" -v a="$args" \
        '{r=$3; $1=$2=$3=""; sub(/^ +/,""); print r, b, t, a, $0}' > "$out/$n.res"
    fi
    ;;

  sum)
    fail=0
    passed=0
    failed=0
    while read -r n b t rest; do
      res=$(cat "$out/$n.res" 2>/dev/null || echo "FAIL $b $t $rest (not run)")
      # +coverage marks an instrumented run, so a known failure can name it
      [ -n "${COVERAGE:-}" ] && rest="$rest +coverage"
      reason=$(known_reason "$b" "$t" "$rest")
      case "$res" in
        PASS*) echo "$res"; passed=$((passed + 1)) ;;
        *) if [ -n "$reason" ]; then echo "$res [known: $reason]"; else echo "$res"; fail=1; fi
           failed=$((failed + 1)) ;;
      esac
    done < <(lines)
    echo "$passed passed, $failed failed"
    exit $fail
    ;;

  *)
    echo "run.sh: unknown mode $mode" >&2
    exit 2
    ;;
esac
