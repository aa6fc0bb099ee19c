#!/usr/bin/env bash
# ============================================================================
# run.sh : equivalence proof of mutant row 17 (alc_derm quotient)
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/mutants/equiv
out=$root/build/mutants/equiv
export TMPDIR=/tmp

# ----------------------------------------------------------------------------
# Gold and gate copies
# ----------------------------------------------------------------------------

rm -rf "$out"
mkdir -p "$out/gold" "$out/gate"
for file in alc_pkg.sv alc_fifo.sv alc_ram_1r1w.sv alc_derm_ctrl.sv alc_derm_unpack.sv alc_derm_sum.sv \
  alc_derm_depuncture.sv alc_derm.sv alc_assert.svh; do
  cp "$root/rtl/$file" "$out/gold/"
  cp "$root/rtl/$file" "$out/gate/"
done

# The row is applied the way dv/mutants/run.sh applies it, to the matching
# line nearest the recorded one.
IFS=$'\t' read -r _ file line old new _ < <(grep -P '^17\t' "$root/dv/mutants/mutants.tsv")
FILE=$out/gate/$(basename "$file") LINE=$line OLD=$old NEW=$new perl -e '
  my $norm = sub { my $t = shift; $t =~ s/^\s+|\s+$//g; $t =~ s/\s+/ /g; $t };
  open(my $in, "<", $ENV{FILE}) or die;
  my @lines = <$in>;
  close $in;
  my @hits = grep { $norm->($lines[$_ - 1]) eq $norm->($ENV{OLD}) } 1 .. @lines;
  my ($best) = sort { abs($a - $ENV{LINE}) <=> abs($b - $ENV{LINE}) } @hits;
  die "row 17: line gone\n" unless defined $best;
  my ($indent) = $lines[$best - 1] =~ /^(\s*)/;
  $lines[$best - 1] = "$indent$ENV{NEW}\n";
  open(my $outf, ">", $ENV{FILE}) or die;
  print $outf @lines;
  close $outf;'
diff "$out/gold/$(basename "$file")" "$out/gate/$(basename "$file")" || true

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------

# eqy proves every partition but the one of values_step, the term that
# reads quot_q, whose equivalence depends on the reachable states of the
# divider. The sby proof closes it.
cd "$out"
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
  exit 1
fi
