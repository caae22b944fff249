#!/usr/bin/env bash
# make formal. Runs every dv/formal/*.sby with SymbiYosys from the folder of the .sby file (its
# [files] paths are relative to it), with work directories $BUILD_DIR/formal/<job>_<task>, or
# <job> for a job without tasks (default build/formal). A task passes only if its status reads
# PASS; a failed, unknown, timed-out or unfinished task fails, a non-zero sby exit status fails
# the job, and an empty dv/formal/ fails. Then every dv/formal/*.eqy with eqy, in the folder
# $BUILD_DIR/formal/<job>_src, into which the files named on its "# file: <path>" lines (paths
# relative to dv/formal) are copied first; it passes only if eqy exits 0 and its log ends in
# DONE (PASS. Prints one line per task and a count.
set -uo pipefail
cd "$(dirname "${BASH_SOURCE[0]}")/.." || exit 2
source lint/common.sh

esk_need_tool sby || exit 1
export TMPDIR=/tmp
out="${BUILD_DIR:-build}/formal"
mkdir -p "$out"
abs_out=$(cd "$out" && pwd)

shopt -s nullglob
jobs=(dv/formal/*.sby)
if ((${#jobs[@]} == 0)); then
  echo "error: no dv/formal/*.sby file: nothing was proved"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
for sbyfile in "${jobs[@]}"; do
  job=$(basename "$sbyfile" .sby)
  rm -rf "${out:?}/$job" "$out/${job}"_*
  echo "== sby $sbyfile"
  # The [files] paths of a .sby file are relative to its folder: sby runs there.
  (cd "$(dirname "$sbyfile")" && sby -f --prefix "$abs_out/$job" "$job.sby") \
    </dev/null >"$out/$job.log" 2>&1
  rc=$?
  grep -E 'DONE|ERROR|Assert failed|Unreached cover|Traceback' "$out/$job.log" | tail -20
  # One work directory per default task, or the prefix itself for a job without tasks.
  mapfile -t tasks < <(cd "$(dirname "$sbyfile")" && sby --dumpdefaults "$job.sby" | grep .)
  workdirs=()
  for t in "${tasks[@]}"; do
    workdirs+=("$out/${job}_$t")
  done
  ((${#tasks[@]})) || workdirs=("$out/$job")
  job_failed=0
  for d in "${workdirs[@]}"; do
    status=$(awk '{print $1; exit}' "$d/status" 2>/dev/null)
    if [[ $status == PASS ]]; then
      echo "PASS $(basename "$d")"
      passed=$((passed + 1))
    else
      echo "FAIL $(basename "$d"): ${status:-did not finish} (log: $out/$job.log)"
      failed=$((failed + 1))
      job_failed=1
    fi
  done
  if ((rc != 0 && !job_failed)); then
    echo "FAIL $job: sby exit status $rc (log: $out/$job.log)"
    failed=$((failed + 1))
  fi
done

eqy_jobs=(dv/formal/*.eqy)
if ((${#eqy_jobs[@]})); then
  esk_need_tool eqy || exit 1
fi
for eqyfile in "${eqy_jobs[@]}"; do
  job=$(basename "$eqyfile" .eqy)
  src="$out/${job}_src"
  rm -rf "${out:?}/$job" "$src"
  mkdir -p "$src"
  echo "== eqy $eqyfile"
  copy_ok=1
  while read -r path; do
    cp "dv/formal/$path" "$src/" || copy_ok=0
  done < <(sed -n 's/^# file: //p' "$eqyfile")
  cp "$eqyfile" "$src/"
  rc=1
  if ((copy_ok)); then
    (cd "$src" && eqy -f -d "$abs_out/$job" "$job.eqy") </dev/null >"$out/$job.log" 2>&1
    rc=$?
  fi
  grep -E 'DONE|ERROR|Failed to prove' "$out/$job.log" | tail -5
  if ((copy_ok && rc == 0)) && grep -q 'DONE (PASS' "$out/$job.log"; then
    echo "PASS $job"
    passed=$((passed + 1))
  else
    echo "FAIL $job: eqy exit status $rc$( ((copy_ok)) || echo ', a named file is missing')" \
      "(log: $out/$job.log)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
((failed == 0))
