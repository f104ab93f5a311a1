#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run top-level tests on one testbench build
# =============================================================================
# usage: run_tests.sh [-j jobs] [-s seed] BUILD_DIR LIST_FILE|TEST...
set -uo pipefail

jobs=1
seed=1
while getopts "j:s:" opt; do
  case "$opt" in
    j) jobs="$OPTARG" ;;
    s) seed="$OPTARG" ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
[ $# -ge 2 ] || { echo "usage: $0 [-j jobs] [-s seed] BUILD_DIR LIST_FILE|TEST..."; exit 2; }

build="$1"
shift
root="$(cd "$(dirname "$0")/../.." && pwd)"
known_file="$root/dv/tests/known_failures.txt"
binary="$build/Vosd_tb_top"
logs="$build/logs"
label="$(basename "$build")"
mkdir -p "$logs"

# test names from a list file or the command line
tests=()
if [ $# -eq 1 ] && [ -f "$1" ]; then
  while read -r name _; do
    [ -n "$name" ] && [ "${name#\#}" = "$name" ] && tests+=("$name")
  done < "$1"
else
  tests=("$@")
fi

run_one() {
  local name="$1"
  local log="$logs/$name.log"
  local extra=()
  if [ "$name" = penalty ] || [ "$name" = penalty16 ]; then
    extra=(+penalty_csv="$logs/$name.csv")
  fi
  if [ ! -x "$binary" ]; then
    echo "TEST $name FAIL no testbench binary in $build" > "$log"
    return
  fi
  "$binary" +test="$name" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    "${extra[@]}" > "$log" 2>&1
  local rc=$?
  if ! grep -q "^TEST $name " "$log"; then
    local cause
    cause="$(grep -m 1 -E '^(\[[0-9]+\] )?%Error' "$log" | cut -c1-160)"
    echo "TEST $name FAIL no result line, exit code $rc ${cause}" >> "$log"
  fi
  # the BER curve is judged against theory after the run
  local limit="" format=""
  case "$name" in
    penalty) limit=0.6; format=qpsk ;;
    penalty16) limit=1.0; format=qam16 ;;
  esac
  if [ -n "$limit" ] && grep -q "^TEST $name PASS" "$log"; then
    local judge=("$root/dv/model/osd_ber_theory.py" penalty "$logs/$name.csv" "$limit")
    local verdict
    [ "$format" = qam16 ] && judge+=(qam16)
    verdict="$("${PYTHON:-python3}" "${judge[@]}" 2>&1)"
    local status=$?
    echo "$verdict" >> "$log"
    if [ "$status" -ne 0 ]; then
      if echo "$verdict" | grep -Eq "^FAIL: [a-z0-9]+ penalty [0-9.]+ dB"; then
        echo "TEST $name FAIL penalty above $limit dB checks=penalty" >> "$log"
      else
        echo "TEST $name FAIL penalty not judged checks=penalty_judge" >> "$log"
      fi
    fi
  fi
}
export -f run_one
export binary logs seed root PYTHON

printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

# Checks listed for a test in the known failures, one per line. A line names
# the test or build:test, then checks=a,b and the reason.
known_checks() {
  [ -f "$known_file" ] || return 0
  awk -v name="$1" -v build="$label:$1" '
    ($1 == name || $1 == build) && $2 ~ /^checks=/ {
      n = split(substr($2, 8), list, ",")
      for (i = 1; i <= n; i++) if (list[i] != "") print list[i]
    }' "$known_file" | sort -u
}

# A failure is known only when its TEST line ends in checks=a,b and every one
# of them is listed for the test. Anything else fails the run.
passed=0
failed=0
unexpected=0
for name in "${tests[@]}"; do
  line="$(grep "^TEST $name " "$logs/$name.log" | tail -n 1)"
  grep "^FIGURE $name " "$logs/$name.log" | sed "s/^FIGURE $name /  $label $name: /"
  if [ "$line" = "TEST $name PASS" ]; then
    echo "PASS  $label $name"
    passed=$((passed + 1))
    continue
  fi
  reason="${line#TEST $name FAIL }"
  failed=$((failed + 1))
  checks=""
  if echo "$line" | grep -Eq ' checks=[a-z0-9_]+(,[a-z0-9_]+)*$'; then
    checks="${line##* checks=}"
  fi
  listed="$(known_checks "$name")"
  unlisted=""
  for check in ${checks//,/ }; do
    echo "$listed" | grep -qx "$check" || unlisted="$unlisted${unlisted:+,}$check"
  done
  if [ -n "$checks" ] && [ -n "$listed" ] && [ -z "$unlisted" ]; then
    echo "KNOWN $label $name: $reason"
  elif [ -z "$listed" ]; then
    if [ -f "$known_file" ] && grep -Eq "^($name|$label:$name)([[:space:]]|$)" "$known_file"; then
      reason="$reason (listed as known without checks=)"
    fi
    echo "FAIL  $label $name: $reason"
    unexpected=$((unexpected + 1))
  elif [ -z "$checks" ]; then
    echo "FAIL  $label $name: $reason (listed as known, but the failed checks are not named)"
    unexpected=$((unexpected + 1))
  else
    echo "FAIL  $label $name: $reason (listed as known, but not for $unlisted)"
    unexpected=$((unexpected + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
