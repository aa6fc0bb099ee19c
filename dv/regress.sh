#!/usr/bin/env bash
# ============================================================================
# regress.sh : seed sweep of the randomized tests
# ============================================================================
set -uo pipefail
build=$1
jobs=$2
first=$3
seeds=$4
limit=$5
out=$build/regress

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# One line per test: its name, then its command with SEED for the seed
runs() {
  local name tb seed cycles target t n
  while read -r name tb seed cycles target; do
    case " random memstress profile_swap axi_err_soak " in *" $name "*) ;; *) continue ;; esac
    echo "top/$name $build/tb/$tb/Vtb_top +TEST=$name +MAX_CYCLES=$cycles" \
      "+verilator+seed+SEED +verilator+rand+reset+2 +verilator+coverage+file+/dev/null"
  done < dv/tb/tests.list
  echo "siso/tb_siso $build/siso/obj/tb_siso +seed=SEED"
  echo "core/tb_perm $build/core/perm/tb_perm +seed=SEED"
  for t in small crc abort reset; do
    echo "core/c512_$t $build/core/c512/tb_core +test=$t +seed=SEED"
  done
  for t in large crc cycles; do
    echo "core/c2048_$t $build/core/c2048/tb_core +test=$t +seed=SEED"
  done
  for n in 5 17; do
    echo "dma/n${n}_random $build/dma/n$n/tb_dma +TEST=random +SEED=SEED"
  done
  for t in regs ring0 reject addrend profswap cfull cwerr descerr abort abortdone prio midreset stale; do
    echo "ctrl/$t $build/ctrl/Vtb_ctrl +TEST=$t +verilator+seed+SEED"
  done
  for t in derm encout; do
    echo "slice/tb_$t $build/slice/$t/tb_$t +seed=SEED"
  done
}

# A run passes with exit status 0, a PASS line and no FAIL line.
run() {
  local seed=$1 name=$2 log rc verdict
  shift 2
  log=$out/${name//\//.}.$seed.log
  timeout -k 10 "$limit" "${@//SEED/$seed}" > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^PASS' "$log" && ! grep -q '^FAIL' "$log"; then
    verdict=pass
  elif [ $rc -eq 124 ]; then
    verdict="timed out after $limit s"
  elif [ $rc -eq 126 ] || [ $rc -eq 127 ]; then
    verdict="did not start"
  else
    verdict="failed with status $rc"
  fi
  echo "$name $seed $verdict" >> "$out/verdicts"
}

# ----------------------------------------------------------------------------
# Sweep
# ----------------------------------------------------------------------------

mkdir -p "$out"
: > "$out/verdicts"
echo "regress: rtl at $(git log -1 --format=%h -- rtl)$(git diff --quiet HEAD -- rtl || echo ', modified')," \
  "seeds $first to $((first + seeds - 1)), $jobs jobs"
mapfile -t tests < <(runs)
total=$(( ${#tests[@]} * seeds ))
running=0
for ((seed = first; seed < first + seeds; seed++)); do
  for line in "${tests[@]}"; do
      run "$seed" $line &
    running=$((running + 1))
    if [ $running -ge "$jobs" ]; then
      wait -n
      running=$((running - 1))
    fi
  done
done
wait

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

# A run with no verdict line counts as failed.
passed=$(grep -c ' pass$' "$out/verdicts")
grep -v ' pass$' "$out/verdicts" | sort -k1,1 -k2,2n | while read -r name seed verdict; do
  log=$out/${name//\//.}.$seed.log
  echo "FAIL: $name seed $seed $verdict ($log)"
  grep -m 1 -E 'ERROR|FAIL|Error|Assertion' "$log" | sed 's/^/  /'
done
echo "regress: $total runs, $passed passed, $((total - passed)) failed"
[ "$passed" -eq "$total" ]
