#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : run the SymbiYosys proofs and summarize them
# =============================================================================
# usage: run_formal.sh BUILD_DIR PROOF...   (a proof is file or file_task)
set -uo pipefail

[ $# -ge 2 ] || { echo "usage: $0 BUILD_DIR PROOF..."; exit 2; }

build="$(mkdir -p "$1" && cd "$1" && pwd)"
shift
here="$(cd "$(dirname "$0")" && pwd)"
known_file="$here/../tests/known_failures.txt"
limit="${FORMAL_TIMEOUT:-600}"

# abc can hang with a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
export TERM="${TERM:-xterm}"
[ "$TERM" = dumb ] && export TERM=xterm

command -v sby > /dev/null || { echo "FAIL  formal: sby not found"; echo "0 passed, $# failed"; exit 1; }

passed=0
failed=0
unexpected=0

for proof in "$@"; do
  file="${proof%%_*}"
  task=""
  [ "$file" != "$proof" ] && task="${proof#*_}"
  work="$build/$proof"
  log="$build/$proof.log"
  start=$(date +%s)
  (cd "$here" && timeout "$limit" sby -f -d "$work" "$file.sby" $task) > "$log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))

  if [ "$rc" -eq 124 ]; then
    result="timed out after ${limit} s"
  elif [ "$rc" -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$log"; then
    result=""
  else
    result="$(grep -o "DONE ([A-Z]*" "$log" | tail -n 1 | sed 's/DONE (//')"
    result="${result:-error} (sby rc $rc), see $log"
  fi

  if [ -z "$result" ]; then
    echo "PASS  formal $proof (${seconds} s)"
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if [ -f "$known_file" ] && grep -Eq "^formal:$proof([[:space:]]|$)" "$known_file"; then
      echo "KNOWN formal $proof (${seconds} s): $result"
    else
      echo "FAIL  formal $proof (${seconds} s): $result"
      unexpected=$((unexpected + 1))
    fi
  fi
done

echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
