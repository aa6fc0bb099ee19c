#!/usr/bin/env bash
# ============================================================================
# run.sh : apply mutants to copies and run their tests
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD:-build}
[[ $build == /* ]] || build=$root/$build
out=$build/mutants
jobs=2
every=0
timeout_s=${MUTANT_TIMEOUT:-1200}

# ----------------------------------------------------------------------------
# Options
# ----------------------------------------------------------------------------

# Without ids, the enabled rows run. The option -a adds the rows not run
# yet, and ids pick rows whatever their status. A waived or replaced row runs
# only when its id is given, because it is proved equivalent by make
# mutants-equiv and no result of a test run would count for it.
cores=$(nproc)
while getopts "aj:" opt; do
  case $opt in
    a) every=1 ;;
    j) jobs=$OPTARG ;;
    *) echo "usage: run.sh [-a] [-j JOBS] [ID...]"; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
((jobs >= 1 && jobs <= cores)) || { echo "run: -j must be 1 to $cores"; exit 2; }

# Every copy builds the same C++ apart from the mutated unit, so the
# compiler output is shared through ccache when it is installed. The base
# directory makes the cache keys independent of the copy's path, so the
# copies also reuse what make test compiled in the work tree.
if command -v ccache > /dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
  export CCACHE_BASEDIR=$root
  export CCACHE_NOHASHDIR=true
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-8G}
fi

mkdir -p "$out"
results=$out/results.txt
: > "$results"

declare -A wanted=()
for id in "$@"; do
  wanted[$id]=1
done

rows=()
skipped=()
while IFS= read -r row; do
  IFS=$'\t' read -r id _ _ _ _ _ status _ <<< "$row"
  if (($# > 0)); then
    [[ -n ${wanted[$id]:-} ]] || continue
  elif [[ $status == replaced || $status == waived* ]]; then
    skipped+=("$id")
    continue
  elif [[ $status != enabled && $every -eq 0 ]]; then
    continue
  fi
  rows+=("$row")
done < <(grep -P '^\d+\t' "$table")

if ((${#rows[@]} == 0)); then
  echo "run: no rows selected"
  exit 1
fi

# ----------------------------------------------------------------------------
# Test runs
# ----------------------------------------------------------------------------

# A failed Verilator or C++ build is no kill. Any other failure of the
# target, the cycle watchdog included, kills the mutant. A wall-clock
# time-out is no kill either, including one raised by a timeout command
# inside the area recipe, which a shim ahead on PATH records. The top-level
# and alc_core tests run one at a time and stop at the first failure, because
# the rows already run side by side and one failing test is enough to kill.
# Their testbenches are then built only when the first test that needs one is
# reached, so a row killed by a 2-core test never builds the 4-core testbench.
run_target() {
  local dir=$1 target=$2 log=$3 rc=0
  mkdir -p "$dir/shim"
  cat > "$dir/shim/timeout" <<SHIM
#!/usr/bin/env bash
rc=0
$(command -v timeout) "\$@" || rc=\$?
if [[ \$rc -eq 124 ]]; then
  echo "\$*" >> "$dir/wall_clock"
fi
exit \$rc
SHIM
  chmod +x "$dir/shim/timeout"
  rm -f "$dir/wall_clock"
  (cd "$dir" && unset BUILD MAKEFLAGS MFLAGS && export PATH="$dir/shim:$PATH" &&
    timeout "$timeout_s" make --no-print-directory TB_JOBS=1 TB_STOP=1 "$target") \
    > "$log" 2>&1 || rc=$?
  if ((rc == 0)); then
    echo pass
  elif ((rc == 124)) || [[ -e $dir/wall_clock ]]; then
    echo timeout
  elif grep -qE '%Error: Exiting due to|%Error: Internal Error|\.(cpp|h|c):[0-9]+:[0-9]+: error:|collect2: error' "$log"; then
    echo "no build"
  else
    echo fail
  fi
}

# The top Makefile comes along because area fragments use its variables.
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$1/"
}

# Counts one more background run and, once jobs of them run, waits for one
# to end.
throttle() {
  running=$((running + 1))
  if ((running >= jobs)); then
    wait -n || true
    running=$((running - 1))
  fi
}

# Every target first runs on an unchanged copy, all targets at once. A
# target that fails there cannot kill anything, so its rows report the
# baseline instead. A pass of make test in the work tree stands for the
# unchanged copy when no source has changed since.
test_pass() {
  local rc=$build/test/$1.rc
  [[ -e $rc && $(cat "$rc") == 0 ]] &&
    [[ -z $(find "$root/rtl" "$root/dv" "$root/Makefile" -type f -newer "$rc" \
      -not -path '*/__pycache__/*' -print -quit) ]]
}

declare -A baseline=()
targets=$(printf '%s\n' "${rows[@]}" | cut -f6 | sort -u)
running=0
for target in $targets; do
  if test_pass "$target"; then
    echo "pass (make test)" > "$out/base-${target#test-}.result"
    continue
  fi
  (
    dir=$out/base-${target#test-}
    copy_tree "$dir"
    run_target "$dir" "$target" "$dir/run.log" > "$dir.result"
  ) &
  throttle
done
wait
for target in $targets; do
  baseline[$target]=$(cat "$out/base-${target#test-}.result")
  echo "baseline $target: ${baseline[$target]}"
done

# The old text must match exactly, apart from runs of blanks. When the
# recorded line no longer holds it, the nearest line that does is used.
apply_row() {
  FILE=$1 LINE=$2 OLD=$3 NEW=$4 perl -e '
    my $norm = sub { my $t = shift; $t =~ s/^\s+|\s+$//g; $t =~ s/\s+/ /g; $t };
    open(my $in, "<", $ENV{FILE}) or exit 0;
    my @lines = <$in>;
    close $in;
    my $old = $norm->($ENV{OLD});
    my @hits = grep { $norm->($lines[$_ - 1]) eq $old } 1 .. @lines;
    my ($best) = sort { abs($a - $ENV{LINE}) <=> abs($b - $ENV{LINE}) } @hits;
    exit 0 unless defined $best;
    my ($indent) = $lines[$best - 1] =~ /^(\s*)/;
    $lines[$best - 1] = "$indent$ENV{NEW}\n";
    open(my $outf, ">", $ENV{FILE}) or die;
    print $outf @lines;
    close $outf;
    print "$best\n";'
}

# The last field of a result is the row's time in seconds, copy included.
run_row() {
  local row=$1 id file line old new target status note dir result where applied start
  IFS=$'\t' read -r id file line old new target status note <<< "$row"
  start=$SECONDS
  dir=$out/$id
  where="$file:$line"

  if [[ ${baseline[$target]} != pass* ]]; then
    result="baseline ${baseline[$target]}"
  else
    copy_tree "$dir"
    applied=$(apply_row "$dir/$file" "$line" "$old" "$new")
    if [[ -z $applied ]]; then
      result="line gone"
    else
      where="$file:$applied"
      result=$(run_target "$dir" "$target" "$dir/run.log")
      case $result in
        pass) result=survived ;;
        fail) result=killed ;;
      esac
    fi
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%d\n' "$id" "$result" "$where" "$target" "$status" \
    $((SECONDS - start))
}

# ----------------------------------------------------------------------------
# Rows, longest targets first
# ----------------------------------------------------------------------------

order() {
  case $1 in
    test-core | test-top) echo 0 ;;
    test-siso | test-dma) echo 1 ;;
    *) echo 2 ;;
  esac
}

mapfile -t rows < <(for row in "${rows[@]}"; do
  printf '%s\t%s\n' "$(order "$(cut -f6 <<< "$row")")" "$row"
done | sort -s -t$'\t' -k1,1n | cut -f2-)

running=0
for row in "${rows[@]}"; do
  (
    line=$(run_row "$row")
    echo "$line" | tee -a "$results"
  ) &
  throttle
done
wait

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

sort -n -o "$results" "$results"
failed=$(awk -F'\t' '
  $5 == "enabled" && $2 != "killed" { print $1 }
  $5 ~ /^waived/ && $2 != "killed" && $2 != "survived" { print $1 }' "$results" | tr '\n' ' ')

# A waived or replaced row run by its id is listed apart and never counted.
for kind in killed survived timeout "no build" "line gone"; do
  printf '%s %d, ' "$kind" "$(awk -F'\t' -v k="$kind" '$2 == k && $5 != "replaced" && $5 !~ /^waived/' \
    "$results" | wc -l)"
done
echo "results in $results"
apart=$(awk -F'\t' '$5 == "replaced" || $5 ~ /^waived/ { printf "%s %s, ", $1, $2 }' "$results")
if [[ -n $apart ]]; then
  echo "waived or replaced, not counted: ${apart%, }"
fi
if ((${#skipped[@]} > 0)); then
  echo "not run, waived or replaced: ${skipped[*]}"
fi

if [[ -n $failed ]]; then
  echo "FAIL mutants: enabled rows not killed: $failed"
  exit 1
fi
echo "PASS mutants: every enabled row killed"
