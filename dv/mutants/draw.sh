#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw one-line mutants into mutants.tsv
# ============================================================================

set -euo pipefail

cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
seed=alc-mutants

# ----------------------------------------------------------------------------
# Units and their test targets
# ----------------------------------------------------------------------------

declare -A target=(
  [alc_acs.sv]=test-siso [alc_ext.sv]=test-siso [alc_siso.sv]=test-siso
  [alc_siso_fwd.sv]=test-siso [alc_siso_acq.sv]=test-siso [alc_siso_bound.sv]=test-siso
  [alc_core.sv]=test-core [alc_core_ctrl.sv]=test-core
  [alc_core_fetch.sv]=test-core [alc_perm.sv]=test-core
  [alc_dma.sv]=test-dma [alc_dma_rd.sv]=test-dma [alc_dma_wr.sv]=test-dma
  [alc_csr.sv]=test-ctrl [alc_csr_prof.sv]=test-ctrl [alc_csr_ring.sv]=test-ctrl
  [alc_jobq.sv]=test-ctrl [alc_jobq_cmpl.sv]=test-ctrl
  [alc_jobq_fetch.sv]=test-ctrl [alc_jobq_valid.sv]=test-ctrl
  [alc_gcd.sv]=test-ctrl [alc_rem.sv]=test-ctrl
  [alc_derm.sv]=test-slice [alc_derm_ctrl.sv]=test-slice [alc_derm_unpack.sv]=test-slice
  [alc_derm_sum.sv]=test-slice [alc_derm_depuncture.sv]=test-slice
  [alc_enc.sv]=test-slice [alc_enc_acc.sv]=test-slice
  [alc_out.sv]=test-slice [alc_crc.sv]=test-slice
)

# ----------------------------------------------------------------------------
# Line filter and operators
# ----------------------------------------------------------------------------

# A line of logic lies in a module body, outside port lists, declarations,
# assertion macros, conditional-compilation blocks, loop headers, parameter
# overrides and reset branches, and at least one operator applies to it.
# It is a control line when it is an if or case condition, or when the
# signal it assigns (or, on a continuation line, any signal it reads) names
# a state, handshake, counter or enable in control_re. Every other line is
# datapath. The operator is the first that applies, starting at the row id
# in the list below.
read -r -d '' mutator <<'PERL' || true
use strict;
use warnings;

my $par = qr{(?<par>\((?:[^()]++|(?&par))*\))};
my $term = qr{!?(?:[A-Za-z_][\w.]*(?:'$par|$par)?|\d+'[bdh][0-9a-fA-F_]+|$par)(?:\[[^\]]*\])*(?:\.\w+)*};
my $tail = qr{(?=\s*(?:[);,?:]|&&|\|\||$))};
my $control_re = qr{valid|ready|state|engine|ptr|count|cnt|done|busy|idle|start|end|last|stop
  |take|accept|issue|run|enable|_en\b|_en_|we\b|re\b|req|grant|gnt|ack|full|empty|first|pending
  |iter|pos|off|win|left|head|tail|level|credit|beat|seen|skip|fire|halt|flush|clear|clr
  |load|drain|dispatch|wrap|phase|lock|steps?|written|finish|outstanding|prod|abort}x;

my @ops = (
  ['swap == and !=',      qr{(?<![=!<>])(?:==|!=)(?!=)},         sub { $_[0] eq '==' ? '!=' : '==' }],
  ['swap && and ||',      qr{&&|\|\|},                            sub { $_[0] eq '&&' ? '||' : '&&' }],
  ['swap < and <=',       qr{(?<![<>=!\-])(?:<=|>=|<|>)(?![<>=])},
                          sub { my %s = ('<' => '<=', '<=' => '<', '>' => '>=', '>=' => '>'); $s{$_[0]} }],
  ['swap + and -',        qr{(?<=\s)[+-](?=\s)},                  sub { $_[0] eq '+' ? '-' : '+' }],
  ['flip a constant bit', qr{\b1'b[01]\b|(?<![\w'])'[01]\b},      sub { my $c = shift; $c =~ s/([01])$/$1 ^ 1/e; $c }],
  ['invert a condition',  qr{\bif\s*$par|!(?=[\w(])},
                          sub { my $c = shift; $c =~ /^if\s*\((.*)\)$/s ? "if (!($1))" : '' }],
  ['drop a term',         qr{\s*(?:&&|\|\|)\s*$term$tail},        sub { '' }],
  ['off-by-one on a bound', qr{(?<![<>=!\-])(?:==|!=|<=|>=|<|>)\s*(?=[A-Za-z0-9(])$term$tail},
                          sub { my $c = shift; $c =~ /^([=!<>]+\s*)(.*)$/s; "$1($2 - 1'b1)" }],
);

sub outside {
  my ($text, $pos) = @_;
  my $pre = substr($text, 0, $pos);
  return ((() = $pre =~ /\[/g) == (() = $pre =~ /\]/g));
}

sub split_line {
  my $line = shift;
  my ($code, $comment) = $line =~ m{^(.*?)(\s*//.*)?$};
  $comment //= '';
  if ($code =~ /^(\s*(?:assign\s+)?([^=<>!;()]*?[\w\]}])\s*(?:<=|=)(?!=)\s*)(.*)$/) {
    return ($1, $3, $comment, $2);
  }
  if ($code =~ /^(\s*\.(\w+)\s*\()(.*)$/) {
    return ($1, $3, $comment, $2);
  }
  return ('', $code, $comment, '');
}

sub apply {
  my ($op, $body) = @_;
  my ($name, $re, $rep) = @$op;
  while ($body =~ /$re/g) {
    my ($from, $to) = ($-[0], $+[0]);
    next unless outside($body, $from);
    return substr($body, 0, $from) . $rep->(substr($body, $from, $to - $from)) . substr($body, $to);
  }
  return undef;
}

sub mutate {
  my ($row, $line) = @_;
  my ($pre, $body, $comment) = split_line($line);
  for my $k (0 .. $#ops) {
    my $op = $ops[($row - 1 + $k) % @ops];
    my $new = apply($op, $body);
    return ($op->[0], "$pre$new$comment") if defined $new;
  }
  return;
}

my $mode = shift @ARGV;

if ($mode eq 'mutate') {
  my ($row, $line) = @ARGV;
  my ($name, $new) = mutate($row, $line);
  print "$name\t$new\n";
  exit 0;
}

my $file = shift @ARGV;
my ($in_body, $macro, $ifdef, $reset, $depth) = (0, 0, 0, 0, 0);
while (my $line = <STDIN>) {
  chomp $line;
  my $n = $.;
  my ($code) = $line =~ m{^(.*?)(?:\s*//.*)?$};

  # module body only
  if ($code =~ /^\s*module\b/) { $in_body = 0; next; }
  if (!$in_body) { $in_body = 1 if $code =~ /^\s*\)\s*;/; next; }

  # macros and conditional compilation
  if ($code =~ /^\s*`(ifdef|ifndef)\b/) { $ifdef++; next; }
  if ($code =~ /^\s*`endif\b/) { $ifdef-- if $ifdef; next; }
  if ($macro > 0 || $code =~ /^\s*`/) {
    $macro += (() = $code =~ /\(/g) - (() = $code =~ /\)/g);
    $macro = 0 if $macro < 0;
    next;
  }
  next if $ifdef;

  # reset branches
  my $in_reset = $reset;
  if ($code =~ /\bif\s*\(\s*!rst_ni\s*\)/) { $reset = 1; $depth = 0; $in_reset = 1; }
  if ($reset) {
    my $closed = 0;
    for my $tok ($code =~ /\b(begin|end)\b/g) {
      $depth += $tok eq 'begin' ? 1 : -1;
      if ($depth <= 0 && $tok eq 'end') { $reset = 0; $closed = 1; last; }
    }
    next if $in_reset && !$closed;
    next if $in_reset && $code !~ /\bend\s+else\s+if\b/;
  }

  # declarations and structure
  next if $code =~ /^\s*$/;
  next if $code =~ /^\s*(?:logic|wire|reg|bit|byte|int|integer|input|output|inout|localparam|parameter
    |typedef|genvar|import|module|endmodule|function|endfunction|task|endtask|automatic|var|const
    |initial|final|always_ff|always_latch)\b/x;
  next if $code =~ /^\s*[\w:]+_[tes](?:\s*\[[^\]]*\])*\s+[\w\[]/;
  next if $code =~ /\b(?:for|assert|assume|cover|rst_ni)\b|\$(?:error|display|fatal|info|warning)|#\(/;
  next if $code =~ /^\s*\.[A-Z]\w*\s*\(/;
  next if $code =~ /lint_(?:off|on)/;

  # at least one operator
  my ($pre, $body, $comment, $lhs) = split_line($line);
  next unless grep { defined apply($_, $body) } @ops;

  (my $name = $lhs || $code) =~ s/\[.*//;
  my $class = ($code =~ /^\s*(?:end\s+)?(?:else\s+)?(?:unique\s+|priority\s+)?(?:if|case)\b/
               || $name =~ $control_re) ? 'control' : 'datapath';
  (my $text = $line) =~ s/^\s+|\s+$//g;
  print "$file\t$n\t$class\t$text\n";
}
PERL

# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

for file in $(printf '%s\n' "${!target[@]}" | sort); do
  if git cat-file -e "HEAD:rtl/$file" 2>/dev/null; then
    git show "HEAD:rtl/$file"
  else
    cat "rtl/$file"
  fi | perl -e "$mutator" list "rtl/$file" >> "$work/all"
done

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------

# An empty table gets 30 rows. Later draws only append, and only when the
# row count is given. Every unit's lines share one pool, so units are
# weighted by their lines of logic, and tracked files are read from HEAD so
# that the draw repeats.

if [[ -s $table ]] && grep -q '^[0-9]' "$table"; then
  if [[ $# -eq 0 ]]; then
    echo "draw: $table already holds rows; pass a row count to add rows"
    exit 0
  fi
  rows=$1
  next_id=$(awk -F'\t' '/^[0-9]/ { if ($1 > m) m = $1 } END { print m + 1 }' "$table")
else
  rows=${1:-30}
  next_id=1
  {
    echo "# ============================================================================"
    echo "# mutants.tsv : deliberate test faults applied to copies"
    echo "# ============================================================================"
    echo "# Every row is a bug planted on purpose. run.sh applies it to a copy of"
    echo "# rtl/ and dv/ under build/mutants/, never to the product RTL."
    printf 'id\tfile\tline\told\tnew\ttest\tstatus\tnote\n'
  } > "$table"
fi

# lines already in the table are not drawn again
awk -F'\t' '/^[0-9]/ { print $2 "\t" $4 }' "$table" > "$work/taken"

pick() {
  local class=$1 count=$2
  awk -F'\t' -v c="$class" '$3 == c' "$work/all" \
    | shuf --random-source=<(yes "$seed") \
    | awk -F'\t' 'FILENAME == ARGV[1] { taken[$1 "\t" $2] = 1; next } !(($1 "\t" $4) in taken)' "$work/taken" - \
    | awk -v count="$count" 'NR <= count'
}

control=$((rows / 2))
{ pick control "$control"; pick datapath $((rows - control)); } > "$work/drawn"

id=$next_id
while IFS=$'\t' read -r file line class text; do
  IFS=$'\t' read -r op new < <(perl -e "$mutator" mutate "$id" "$text")
  printf '%d\t%s\t%d\t%s\t%s\t%s\tnot run yet\t%s, %s\n' \
    "$id" "$file" "$line" "$text" "$new" "${target[${file#rtl/}]}" "$class" "$op" >> "$table"
  id=$((id + 1))
done < "$work/drawn"

echo "draw: $((id - next_id)) rows added to $table"
