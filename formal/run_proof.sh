#!/usr/bin/env bash
# usage: formal/run_proof.sh FILE[:TASK] OUTDIR TIMEOUT
set -u

proof=$1
out=$2
limit=$3

file=${proof%%:*}
task=${proof#*:}
[[ $task == "$proof" ]] && task=
name=$file${task:+_$task}
dir=$out/$name
sby_file=formal/$file.sby

# a setting of the sby file, in its section, for every task or for this one
setting() {
  awk -v section="$1" -v key="$2" -v task="$task" '
    /^\[/ { on = ($0 == "[" section "]"); next }
    !on || !NF { next }
    $1 ~ /:$/ { if ($1 != task ":") next; $1 = ""; $0 = $0 }
    key == "" || $1 == key { print (key == "" ? $1 " " $2 : $2); exit }
  ' "$sby_file"
}

mode=$(setting options mode)
depth=$(setting options depth)
engine=$(setting engines "")
if [[ $mode == prove && $engine == "abc pdr" ]]; then
  bound="prove by pdr, unbounded"
elif [[ $mode == prove ]]; then
  bound="prove by k-induction, depth $depth"
else
  bound="$mode, depth $depth"
fi

mkdir -p "$out"
start=$SECONDS
# shellcheck disable=SC2086
timeout --kill-after=10 "$limit" sby -f -d "$dir" "$sby_file" $task >"$out/$name.log" 2>&1
rc=$?
seconds=$((SECONDS - start))
status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null)

if ((rc == 124 || rc == 137)); then
  result="fail timeout after $limit s"
elif ((rc == 0)) && [[ $status == PASS ]]; then
  result=pass
else
  result="fail ${status:-ERROR} (log $out/$name.log)"
fi
echo "formal $name: $result ($bound, $seconds s)" >"$out/$name.result"
