#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : runs the top-level test list and prints one line per run
# =============================================================================
# Usage: run_tests.sh <simulator binary> <test list> <log folder> <jobs> <build log>
set -u

# -----------------------------------------------------------------------------
# One run, line <n> of the run file
# -----------------------------------------------------------------------------

if [ "${1:-}" = --one ]; then
  IFS='|' read -r name seed init extra texts reason < <(sed -n "$3p" "$2")
  label=$name${tag:+/$tag}
  args="+test=$name +seed=$seed $extra"
  if [ "$init" = rand ]; then
    label=$label/rinit
    args="$args +verilator+rand+reset+2 +verilator+seed+$seed"
  else
    args="$args +verilator+rand+reset+0"
  fi
  log=$logs/${name}_${seed}_${init}.log
  message=""
  if [ ! -x "$bin" ]; then
    line="FAIL $label seed=$seed: testbench did not build (log $build_log)"
  else
    start=$SECONDS
    timeout "$limit" "$bin" $args > "$log" 2>&1
    rc=$?
    printf '%s\t%s\t%s\n' "$((SECONDS - start))" "$label" "$seed" >> "$logs/times.txt"
    line=$(grep -E '^(PASS|FAIL) ' "$log" | tail -n 1)
    alarm=$(grep -m1 -E '%Error|%Fatal|Assertion failed' "$log" | cut -c1-200)
    if [ -z "$line" ]; then
      why=$(grep -m1 -E '%Error|Assertion|ERROR' "$log" | cut -c1-200)
      if [ $rc -eq 124 ]; then
        why="no result within ${limit} s (exit status $rc)"
      else
        why="simulator exited with status $rc and no result line${why:+, $why}"
      fi
      line="FAIL $name seed=$seed: $why"
    elif [ $rc -ne 0 ] && [[ "$line" == PASS* ]]; then
      line="FAIL $name seed=$seed: simulator exited with status $rc after PASS"
    elif [ -n "$alarm" ]; then
      line="FAIL $name seed=$seed: $alarm (the run printed ${line%%:*})"
      message=$alarm
    elif [ $rc -ne 0 ]; then
      line="$line, simulator exited with status $rc"
    elif [[ "$line" == FAIL* ]]; then
      message=${line#*: }
    fi
    line=${line/ $name / $label }
    case "$line" in
      PASS*) ;;
      *) line="$line (log $log)" ;;
    esac
  fi

  # A known issue holds only when the failure message contains one of its
  # texts. Lines made here for a crash, a time-out or an exit status never do.
  if [ -n "$reason" ]; then
    known=0
    rest=$texts
    while [[ "$rest" =~ \"([^\"]+)\"(.*) ]]; do
      rest=${BASH_REMATCH[2]}
      [ -n "$message" ] && [[ "$message" == *"${BASH_REMATCH[1]}"* ]] && known=1
    done
    case "$line" in
      PASS*) line="XPASS${line#PASS} known issue no longer seen: $reason" ;;
      FAIL*)
        if [ $known -eq 1 ]; then
          line="XFAIL${line#FAIL} [known issue: $reason]"
        else
          line="$line [not the known issue $texts]"
        fi ;;
    esac
  fi
  echo "$line"
  exit 0
fi

# -----------------------------------------------------------------------------
# Run list
# -----------------------------------------------------------------------------

bin=$1
list=$2
logs=$3
jobs=$4
build_log=$5
limit=${TB_RUN_LIMIT:-900}
tag=${TB_TAG:-}

mkdir -p "$logs"
runs=$logs/runs.txt
: > "$runs"
: > "$logs/times.txt"

# Each listed test runs once from the default state and once from random
# state, or only from the states named in TB_INITS
inits=${TB_INITS:-zero rand}
list_errors=0
number=0
while read -r name seeds; do
  number=$((number + 1))
  case "$name" in ''|'#'*) continue ;; esac

  # Known issue: xfail "<text>" ["<text>"]: <reason>
  texts=""
  reason=""
  if [[ " $seeds" =~ \ xfail[\ :\"] ]]; then
    known=${seeds#*xfail}
    seeds=${seeds%%xfail*}
    if [[ "$known" =~ ^((\ *\"[^\"]+\")+)\ *:\ *(.+)$ ]]; then
      texts=${BASH_REMATCH[1]# }
      reason=${BASH_REMATCH[3]}
    else
      echo "FAIL $(basename "$list") line $number: $name xfail without a quoted text and a reason"
      list_errors=$((list_errors + 1))
    fi
  fi

  extra=""
  list_seeds=""
  for token in $seeds; do
    case "$token" in
      +*) extra="$extra $token" ;;
      *) list_seeds="$list_seeds $token" ;;
    esac
  done
  for seed in $list_seeds; do
    for init in $inits; do
      printf '%s|%s|%s|%s|%s|%s\n' "$name" "$seed" "$init" "$extra" "$texts" "$reason" >> "$runs"
    done
  done
done < "$list"

# -----------------------------------------------------------------------------
# Runs as make targets
# -----------------------------------------------------------------------------

# The runs are targets of a generated makefile, in list order. Under a make
# that has a job server they take its job slots, so the runs share the
# machine with the builds and the other lists instead of adding jobs of
# their own.
script=$(cd "$(dirname "$0")" && pwd)/$(basename "$0")
count=$(wc -l < "$runs")
{
  printf 'all:'
  for ((n = 1; n <= count; n++)); do printf ' run%d' "$n"; done
  printf '\n.PHONY: all'
  for ((n = 1; n <= count; n++)); do printf ' run%d' "$n"; done
  printf '\n'
  for ((n = 1; n <= count; n++)); do
    printf 'run%d:\n\t@bash %s --one %s %d\n' "$n" "$script" "$runs" "$n"
  done
} > "$logs/runs.mk"

slots="-j $jobs"
[[ "${MAKEFLAGS:-}" == *jobserver-auth* ]] && slots=""
export bin logs build_log limit tag

results=$logs/results.txt
# shellcheck disable=SC2086
make --no-print-directory -s -k $slots -f "$logs/runs.mk" | tee "$results"

passed=$(grep -c '^PASS ' "$results")
failed=$(($(grep -c '^FAIL ' "$results") + list_errors))
xfailed=$(grep -c '^XFAIL ' "$results")
xpassed=$(grep -c '^XPASS ' "$results")
runs_seen=$(grep -c -E '^(X?PASS|X?FAIL) ' "$results")
if [ "$runs_seen" -ne "$count" ]; then
  echo "FAIL top: $runs_seen results for $count runs of $(basename "$list")"
  failed=$((failed + 1))
fi
echo "top: $xfailed known issues, $xpassed known issues not seen"
echo "top: $passed passed, $failed failed"
# A known issue that no longer shows fails the run when TB_XPASS_FAILS is set
if [ -n "${TB_XPASS_FAILS:-}" ] && [ "$xpassed" -ne 0 ]; then
  exit 1
fi
[ "$failed" -eq 0 ]
