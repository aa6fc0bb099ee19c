#!/usr/bin/env bash
# ============================================================================
# run.sh : equivalence proofs of the waived mutant rows
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/mutants/equiv
out=$root/build/mutants/equiv
export TMPDIR=/tmp

# The row is applied the way dv/mutants/run.sh applies it, to the matching
# line nearest the recorded one.
apply_row() {
  local id=$1 dir=$2 file line old new
  IFS=$'\t' read -r _ file line old new _ < <(grep -P "^$id\t" "$root/dv/mutants/mutants.tsv")
  ID=$id FILE=$dir/$(basename "$file") LINE=$line OLD=$old NEW=$new perl -e '
    my $norm = sub { my $t = shift; $t =~ s/^\s+|\s+$//g; $t =~ s/\s+/ /g; $t };
    open(my $in, "<", $ENV{FILE}) or die;
    my @lines = <$in>;
    close $in;
    my @hits = grep { $norm->($lines[$_ - 1]) eq $norm->($ENV{OLD}) } 1 .. @lines;
    my ($best) = sort { abs($a - $ENV{LINE}) <=> abs($b - $ENV{LINE}) } @hits;
    die "row $ENV{ID}: line gone\n" unless defined $best;
    my ($indent) = $lines[$best - 1] =~ /^(\s*)/;
    $lines[$best - 1] = "$indent$ENV{NEW}\n";
    open(my $outf, ">", $ENV{FILE}) or die;
    print $outf @lines;
    close $outf;'
}

# Fresh gold and gate copies of the given RTL files, with the row applied to
# the gate copy. Sets row to the work folder.
prepare_row() {
  local id=$1 mutated=$2 file
  shift 2
  row=$out/row$id
  rm -rf "$row"
  mkdir -p "$row/gold" "$row/gate"
  for file in "$@"; do
    cp "$root/rtl/$file" "$row/gold/"
    cp "$root/rtl/$file" "$row/gate/"
  done
  apply_row "$id" "$row/gate"
  diff "$row/gold/$mutated" "$row/gate/$mutated" || true
}

# Rows given as arguments run alone, in the order of this file.
rows=" ${*:-17 59 60 64} "
wanted() {
  [[ $rows == *" $1 "* ]]
}

fail=0

# ----------------------------------------------------------------------------
# Row 17, alc_derm quotient
# ----------------------------------------------------------------------------

if wanted 17; then
  prepare_row 17 alc_derm_ctrl.sv alc_pkg.sv alc_fifo.sv alc_ram_1r1w.sv alc_derm_ctrl.sv \
    alc_derm_unpack.sv alc_derm_sum.sv alc_derm_depuncture.sv alc_derm.sv alc_assert.svh

  # eqy proves every partition but the one of values_step, the term that
  # reads quot_q, whose equivalence depends on the reachable states of the
  # divider. The sby proof closes it.
  cd "$row"
  cp "$here/row17.eqy" "$here/row17_written.sv" "$here/row17_written.sby" .
  timeout 1800 eqy -f -j 2 row17.eqy > eqy.log 2>&1 || true
  timeout 900 sby -f row17_written.sby > sby.log 2>&1 || true
  grep -E 'Failed to prove|DONE' eqy.log sby.log | sed 's/ [0-9:]* \[/ [/'

  open=$(grep -c 'Failed to prove equivalence of partition' eqy.log || true)
  if [[ $open -eq 1 ]] && grep -qE 'Failed to prove equivalence of partition alc_derm\.u_ctrl\.values_step$' eqy.log &&
     [[ $(grep -c 'DONE (PASS' sby.log) -eq 2 ]]; then
    echo "PASS mutants-equiv: row 17 is equivalent"
  else
    echo "FAIL mutants-equiv: row 17 not proved equivalent"
    fail=1
  fi
fi

# ----------------------------------------------------------------------------
# Row 59, alc_shared reset gate of the W valid
# ----------------------------------------------------------------------------

if wanted 59; then
  # The mutated line is the only driver of m_axi_wvalid_o, and alc_shared
  # reads the port nowhere else, so SBY only has to prove on the original
  # that the port equals axi_wvalid. async2sync makes every asynchronous
  # reset act on its level, as a flop does, not only at an edge.
  prepare_row 59 alc_shared.sv $(cd "$root/rtl" && ls *.sv *.svh)
  changed=$(diff -r "$row/gold" "$row/gate" | grep -c '^[<>]' || true)
  uses=$(grep -cP '(?<![.\w])m_axi_wvalid_o\b' "$row/gold/alc_shared.sv" || true)

  cd "$row"
  units=$(cd gold && ls alc_*.sv | grep -v -e '^alc_pkg\.sv$' -e '_macro\.sv$' | tr '\n' ' ')
  {
    cat "$here/row59.sby"
    printf '\n[script]\n'
    for task in prove cover; do
      define=
      [[ $task == cover ]] && define="-D ROW59_COVER "
      printf '%s: read_slang -D SYNTHESIS %s-I . alc_pkg.sv %s row59_wvalid.sv --top alc_shared\n' \
        "$task" "$define" "$units"
    done
    printf 'prep -top alc_shared\nmemory_map\nasync2sync\n\n[files]\n'
    ls gold/*.sv gold/*.svh
    echo row59_wvalid.sv
  } > row59.sby
  cp "$here/row59_wvalid.sv" .
  timeout 1800 sby -f row59.sby > sby.log 2>&1 || true
  grep -E 'DONE|summary: engine' sby.log | sed 's/ [0-9:]* \[/ [/'

  if [[ $changed -eq 2 && $uses -eq 2 ]] && [[ $(grep -c 'DONE (PASS' sby.log) -eq 2 ]]; then
    echo "PASS mutants-equiv: row 59 is equivalent"
  else
    echo "FAIL mutants-equiv: row 59 not proved equivalent"
    fail=1
  fi
fi

# ----------------------------------------------------------------------------
# Row 60, alc_acs shared-term tie-off
# ----------------------------------------------------------------------------

if wanted 60; then
  # The whole alc_siso hierarchy is compared, with the RAM wrappers kept as
  # black boxes. The mutated tie-off drives par_o only in the alc_acs
  # instances built without SHARE_TERMS, and alc_siso leaves that port open
  # there, so the par_o nets are left unmatched and every other partition must
  # be proved.
  prepare_row 60 alc_acs.sv $(cd "$root/rtl" && ls *.sv *.svh)

  cd "$row"
  units=$(cd gold && ls alc_*.sv | grep -v -e '^alc_pkg\.sv$' -e '_macro\.sv$')
  for side in gold gate; do
    printf '[%s]\nread_slang -D SYNTHESIS --blackboxed-module alc_ram_1r1w --blackboxed-module alc_ram_1rw -I %s %s --top alc_siso\nprep -top alc_siso\n\n' \
      "$side" "$side" "$side/alc_pkg.sv $(sed "s|^|$side/|" <<< "$units" | tr '\n' ' ')"
  done > row60.eqy
  cat "$here/row60.eqy" >> row60.eqy
  timeout 3600 eqy -f -j 2 row60.eqy > eqy.log 2>&1 || true
  grep -E 'Failed to prove|DONE' eqy.log | sed 's/ [0-9:]* \[/ [/'

  if grep -q 'DONE (PASS' eqy.log && ! grep -q 'Failed to prove' eqy.log; then
    echo "PASS mutants-equiv: row 60 is equivalent"
  else
    echo "FAIL mutants-equiv: row 60 not proved equivalent"
    fail=1
  fi
fi

# ----------------------------------------------------------------------------
# Row 64, alc_derm_sum accumulator read enable
# ----------------------------------------------------------------------------

if wanted 64; then
  # eqy proves every partition of alc_derm_sum but the six sums that add the
  # RAM read data (u_acc_ram.wdata_i, one per lane). Their equivalence holds
  # only because a later pass reads its row in the cycle before the sum, so
  # the SBY miter of both copies closes them from reset. The miter needs the
  # mutated module under its own name.
  prepare_row 64 alc_derm_sum.sv alc_pkg.sv alc_fifo.sv alc_ram_1r1w.sv alc_derm_sum.sv alc_assert.svh

  cd "$row"
  sed 's/^module alc_derm_sum$/module alc_derm_sum_gate/' gate/alc_derm_sum.sv > alc_derm_sum_gate.sv
  grep -q '^module alc_derm_sum_gate$' alc_derm_sum_gate.sv || { echo "row 64: module not renamed"; exit 1; }
  cp "$here/row64.eqy" "$here/row64_miter.sv" "$here/row64_miter.sby" .
  timeout 1800 eqy -f -j 2 row64.eqy > eqy.log 2>&1 || true
  timeout 900 sby -f row64_miter.sby > sby.log 2>&1 || true
  grep -E 'Failed to prove|DONE' eqy.log sby.log | sed 's/ [0-9:]* \[/ [/'

  open=$(grep -c 'Failed to prove equivalence of partition' eqy.log || true)
  lanes=$(grep -cE 'Failed to prove equivalence of partition alc_derm_sum\.u_acc_ram\.wdata_i\.(0|10|20|30|40|50)$' eqy.log || true)
  if [[ $open -eq 6 && $lanes -eq 6 ]] && [[ $(grep -c 'DONE (PASS' sby.log) -eq 2 ]]; then
    echo "PASS mutants-equiv: row 64 is equivalent"
  else
    echo "FAIL mutants-equiv: row 64 not proved equivalent"
    fail=1
  fi
fi

exit $fail
