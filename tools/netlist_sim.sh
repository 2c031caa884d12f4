#!/usr/bin/env bash
# usage: tools/netlist_sim.sh TOP NETLIST OUTDIR [poppy arguments..]
# environment: NETLIST_TOP, CELL_MODELS, SOURCES (packages and macro models), SIM_TIMEOUT
set -u

top=$1
netlist=$2
out=$3
shift 3
limit=${SIM_TIMEOUT:-1800}
design=${NETLIST_TOP:-lpw_top}

command -v poppy >/dev/null || {
  echo "$top: fail, poppy not found on PATH"
  exit 1
}
for file in $CELL_MODELS $SOURCES "$netlist"; do
  [[ -f $file ]] || {
    echo "$top: fail, no file $file"
    exit 1
  }
done

rm -rf "$out"
mkdir -p "$out"

grep -q "^module $design\b" "$netlist" || {
  echo "$top: fail, no module $design in $netlist"
  exit 1
}

# four states and no timing, so every register starts unknown
start=$SECONDS
# shellcheck disable=SC2086
timeout --kill-after=10 "$limit" poppy sim -nospecify $CELL_MODELS $SOURCES "$netlist" \
  --top "$top" "$@" >"$out/sim.log" 2>&1
rc=$?
seconds=$((SECONDS - start))

summary=$(grep -E "^$top: [0-9]+ passed, [0-9]+ failed$" "$out/sim.log" | tail -n 1)
if ((rc == 124 || rc == 137)); then
  verdict="fail, timeout after ${limit}s"
elif ((rc != 0)); then
  verdict="fail, exit $rc${summary:+, $summary}"
elif grep -qiE '^([^ ]+: )?(error|fatal)' "$out/sim.log"; then
  verdict="fail, error in log"
elif [[ -z $summary ]]; then
  verdict="fail, no summary line"
elif [[ ! $summary =~ ^$top:\ ([0-9]+)\ passed,\ 0\ failed$ ]]; then
  verdict="fail, $summary"
elif ((BASH_REMATCH[1] == 0)); then
  verdict="fail, no checks passed"
else
  verdict="pass, $summary"
fi

echo "$top: $verdict, ${seconds}s, log $out/sim.log"
[[ $verdict == pass* ]]
