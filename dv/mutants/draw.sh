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
  [alc_core.sv]=test-core [alc_core_crc.sv]=test-core [alc_core_ctrl.sv]=test-core
  [alc_core_fetch.sv]=test-core [alc_perm.sv]=test-core
  [alc_dma.sv]=test-dma [alc_dma_rd.sv]=test-dma [alc_dma_wr.sv]=test-dma
  [alc_fifo.sv]=test-dma [alc_rr_arb.sv]=test-dma
  [alc_csr.sv]=test-ctrl [alc_csr_prof.sv]=test-ctrl [alc_csr_ring.sv]=test-ctrl
  [alc_jobq.sv]=test-ctrl [alc_jobq_cmpl.sv]=test-ctrl
  [alc_jobq_fetch.sv]=test-ctrl [alc_jobq_valid.sv]=test-ctrl [alc_jobq_valid_ends.sv]=test-ctrl
  [alc_gcd.sv]=test-ctrl [alc_rem.sv]=test-ctrl
  [alc_derm.sv]=test-slice [alc_derm_ctrl.sv]=test-slice [alc_derm_unpack.sv]=test-slice
  [alc_derm_sum.sv]=test-slice [alc_derm_depuncture.sv]=test-slice
  [alc_enc.sv]=test-slice [alc_enc_acc.sv]=test-slice
  [alc_out.sv]=test-slice [alc_crc.sv]=test-slice
  [alc_ram_1r1w.sv]=test-ram [alc_ram_1r1w_macro.sv]=test-ram
  [alc_ram_1rw.sv]=test-ram [alc_ram_1rw_macro.sv]=test-ram
  [alc_pkg.sv]=test-top [alc_rst_sync.sv]=test-top [alc_slice.sv]=test-top
  [alc_top.sv]=test-top [alc_shared.sv]=test-top [alc_shared_disp.sv]=test-top
  [alc_skid.sv]=test-top
)

# ----------------------------------------------------------------------------
# Line filter and operators
# ----------------------------------------------------------------------------

# A line of logic lies in a module body or a package function, outside port
# lists, declarations, assertion macros, simulation-only blocks, generate
# conditions, loop headers, parameter overrides, reset branches and
# functions that only set parameters, and at least one operator applies to
# it.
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
my @source = <STDIN>;
chomp @source;

# Functions that only set parameters run at elaboration and hold no logic.
# A function is logic when a line outside every function and parameter, or
# the body of a function that is logic, calls it. Package functions are
# called from the modules, so they are all logic.
my (%body, $open);
for my $line (@source) {
  my ($code) = $line =~ m{^(.*?)(?:\s*//.*)?$};
  if ($code =~ /^\s*function\b.*?(\w+)\s*\(/) { $open = $1; $body{$open} = ''; next; }
  if ($code =~ /^\s*endfunction\b/) { undef $open; next; }
  $body{$open} .= "$code\n" if defined $open;
}
my %logic;
my $package = grep { /^\s*package\b/ } @source;
%logic = map { $_ => 1 } keys %body if $package;
my $outside = '';
undef $open;
for my $line (@source) {
  my ($code) = $line =~ m{^(.*?)(?:\s*//.*)?$};
  if ($code =~ /^\s*function\b/) { $open = 1; next; }
  if ($code =~ /^\s*endfunction\b/) { undef $open; next; }
  $outside .= "$code\n" unless $open || $code =~ /^\s*(?:localparam|parameter)\b/;
}
my $grown = 1;
while ($grown) {
  $grown = 0;
  my $calls = join '', $outside, map { $body{$_} } grep { $logic{$_} } keys %body;
  for my $name (grep { !$logic{$_} } keys %body) {
    if ($calls =~ /\b\Q$name\E\s*\(/) { $logic{$name} = 1; $grown = 1; }
  }
}

my ($in_body, $macro, $reset, $depth, $function) = (0, 0, 0, 0, '');
my @cond;
for my $index (0 .. $#source) {
  my $line = $source[$index];
  my $n = $index + 1;
  my ($code) = $line =~ m{^(.*?)(?:\s*//.*)?$};

  # module body or package function only
  if ($code =~ /^\s*function\b.*?(\w+)\s*\(/) { $function = $1; next; }
  if ($code =~ /^\s*endfunction\b/) { $function = ''; next; }
  if ($package) { next unless $function; }
  else {
    if ($code =~ /^\s*module\b/) { $in_body = 0; next; }
    if (!$in_body) { $in_body = 1 if $code =~ /^\s*\)\s*;/; next; }
  }
  next if $function && !$logic{$function};

  # Conditional compilation. Only code left out of synthesis is skipped,
  # and both branches of a build option such as ALC_ASAP7_MACROS are logic.
  if ($code =~ /^\s*`(ifdef|ifndef)\s+(\w+)/) { push @cond, [$1, $2, 0]; next; }
  if ($code =~ /^\s*`else\b/) { $cond[-1][2] = 1 if @cond; next; }
  if ($code =~ /^\s*`endif\b/) { pop @cond; next; }
  if ($macro > 0 || $code =~ /^\s*`/) {
    $macro += (() = $code =~ /\(/g) - (() = $code =~ /\)/g);
    $macro = 0 if $macro < 0;
    next;
  }
  next if grep { $_->[1] eq 'SYNTHESIS' && (($_->[0] eq 'ifndef') != $_->[2]) } @cond;

  # generate conditions are elaboration choices
  next if $code =~ /\bif\b.*\bbegin\s*:\s*g_\w+/;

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
# Options
# ----------------------------------------------------------------------------

# With -f, every row comes from the named file and takes the class that the
# table holds fewer of (control on a tie), or the other class when the file
# has no line of it left. Replaced rows are not counted, because a later row
# stands in for each of them. With -l, the lines of logic of every file are
# counted instead.
only=
count_only=0
while getopts "f:l" opt; do
  case $opt in
    f) only=${OPTARG#rtl/} ;;
    l) count_only=1 ;;
    *) echo "usage: draw.sh [-l] [-f FILE] [ROWS]"; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if [[ -n $only && -z ${target[$only]:-} ]]; then
  echo "draw: rtl/$only has no test target in draw.sh"
  exit 2
fi

# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

: > "$work/all"
for file in $(printf '%s\n' "${!target[@]}" | sort); do
  if git cat-file -e "HEAD:rtl/$file" 2>/dev/null; then
    git show "HEAD:rtl/$file"
  else
    cat "rtl/$file"
  fi | perl -e "$mutator" list "rtl/$file" >> "$work/all"
done

if ((count_only)); then
  for file in $(printf '%s\n' "${!target[@]}" | sort); do
    awk -F'\t' -v f="rtl/$file" '
      $1 == f { n[$3]++ }
      END { printf "%-26s %4d control %4d datapath\n", f, n["control"], n["datapath"] }' "$work/all"
  done
  exit 0
fi

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------

# An empty table gets 30 rows. Later draws only append, and only when the
# row count is given. Without -f, every unit's lines share one pool, so
# units are weighted by their lines of logic. Tracked files are read from
# HEAD so that the draw repeats.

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
  local class=$1 count=$2 file=${3:-}
  awk -F'\t' -v c="$class" -v f="$file" '$3 == c && (f == "" || $1 == f)' "$work/all" \
    | shuf --random-source=<(yes "$seed") \
    | awk -F'\t' 'FILENAME == ARGV[1] { taken[$1 "\t" $2] = 1; next } !(($1 "\t" $4) in taken)' "$work/taken" - \
    | awk -v count="$count" 'NR <= count'
}

if [[ -z $only ]]; then
  control=$((rows / 2))
  { pick control "$control"; pick datapath $((rows - control)); } > "$work/drawn"
else
  : > "$work/drawn"
  read -r control datapath < <(awk -F'\t' '/^[0-9]/ && $7 != "replaced" { split($8, f, ","); n[f[1]]++ }
    END { print n["control"] + 0, n["datapath"] + 0 }' "$table")
  for ((row = 0; row < rows; row++)); do
    first=control second=datapath
    if ((datapath < control)); then
      first=datapath second=control
    fi
    drawn=$(pick "$first" 1 "rtl/$only")
    [[ -n $drawn ]] || drawn=$(pick "$second" 1 "rtl/$only")
    [[ -n $drawn ]] || break
    echo "$drawn" >> "$work/drawn"
    cut -f1,4 <<< "$drawn" >> "$work/taken"
    if [[ $(cut -f3 <<< "$drawn") == control ]]; then
      control=$((control + 1))
    else
      datapath=$((datapath + 1))
    fi
  done
fi

id=$next_id
while IFS=$'\t' read -r file line class text; do
  IFS=$'\t' read -r op new < <(perl -e "$mutator" mutate "$id" "$text")
  printf '%d\t%s\t%d\t%s\t%s\t%s\tnot run yet\t%s, %s\n' \
    "$id" "$file" "$line" "$text" "$new" "${target[${file#rtl/}]}" "$class" "$op" >> "$table"
  id=$((id + 1))
done < "$work/drawn"

echo "draw: $((id - next_id)) rows added to $table"
