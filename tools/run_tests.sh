#!/usr/bin/env bash
# Runs a test list in Poppy, in parallel, one result line per test
set -euo pipefail

usage() {
  echo "usage: $0 [-j jobs] [-C root] [-o outdir] [-k known_issues] [-s timeout_s]" \
    "[-T durations] [-r two-state|tables] -f filelist -t top [-m dut_module] list [name...]" >&2
  exit 2
}

jobs=$(nproc)
root=.
out=build/test
known=
limit=1800
files=
top=
dut=
durations=
random_start=two-state
while getopts "j:C:o:k:s:f:t:m:T:r:" opt; do
  case $opt in
    j) jobs=$OPTARG ;;
    C) root=$OPTARG ;;
    o) out=$OPTARG ;;
    k) known=$OPTARG ;;
    s) limit=$OPTARG ;;
    f) files=$OPTARG ;;
    t) top=$OPTARG ;;
    m) dut=$OPTARG ;;
    T) durations=$OPTARG ;;
    r) random_start=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[[ $# -ge 1 && -n $files && -n $top ]] || usage
[[ $random_start == two-state || $random_start == tables ]] || usage
list=$1
shift
wanted=" $* "

root=$(cd "$root" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
[[ -f $list ]] || { echo "no test list $list"; exit 1; }
[[ -f $root/$files ]] || { echo "no file list $root/$files"; exit 1; }

# selected lines of the list, blank lines and comments skipped
sel=$out/selected.list
: > "$sel"
while read -r name seed rest; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  [[ $wanted == "  " || $wanted == *" $name "* ]] || continue
  printf '%s %s %s\n' "$name" "$seed" "${rest:-}" >> "$sel"
done < "$list"
[[ -s $sel ]] || { echo "no test selected from $list"; exit 1; }

# Start the slowest tests first, by the seconds of an earlier run, so that none trails at the
# end. Tests without a figure go first.
run_order=$out/run_order.list
if [[ -n $durations && -f $durations ]]; then
  awk 'NR == FNR { if ($1 !~ /^#/) secs[$1] = $2; next }
       { print (($1 in secs) ? secs[$1] : 1e9) "\t" $0 }' "$durations" "$sel" \
    | sort -t $'\t' -k1,1 -g -r -s | cut -f2- > "$run_order"
else
  cp "$sel" "$run_order"
fi

run_one() {
  local name seed rest log extra=() own_build=0
  read -r name seed rest <<< "$1"
  log=$OUT/$name.log
  # +init=random starts the design under test from random register and memory contents. With
  # -r tables only the sequential tables of a netlist's cell models start random, in four states
  # and from the shared build. Memories are left to the testbench.
  if [[ " $rest " == *" +init=random "* ]]; then
    if [[ $RANDOM_START == tables ]]; then
      extra=(-initreg "random:$seed")
    elif [[ -n $DUT ]]; then
      extra=(--two-state="random:$seed" --two-state-module "$DUT")
      own_build=1
    fi
  fi

  # Every test of the list shares one build in the cache. The first test of the run order builds
  # it, and the others wait for its image so that the first wave does not compile once a job.
  # A two-state run does not use the cache and builds its own.
  if [[ -n $FIRST && $name != "$FIRST" && $own_build -eq 0 ]]; then
    local waited=0
    while ! compgen -G "$OUT/cache/*.image" > /dev/null && [[ ! -f $OUT/$FIRST.result ]] \
      && [[ $waited -lt $BUILD_WAIT ]]; do
      sleep 2
      waited=$((waited + 2))
    done
  fi

  # user and system seconds of the simulator, which the machine's load inflates far less than
  # the wall time
  local start=$SECONDS rc=0 cpu TIMEFORMAT='%U %S'
  # shellcheck disable=SC2086
  cpu=$( { time (cd "$ROOT" && timeout "$LIMIT" poppy sim -f "$FILES" --top "$TOP" \
    --seed "$seed" --cache "$OUT/cache" "${extra[@]}" $rest > "$log" 2>&1) ; } 2>&1 ) || rc=$?
  cpu=$(awk '{ printf "%d", $1 + $2 + 0.5 }' <<< "$cpu")
  local verdict=FAIL
  if [[ $rc -eq 0 ]] && grep -Eq '\bPASS(ED)?\b' "$log" && ! grep -Eq '\bFAIL(ED)?\b' "$log"; then
    verdict=PASS
  elif [[ $rc -eq 124 ]]; then
    verdict=TIMEOUT
  fi
  printf '%s %s %d %d %d\n' "$verdict" "$name" $((SECONDS - start)) "$cpu" "$rc" > "$OUT/$name.result"
}
export -f run_one
if [[ $random_start == tables ]]; then
  first=$(awk '{ print $1; exit }' "$run_order")
else
  first=$(awk '!/ [+]init=random( |$)/ { print $1; exit }' "$run_order")
fi
export OUT=$out ROOT=$root FILES=$files TOP=$top DUT=$dut LIMIT=$limit FIRST=$first BUILD_WAIT=600
export RANDOM_START=$random_start

rm -f "$out"/*.result

# A testbench that does not compile fails every test as NOBUILD, without a run. The check takes
# well under a second, so a mutant that does not build is told from one that a test kills.
if (cd "$root" && poppy sim --lint-only -f "$files" --top "$top") > "$out/build.log" 2>&1; then
  tr '\n' '\0' < "$run_order" | xargs -0 -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}
else
  while read -r name _; do
    printf 'NOBUILD %s 0 0 0\n' "$name" > "$out/$name.result"
  done < "$sel"
fi

# CPU seconds of each test of this run, for the next run's order
durations_out=$out/durations.txt
: > "$durations_out"
while read -r name _; do
  read -r _ _ _ cpu _ < "$out/$name.result"
  printf '%s %s\n' "$name" "$cpu" >> "$durations_out"
done < "$sel"

# A known-issue line is "name figure[,figure...] reason". Its test is KNOWN only when Poppy ended
# it through the testbench's $fatal (exit 1) after the final report, every error it printed is a
# rate miss of a named figure, and the report counts exactly those errors. A timeout, a crash, an
# assertion, the watchdog or any other error fails the test as usual.
waived() {
  local name=$1 log=$2 rc=$3 figures
  [[ $rc -eq 1 && -f $known ]] || return 1
  figures=$(awk -v name="$name" '$1 == name { print $2; exit }' "$known")
  [[ -n $figures ]] || return 1
  awk -v name="$name" -v figures="$figures" '
    BEGIN { count = split(figures, list, ","); for (i = 1; i <= count; i++) named[list[i]] = 1 }
    /^ERROR \[[0-9]+\] rate miss [A-Za-z0-9_]+: / {
      figure = $5
      sub(/:$/, "", figure)
      if (figure in named) misses++
      else other++
      next
    }
    $0 ~ "^TEST " name " FAILED with [0-9]+ errors " { reports++; errors = $5; next }
    /^FATAL: .*: test failed$/ { fatals++; next }
    /^(ERROR|FATAL)[: ]/ || /(^|[^A-Za-z0-9_])FAIL(ED)?([^A-Za-z0-9_]|$)/ { other++ }
    END { exit !(other == 0 && reports == 1 && fatals == 1 && misses > 0 && errors == misses) }
  ' "$log"
}

passed=0
failed=0
known_failed=0
while read -r name _; do
  read -r verdict _ secs cpu rc < "$out/$name.result"
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    printf 'PASS  %-28s %5ss %5ss CPU\n' "$name" "$secs" "$cpu"
  elif [[ $verdict == FAIL ]] && waived "$name" "$out/$name.log" "$rc"; then
    known_failed=$((known_failed + 1))
    printf 'KNOWN %-28s %5ss %5ss CPU  rate miss of a listed figure (known issue)\n' "$name" "$secs" "$cpu"
  else
    failed=$((failed + 1))
    log=$out/$name.log
    [[ $verdict == NOBUILD ]] && log=$out/build.log
    printf '%-5s %-28s %5ss %5ss CPU  log %s\n' "$verdict" "$name" "$secs" "$cpu" "$log"
  fi
done < "$sel"
[[ $known_failed -eq 0 ]] || echo "$known_failed known issues failed"
echo "$passed passed, $failed failed" | tee "$out/summary"
[[ $failed -eq 0 ]]
