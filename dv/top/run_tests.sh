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
  "$binary" +test="$test" +seed="$seed" +verilator+seed+"$seed" +verilator+error+limit+1000 \
    +verilator+coverage+file+"$logs/$test.dat" "$@" >"$log" 2>&1
  local status=$?
  local line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1)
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
grep -h -E '^(FAIL|rate:|budget:)' $(printf "$logs/%s.log " $tests) 2>/dev/null | head -60

# a test without a clean closing line counts as one failure; a failing test
# listed in known_failures.txt is reported as a known issue and does not fail the run
known=$(dirname "$0")/known_failures.txt
awk -v known="$known" '
  BEGIN { while ((getline line < known) > 0) if (line !~ /^#/ && line != "") { split(line, w, " "); k[w[1]] = 1 } }
  { name = $1; sub(/:$/, "", name) }
  /: [0-9]+ passed, 0 failed$/ { p += $(NF-3); if (name in k) print "note: " name " passes but is listed as a known failure"; next }
  { if (name in k) { print "known issue: " $0; next } }
  /: [0-9]+ passed, [0-9]+ failed$/ { p += $(NF-3); f += $(NF-1); next }
  { f += 1 }
  END { print p + 0 " passed, " f + 0 " failed"; exit (f != 0) }' "$logs/summary.txt"
