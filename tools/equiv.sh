#!/usr/bin/env bash
# usage: tools/equiv.sh NETLIST STAGES OUTDIR
# environment: TOP, PARAMETERS (NAME=VALUE words), FILELIST, LIBS (cells first, macros last),
# CLOCKS, EQUIV_BUDGET_S, EQUIV_RSS_GB, EQUIV_THREADS
set -u

netlist=$1
stages=$2
out=$3
budget=${EQUIV_BUDGET_S:-3600}
memory=${EQUIV_RSS_GB:-14}
threads=${EQUIV_THREADS:-4}

fail() {
  echo "equiv: fail, $*"
  exit 1
}

for tool in gatesyn eqcheck; do
  command -v $tool >/dev/null || fail "$tool not found on PATH"
done
[[ -f $netlist ]] || fail "no netlist $netlist"
[[ -d $stages ]] || fail "no synthesis stages $stages"

# the checker takes no path through a link and no input in its own folder
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
cp "$netlist" "$out/in/netlist.v"
cp -r "$stages" "$out/in/stages"

parameter_options=()
for parameter in ${PARAMETERS:-}; do
  parameter_options+=(-G "$parameter")
done

lib_options=()
for lib in $LIBS; do
  lib_options+=(--lib "$lib")
done

# reference, one flat module of the RTL with the macros of the libraries as boxes
if ! gatesyn ref --top "$TOP" "${parameter_options[@]}" "${lib_options[@]}" \
  --findings "$out/in/ref.findings" -o "$out/in/ref.v" -f "$FILELIST" >"$out/ref.log" 2>&1; then
  fail "no reference, log $out/ref.log"
fi
[[ -f $out/in/ref.v && -f $out/in/ref.v.boxes ]] || fail "no reference, log $out/ref.log"
if grep -q '^stop' "$out/in/ref.findings"; then
  fail "reference stopped, $out/in/ref.findings"
fi

# the RTL leaves some reads past an array's end unknown (x in the findings),
# so the netlist may take any value there
golden_x=free
grep -qE '^(x|undriven|full_case|parallel_case) ' "$out/in/ref.findings" && golden_x=dont_care

quoted() {
  local list=() word
  for word in "$@"; do
    list+=("'$word'")
  done
  local IFS=,
  echo "[${list[*]}]"
}

read -r -a clocks <<<"$CLOCKS"
read -r -a libs <<<"$LIBS"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$TOP'"
  echo "verilog_design2_top: '$TOP'"
  echo "liberty_files: $(quoted "${libs[@]}")"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: $(quoted "${clocks[@]}")"
  ((${#clocks[@]} > 1)) && echo "control_rule: off"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $budget"
  echo "budget_rss_gb: $memory"
  echo "threads: $threads"
  echo "report_json: report.json"
} >"$out/job.yaml"

start=$SECONDS
(cd "$out" && timeout --kill-after=30 $((budget + 300)) eqcheck --config job.yaml) >"$out/eqcheck.log" 2>&1
rc=$?
seconds=$((SECONDS - start))

# exit 0 and the verdict line must agree
line=$(grep -oE 'Verdict: [A-Z-]+ \(exit [0-9]+\).*' "$out/eqcheck.log" | tail -n 1)
case $rc in
  0) verdict=pass ;;
  1) verdict="fail, not equivalent" ;;
  2) verdict="fail, no answer" ;;
  3) verdict="fail, netlist refused" ;;
  4) verdict="fail, job, library or reference refused" ;;
  124 | 137) verdict="fail, timeout" ;;
  *) verdict="fail, exit $rc" ;;
esac
if [[ $verdict == pass && ! $line =~ ^Verdict:\ EQUIVALENT\ \(exit\ 0\) ]]; then
  verdict="fail, exit 0 without the verdict EQUIVALENT"
fi
echo "equiv: $verdict, ${seconds}s, log $out/eqcheck.log"
echo "${line:-no verdict line}"
[[ $verdict == pass ]]
