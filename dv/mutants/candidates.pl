#!/usr/bin/env perl
# Mutant candidate lines
#
# Prints one line per RTL line that can take a fault, tab separated:
# file, line, unit, class, operator, old text, new text.
use strict;
use warnings;

# Name parts that make a line control logic
my %control_word = map { $_ => 1 } qw(
  state valid ready last done pointer ptr count cnt enable en request req
  first full empty start busy
);

# Fault operators, tried in this order
my @operators = (
  [ 'eq_to_ne',       qr/ == /,                    sub { ' != ' } ],
  [ 'ne_to_eq',       qr/ != /,                    sub { ' == ' } ],
  [ 'lt_to_le',       qr/ < /,                     sub { ' <= ' } ],
  [ 'le_to_lt',       qr/ <= /,                    sub { ' < ' } ],
  [ 'gt_to_ge',       qr/ > /,                     sub { ' >= ' } ],
  [ 'ge_to_gt',       qr/ >= /,                    sub { ' > ' } ],
  [ 'add_to_sub',     qr/ \+ /,                    sub { ' - ' } ],
  [ 'sub_to_add',     qr/ - /,                     sub { ' + ' } ],
  [ 'and_to_or',      qr/ && /,                    sub { ' || ' } ],
  [ 'or_to_and',      qr/ \|\| /,                  sub { ' && ' } ],
  [ 'band_to_bor',    qr/ & /,                     sub { ' | ' } ],
  [ 'bor_to_band',    qr/ \| /,                    sub { ' & ' } ],
  [ 'drop_not',       qr/(?<![!=<>])!(?!=)/,       sub { '' } ],
  [ 'drop_invert',    qr/~/,                       sub { '' } ],
  [ 'true_to_false',  qr/1'b1/,                    sub { "1'b0" } ],
  [ 'false_to_true',  qr/1'b0/,                    sub { "1'b1" } ],
  [ 'const_plus_one', qr/(?<![\w'.\$])(\d+)(?![\w'.])/, sub { $_[0] + 1 } ],
);

# Apply one operator to the first match at or after an offset
sub mutate {
  my ($code, $offset, $pattern, $replace) = @_;
  my $tail = substr($code, $offset);
  return undef unless $tail =~ $pattern;
  my ($start, $end) = ($-[0], $+[0]);
  my $matched = defined $1 ? $1 : '';
  return substr($code, 0, $offset + $start) . $replace->($matched) . substr($tail, $end);
}

sub is_control {
  my ($code) = @_;
  for my $name ($code =~ /\b([a-z][a-z0-9_.]*)/g) {
    for my $part (split /[_.]/, $name) {
      return 1 if $control_word{$part};
    }
  }
  return 0;
}

for my $file (@ARGV) {
  open my $in, '<', $file or die "candidates: cannot read $file\n";
  my @lines = <$in>;
  close $in;
  my $unit = $file =~ m{^rtl/([^/]+)/} ? $1 : 'top';

  # Functions used only in parameter declarations are not logic
  my %elaboration_only;
  for my $name (map { /^\s*function\b.*?(\w+)\s*\(/ ? $1 : () } @lines) {
    my @uses = grep { /\b\Q$name\E\b/ && !/^\s*function\b/ } @lines;
    $elaboration_only{$name} = 1 unless grep { !/^\s*(localparam|parameter)\b/ } @uses;
  }
  my $skip_function = 0;

  my ($in_block, $depth, $opened, $reset_depth, $in_function, $in_assign) = (0, 0, 0, -1, 0, 0);
  my $number = 0;
  for my $line (@lines) {
    $number++;
    chomp $line;
    (my $text = $line) =~ s/^\s+|\s+$//g;
    (my $code = $text) =~ s{\s*//.*$}{};

    # Track always blocks, their reset branches, functions and assigns
    my $head = 0;
    if ($code =~ /^always(_ff|_comb|_latch)?\b/) {
      ($in_block, $depth, $opened, $head) = (1, 0, 0, 1);
    }
    if ($code =~ /^function\b.*?(\w+)\s*\(/) {
      $in_function = 1;
      $skip_function = $elaboration_only{$1} ? 1 : 0;
    }
    $in_assign = 1 if $code =~ /^assign\b/;
    my $in_reset = $reset_depth >= 0 || $code =~ /\brst_n/;
    my $eligible = ($in_block && !$head) || ($in_function && $code !~ /^function\b/) || $in_assign;

    if ($in_block) {
      $reset_depth = $depth if $code =~ /^if \(!rst_n/;
      for my $token ($code =~ /\b(begin|end)\b/g) {
        if ($token eq 'begin') {
          $depth++;
          $opened = 1;
        } else {
          $depth--;
          $reset_depth = -1 if $depth == $reset_depth;
        }
      }
      $in_block = 0 if ($opened && $depth == 0) || (!$opened && $code =~ /;$/ && !$head);
    }
    $in_function = 0 if $code =~ /^endfunction\b/;
    $in_assign = 0 if $code =~ /;$/;

    next unless $eligible && !$in_reset && $code ne '';
    next if $in_function && $skip_function;
    next if $code =~ /^(for|while|repeat)\b|\$(display|error|fatal|warning|info)|^`/;

    # Mutate only the right-hand side of an assignment
    my $offset = 0;
    if ($code !~ /^((end )?else )?(if|case|unique|priority|return)\b/) {
      $offset = $+[0] if $code =~ /^(assign\s+)?[^=<>!]*?\s(<=|=)\s/;
    }

    # Hide the assignment of a statement that follows its condition on the line
    my $masked = $code;
    if ($code =~ /^((end )?else )?if \(/) {
      my ($level, $at) = (0, $+[0] - 1);
      for (; $at < length $code; $at++) {
        my $char = substr($code, $at, 1);
        $level++ if $char eq '(';
        $level-- if $char eq ')';
        last if $level == 0;
      }
      if ($at < length $code) {
        my $statement = substr($code, $at + 1);
        $statement =~ s/^([^=<>!]*?\s)<=(\s)/$1\x01\x01$2/;
        $masked = substr($code, 0, $at + 1) . $statement;
      }
    }

    my @applicable;
    for my $operator (@operators) {
      my ($name, $pattern, $replace) = @$operator;
      my $new = mutate($masked, $offset, $pattern, $replace);
      next unless defined $new;
      $new =~ s/\x01\x01/<=/;
      push @applicable, [ $name, $new ] if $new ne $code;
    }
    if ($code =~ /^((?:end )?(?:else )?if) \((.*)\)( begin)?$/) {
      push @applicable, [ 'negate_if', "$1 (!($2))" . ($3 // '') ];
    }
    next unless @applicable;

    my ($name, $new_code) = @{ $applicable[$number % @applicable] };
    (my $new_text = $text) =~ s/^\Q$code\E/$new_code/;
    my $class = is_control($code) ? 'control' : 'data';
    print join("\t", $file, $number, $unit, $class, $name, $text, $new_text), "\n";
  }
}
