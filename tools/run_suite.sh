#!/usr/bin/env bash
# =============================================================================
# run_suite.sh
# Runs the test list and sorts failures against the known issues
# =============================================================================
#
# Each line of the list is "name timeout-seconds command...". A test passes
# when it exits 0 and prints "TEST PASSED". A failing test whose name appears
# as ``name`` in the known-issues list is reported as known and does not fail
# the suite. A known issue that passes is reported so it can be removed.
#
# Tests run in parallel (SUITE_JOBS, or the processor count), each under its
# own time-out, and the report follows the order of the list. Each test's exit
# code, wall-clock seconds and CPU seconds are kept in <log folder>/<name>.rc.

set -u
list=$1
known=$2
logdir=$3
jobs=${SUITE_JOBS:-$(nproc)}
mkdir -p "$logdir"

# NumPy's BLAS otherwise starts one spinning thread per core in every
# accuracy check, which costs CPU time and gains nothing on these sizes.
export OPENBLAS_NUM_THREADS=1 OMP_NUM_THREADS=1

# Run one test
run_test() {
  local name=$1 limit=$2 cmd=$3
  local log="$logdir/$name.log"
  local start rc
  rm -f "$logdir/$name.rc"
  start=$(date +%s)
  timeout "$limit" bash -c "$cmd" < /dev/null > "$log" 2>&1
  rc=$?
  times > "$logdir/$name.times"
  echo "$rc $(( $(date +%s) - start )) $(cpu_seconds "$logdir/$name.times")" > "$logdir/$name.rc"
  rm -f "$logdir/$name.times"
}

# User and system seconds of the test, from the second line of the times
# builtin (for example "1m2.500s 0m0.250s"). The builtin must run in the
# test's own subshell, because a command substitution would report its own.
cpu_seconds() {
  sed -n 2p "$1" | awk '{
    total = 0
    for (i = 1; i <= 2; i++) {
      split($i, part, "m")
      total += part[1] * 60 + substr(part[2], 1, length(part[2]) - 1)
    }
    printf "%d", total + 0.5
  }'
}

# Read the list
names=()
declare -A limits cmds
while read -r name limit cmd; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  names+=("$name")
  limits[$name]=$limit
  cmds[$name]=$cmd
done < "$list"

# Longest first, so no long test starts last and runs alone. A test's length
# is its time in the previous run of this log folder, or else its time-out.
order=$(for name in "${names[@]}"; do
  secs=${limits[$name]}
  [[ -f "$logdir/$name.rc" ]] && read -r _ secs _ < "$logdir/$name.rc"
  echo "$secs $name"
done | sort -s -k1,1nr | cut -d' ' -f2)

# Start every test
for name in $order; do
  while (( $(jobs -rp | wc -l) >= jobs )); do
    wait -n
  done
  run_test "$name" "${limits[$name]}" "${cmds[$name]}" &
done
wait

# Report in list order
pass=0; fail=0; knownfail=0; fixed=0; cpu_total=0
for name in "${names[@]}"; do
  log="$logdir/$name.log"
  if [[ -f "$logdir/$name.rc" ]]; then
    read -r rc secs cpu < "$logdir/$name.rc"
  else
    rc=255; secs=0; cpu=0
  fi
  cpu_total=$((cpu_total + ${cpu:-0}))
  grep -q "TEST PASSED" "$log" && ok=1 || ok=0
  [[ $rc -ne 0 ]] && ok=0
  listed=0
  grep -q "\`\`$name\`\`" "$known" && listed=1
  grep -h "^MEASURE" "$log" | sed "s/^/  /"
  if [[ $ok -eq 1 ]]; then
    pass=$((pass + 1))
    if [[ $listed -eq 1 ]]; then
      fixed=$((fixed + 1)); echo "PASS  $name (${secs}s, listed as a known issue)"
    else
      echo "PASS  $name (${secs}s)"
    fi
  elif [[ $listed -eq 1 ]]; then
    knownfail=$((knownfail + 1)); echo "KNOWN $name (${secs}s, rc $rc, see $log)"
  else
    fail=$((fail + 1))
    [[ $rc -eq 124 ]] && why="time-out" || why="rc $rc"
    echo "FAIL  $name (${secs}s, $why)"; tail -15 "$log" | sed "s/^/      /"
  fi
done

echo "suite: $pass passed, $knownfail known failures, $fail unexpected failures, $fixed known issues now passing"
echo "suite: $cpu_total CPU seconds in the tests"
[[ $fail -eq 0 ]]
