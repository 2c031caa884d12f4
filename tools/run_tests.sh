#!/usr/bin/env bash
# usage: tools/run_tests.sh poppy|verilator all|unit|top OUTDIR
# environment: JOBS, UNIT_SEEDS, TEST_TIMEOUT, BUILD_TIMEOUT, COVERAGE, KNOWN_FAILURES, TEST_BLOCKS
set -u

sim=$1
scope=$2
out=$3
jobs=${JOBS:-$(nproc)}
seeds=${UNIT_SEEDS:-1 2 3}
limit=${TEST_TIMEOUT:-900}
# a build may take longer than a run, on a machine that compiles several models at once
build_limit=${BUILD_TIMEOUT:-1800}
known_file=${KNOWN_FAILURES:-dv/known_failures.txt}
coverage=${COVERAGE:-0}
# blocks whose tests run, lpw, pvf, jet and tau; unit folders named pvf_* belong to pvf, jet_* to
# jet, tau_* to tau
blocks=${TEST_BLOCKS:-lpw pvf jet tau}

case $sim in
  poppy | verilator) ;;
  *)
    echo "unknown simulator '$sim'" >&2
    exit 2
    ;;
esac
command -v "$sim" >/dev/null || {
  echo "simulator '$sim' not found on PATH" >&2
  exit 2
}

mkdir -p "$out"
plan=$out/plan.txt
: >"$plan"
problems=0

# one row a test: name, build key, top, dut, seed, file lists, plusargs

# the models' self-tests, one script each, in unit runs but not in coverage runs; a script
# test_BLOCK_NAME.py belongs to BLOCK, test_NAME.py to lpw
if [[ ($scope == all || $scope == unit) && $coverage != 1 ]]; then
  for script in dv/model/test_*.py; do
    [[ -f $script ]] || continue
    name=$(basename "$script" .py)
    block=lpw
    [[ $name =~ ^test_([a-z]+)_ ]] && block=${BASH_REMATCH[1]}
    [[ " $blocks " == *" $block "* ]] || continue
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "model.$name" model python3 - - "$script" - >>"$plan"
  done
fi

if [[ $scope == all || $scope == unit ]]; then
  found=0
  for list in dv/unit/*/tb.f; do
    [[ -f $list ]] || continue
    unit=$(basename "$(dirname "$list")")
    block=lpw
    [[ $unit == pvf_* ]] && block=pvf
    [[ $unit == jet_* ]] && block=jet
    [[ $unit == tau_* ]] && block=tau
    [[ " $blocks " == *" $block "* ]] || continue
    dut=lpw_$unit
    [[ -f dv/unit/$unit/dut ]] && dut=$(tr -d ' \n' <"dv/unit/$unit/dut")
    for seed in $seeds; do
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "unit.$unit.$seed" "unit.$unit" "tb_$unit" "$dut" "$seed" \
        "-f $list" "+seed=$seed" >>"$plan"
      found=$((found + 1))
    done
  done
  if ((found == 0)); then
    echo "no unit tests found (dv/unit/*/tb.f)"
    problems=$((problems + 1))
  fi
fi

# top-level lists: list, testbench top, design top, file lists
top_lists=(
  "lpw dv/tb/tests.txt tb_top lpw_top -f rtl/lpw_sim.f -f dv/tb/tb.f"
  "pvf dv/pvf/tests.txt tb_pvf_top lpw_pvf_top -f rtl/lpw_pvf.f -f dv/pvf/tb.f"
  "jet dv/jet/tests.txt tb_jet_top lpw_jet_top -f rtl/lpw_jet.f -f dv/jet/tb.f"
  "tau dv/tau/tests.txt tb_tau_top lpw_tau_top -f rtl/lpw_tau.f -f dv/tau/tb.f"
)

if [[ $scope == all || $scope == top ]]; then
  for entry in "${top_lists[@]}"; do
    read -r block tests tb_name dut base_lists <<<"$entry"
    [[ " $blocks " == *" $block "* ]] || continue
    if [[ ! -f $tests ]]; then
      echo "no top-level tests ($tests missing)"
      problems=$((problems + 1))
      continue
    fi
    found=0
    while read -r name case_name seed rest; do
      [[ -z ${name:-} || $name == \#* ]] && continue
      if [[ -z ${seed:-} ]]; then
        echo "$tests: test '$name' has no case or seed"
        problems=$((problems + 1))
        continue
      fi
      # a word NAME=N asks for a build with TB_NAME set to N, coverage=no leaves the test out
      # of coverage runs, and the other words are plusargs
      key=$block
      lists=$base_lists
      plusargs="+case=dv/tests/cases/$case_name +seed=$seed"
      for word in ${rest:-}; do
        if [[ $word =~ ^(lanes|tracks|bins|candidates|jets|particles|list)=([0-9]+)$ ]]; then
          key=$key.${BASH_REMATCH[1]}${BASH_REMATCH[2]}
          lists="$lists +define+TB_${BASH_REMATCH[1]^^}=${BASH_REMATCH[2]}"
        elif [[ $word == coverage=no ]]; then
          if [[ $coverage == 1 ]]; then
            echo "left out $name: coverage=no in $tests"
            continue 2
          fi
        elif [[ $word =~ ^[a-z]+= ]]; then
          echo "$tests: test '$name' has '$word'"
          problems=$((problems + 1))
          continue 2
        else
          plusargs="$plusargs $word"
        fi
      done
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$name" "$key" "$tb_name" "$dut" "$seed" "$lists" "$plusargs" >>"$plan"
      found=$((found + 1))
    done <"$tests"
    if ((found == 0)); then
      echo "no top-level tests in $tests"
      problems=$((problems + 1))
    fi
  done
fi

build_one() {
  local key=$1 top=$2 lists=$3
  local dir=$out/obj/$key
  rm -rf "$dir"
  mkdir -p "$dir"
  local extra=()
  # coverage builds compile without optimization, because the instrumented 64-lane models
  # take longer than the timeout to compile at -Os and their tests run for seconds
  [[ $coverage == 1 ]] && extra=(--coverage-line --coverage-user -MAKEFLAGS OPT_FAST=-O0)
  # shellcheck disable=SC2086
  if timeout "$build_limit" verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -O2 --build-jobs 2 "${extra[@]}" \
    -Mdir "$dir" --top-module "$top" $lists >"$dir/build.log" 2>&1; then
    echo ok >"$dir/status"
  else
    echo failed >"$dir/status"
  fi
}

run_one() {
  local name=$1 key=$2 top=$3 dut=$4 seed=$5 lists=$6 plusargs=$7
  local dir=$out/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  local log=$dir/sim.log
  local rc
  if [[ $key == model ]]; then
    timeout --kill-after=10 "$limit" python3 "$lists" >"$log" 2>&1
    rc=$?
    if ((rc == 124 || rc == 137)); then
      echo "fail timeout after ${limit}s" >"$dir/result"
    elif ((rc != 0)); then
      echo "fail exit $rc" >"$dir/result"
    elif grep -q '^FAIL' "$log"; then
      echo "fail $(grep -c '^FAIL' "$log") tests failed" >"$dir/result"
    elif ! grep -q '^pass ' "$log"; then
      echo "fail no test passed" >"$dir/result"
    else
      echo pass >"$dir/result"
    fi
    return
  fi
  if [[ $sim == poppy ]]; then
    local random_init=()
    if grep -qsE "^[[:space:]]*module[[:space:]]+$dut\b" rtl/*.sv rtl/macros/*.sv dv/unit/*/*.sv; then
      random_init=("--two-state=random:$seed" --two-state-module "$dut")
    else
      echo "module $dut not found, so the test starts without a random state" >"$dir/note"
    fi
    # shellcheck disable=SC2086
    timeout --kill-after=10 "$limit" poppy sim $lists --top "$top" --seed "$seed" "${random_init[@]}" \
      $plusargs >"$log" 2>&1
    rc=$?
  else
    if [[ $(cat "$out/obj/$key/status" 2>/dev/null) != ok ]]; then
      echo "fail build" >"$dir/result"
      return
    fi
    local cover=()
    [[ $coverage == 1 ]] && cover=("+verilator+coverage+file+$dir/coverage.dat")
    # shellcheck disable=SC2086
    timeout --kill-after=10 "$limit" "$out/obj/$key/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      "${cover[@]}" $plusargs >"$log" 2>&1
    rc=$?
  fi

  local summary
  summary=$(grep -E "^tb_[A-Za-z0-9_]+: [0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  if ((rc == 124 || rc == 137)); then
    echo "fail timeout after ${limit}s" >"$dir/result"
  elif ((rc != 0)); then
    echo "fail exit $rc" >"$dir/result"
  elif [[ $sim == verilator ]] && grep -q '^%Error' "$log"; then
    echo "fail error in log" >"$dir/result"
  elif [[ -z $summary ]]; then
    echo "fail no summary line '$top: N passed, 0 failed'" >"$dir/result"
  elif [[ ! $summary =~ ^$top:\ ([0-9]+)\ passed,\ 0\ failed ]]; then
    echo "fail $summary" >"$dir/result"
  elif ((BASH_REMATCH[1] == 0)); then
    echo "fail no checks passed" >"$dir/result"
  else
    echo pass >"$dir/result"
  fi
}

export -f build_one run_one
export sim out limit build_limit coverage

if [[ $sim == verilator && -s $plan ]]; then
  awk -F'\t' '$2 != "model"' "$plan" | cut -f2,3,6 | sort -u | tr '\t' '\n' |
    xargs -d '\n' -n 3 -P "$(((jobs + 1) / 2))" bash -c 'build_one "$@"' _
fi

if [[ -s $plan ]]; then
  tr '\t' '\n' <"$plan" | xargs -d '\n' -n 7 -P "$jobs" bash -c 'run_one "$@"' _
fi

# summary
passed=0
failed=0
known=0
while IFS=$'\t' read -r name _; do
  result=$(cat "$out/$name/result" 2>/dev/null || echo "fail no result")
  reason=$(awk -v test="$name" '$1 == test { $1 = ""; sub(/^ /, ""); print; exit }' "$known_file" 2>/dev/null)
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    if [[ -n $reason ]]; then
      echo "pass  $name (listed as a known failure)"
    else
      echo "pass  $name"
    fi
  elif [[ -n $reason ]]; then
    known=$((known + 1))
    echo "known $name: ${result#fail } ($reason)"
  else
    failed=$((failed + 1))
    echo "fail  $name: ${result#fail } (log $out/$name/sim.log)"
  fi
  [[ -f $out/$name/note ]] && echo "note  $name: $(cat "$out/$name/note")"
done <"$plan"

failed=$((failed + problems))
((known > 0)) && echo "$known known failures"
echo "$passed passed, $failed failed"
((failed == 0))
