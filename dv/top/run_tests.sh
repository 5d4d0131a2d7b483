#!/usr/bin/env bash
# usage: run_tests.sh BINARY LOG_DIR SEED JOBS "TESTS" [PLUSARGS...]
set -u
binary=$1
logs=$2
seed=$3
jobs=$4
tests=$5
shift 5
mkdir -p "$logs"

run_one() {
  local test=$1
  shift
  local log="$logs/$test.log"
  local reset_values=0
  local started=$SECONDS

  # the build randomizes initial values only when asked to at run time
  case $test in
    random_start | badpix_random_start) reset_values=2 ;;
  esac
  "$binary" +test="$test" +seed="$seed" +verilator+seed+"$seed" +verilator+error+limit+1000 \
    +verilator+rand+reset+"$reset_values" +verilator+coverage+file+"$logs/$test.dat" "$@" \
    >"$log" 2>&1
  local status=$?
  local line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1)
  echo "$test $((SECONDS - started))" >"$logs/$test.time"
  if [ "$status" -ne 0 ] || [ -z "$line" ]; then
    echo "$test: exit $status, ${line:-no closing line}"
  else
    echo "$test: $line"
  fi
}
export -f run_one
export binary logs seed

printf '%s\n' $tests | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$@" | sort >"$logs/summary.txt"
cat "$logs/summary.txt"
for test in $tests; do
  [ -f "$logs/$test.time" ] && awk '{ printf "time: %s %d s\n", $1, $2 }' "$logs/$test.time"
done
grep -h -E '^(FAIL|rate:|budget:)' $(printf "$logs/%s.log " $tests) 2>/dev/null | head -60

# the closing line counts tests; a failing test listed in known_failures.txt is
# reported as a known issue and does not fail the run
known=$(dirname "$0")/known_failures.txt
awk -v known="$known" '
  BEGIN { while ((getline line < known) > 0) if (line !~ /^#/ && line != "") { split(line, w, " "); k[w[1]] = 1 } }
  { name = $1; sub(/:$/, "", name) }
  /: [0-9]+ passed, 0 failed$/ { p++; if (name in k) print "note: " name " passes but is listed as a known failure"; next }
  name in k { print "known issue: " $0; next }
  { f++ }
  END { print p + 0 " passed, " f + 0 " failed"; exit (f != 0) }' "$logs/summary.txt"
