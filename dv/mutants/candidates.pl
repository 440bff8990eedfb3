#!/usr/bin/env perl
# Mutant candidate lines
# Prints file, line, unit, class, operator, old text and new text for each line.
use strict;
use warnings;

my %control = map { $_ => 1 } qw(state valid ready last done pointer ptr count cnt enable en request req
  first full empty start busy);

# Fault operators in the order they are tried, each on its first match
my @operators = (
  [ eq_to_ne => qr/ == /, ' != ' ],          [ ne_to_eq => qr/ != /, ' == ' ],
  [ lt_to_le => qr/ < /, ' <= ' ],           [ le_to_lt => qr/ <= /, ' < ' ],
  [ gt_to_ge => qr/ > /, ' >= ' ],           [ ge_to_gt => qr/ >= /, ' > ' ],
  [ add_to_sub => qr/ \+ /, ' - ' ],         [ sub_to_add => qr/ - /, ' + ' ],
  [ and_to_or => qr/ && /, ' || ' ],         [ or_to_and => qr/ \|\| /, ' && ' ],
  [ band_to_bor => qr/ & /, ' | ' ],         [ bor_to_band => qr/ \| /, ' & ' ],
  [ drop_not => qr/(?<![!=<>])!(?!=)/, '' ], [ drop_invert => qr/~/, '' ],
  [ true_to_false => qr/1'b1/, "1'b0" ],     [ false_to_true => qr/1'b0/, "1'b1" ],
  [ const_plus_one => qr/(?<![\w'.\$])(\d+)(?![\w'.])/, undef ],
);

for my $file (@ARGV) {
  open my $in, '<', $file or die "candidates: cannot read $file\n";
  my @lines = <$in>;
  my $unit = $file =~ m{^rtl/([^/]+)/} ? $1 : 'top';

  # Functions used only in parameter declarations are not logic
  my %elaboration_only;
  for my $name (map { /^\s*function\b.*?(\w+)\s*\(/ ? $1 : () } @lines) {
    $elaboration_only{$name} = 1
      unless grep { /\b\Q$name\E\b/ && !/^\s*function\b/ && !/^\s*(localparam|parameter)\b/ } @lines;
  }

  my ($block, $depth, $opened, $reset, $function, $skip, $assign) = (0, 0, 0, -1, 0, 0, 0);
  for my $number (1 .. @lines) {
    (my $text = $lines[$number - 1]) =~ s/^\s+|\s+$//g;
    (my $code = $text) =~ s{\s*//.*$}{};

    # Track always blocks with their reset branch, functions and assignments
    my $head = $code =~ /^always(_ff|_comb|_latch)?\b/;
    ($block, $depth, $opened) = (1, 0, 0) if $head;
    ($function, $skip) = (1, $elaboration_only{$1} // 0) if $code =~ /^function\b.*?(\w+)\s*\(/;
    $assign = 1 if $code =~ /^assign\b/;
    my $in_reset = $reset >= 0 || $code =~ /\brst_n/;
    my $eligible = ($block && !$head) || ($function && $code !~ /^function\b/) || $assign;
    if ($block) {
      $reset = $depth if $code =~ /^if \(!rst_n/;
      for ($code =~ /\b(begin|end)\b/g) {
        if ($_ eq 'begin') { $depth++; $opened = 1; next }
        $reset = -1 if --$depth == $reset;
      }
      $block = 0 if ($opened && $depth == 0) || (!$opened && $code =~ /;$/ && !$head);
    }
    $function = 0 if $code =~ /^endfunction\b/;
    $assign = 0 if $code =~ /;$/;
    next if !$eligible || $in_reset || $code eq '' || ($function && $skip);
    next if $code =~ /^(for|while|repeat)\b|\$(display|error|fatal|warning|info)|^`/;

    # Mutate only the right-hand side of an assignment, and hide the
    # assignment of a statement that follows its condition on the line
    my $offset = 0;
    $offset = $+[0] if $code !~ /^((end )?else )?(if|case|unique|priority|return)\b/
      && $code =~ /^(assign\s+)?[^=<>!]*?\s(<=|=)\s/;
    my $masked = $code;
    if ($code =~ /^((end )?else )?if \(/) {
      my ($level, $at) = (0, $+[0] - 1);
      for (; $at < length $code; $at++) {
        $level += { '(' => 1, ')' => -1 }->{ substr($code, $at, 1) } // 0;
        last if $level == 0;
      }
      if ($at < length $code) {
        (my $statement = substr($code, $at + 1)) =~ s/^([^=<>!]*?\s)<=(\s)/$1\x01\x01$2/;
        $masked = substr($code, 0, $at + 1) . $statement;
      }
    }

    my @faults;
    for (@operators) {
      my ($name, $pattern, $replace) = @$_;
      my $tail = substr($masked, $offset);
      next unless $tail =~ $pattern;
      my $new = substr($masked, 0, $offset + $-[0]) . ($replace // $1 + 1) . substr($tail, $+[0]);
      $new =~ s/\x01\x01/<=/;
      push @faults, [ $name, $new ] if $new ne $code;
    }
    push @faults, [ 'negate_if', "$1 (!($2))" . ($3 // '') ]
      if $code =~ /^((?:end )?(?:else )?if) \((.*)\)( begin)?$/;
    next unless @faults;

    my ($name, $new_code) = @{ $faults[$number % @faults] };
    (my $new_text = $text) =~ s/^\Q$code\E/$new_code/;
    my $class = (grep { $control{$_} } map { split /[_.]/ } $code =~ /\b([a-z][a-z0-9_.]*)/g) ? 'control' : 'data';
    print join("\t", $file, $number, $unit, $class, $name, $text, $new_text), "\n";
  }
}
