#!/usr/bin/env perl
# Mutable logic lines of RTL files: file, line, kind, operator, old and new text
#
# usage: candidates.pl OPERATORS FILE...
#
# A line qualifies when it sits in an always block, a function body or an
# assign statement outside `ifndef SYNTHESIS, is not a declaration, loop
# header or system task, and some operator changes it.
use strict;
use warnings;

my ($operators_file, @files) = @ARGV;
die "usage: candidates.pl OPERATORS FILE...\n" unless defined $operators_file && @files;

# Operators
my @operators;
open my $ops, '<', $operators_file or die "candidates.pl: cannot read $operators_file: $!\n";
while (my $entry = <$ops>) {
  chomp $entry;
  next if $entry =~ /^\s*(#|$)/;
  my ($name, $pattern, $replacement) = split /\t/, $entry, 3;
  die "candidates.pl: $operators_file:$.: expected name, pattern and replacement\n"
    unless defined $replacement && length $pattern;
  push @operators, [$name, qr/$pattern/, $replacement];
}
close $ops;

my $control_words = qr/valid|ready|state|sleep|wait|flush|kill|grant|full|busy|empty|stall|replay/i;
my $if_line = qr/^\s*(?:end\s+)?(?:else\s+)?if\s*\(/;
my $case_line = qr/^\s*(?:unique\s+|priority\s+)?case[zx]?\s*\(/;
my $type_word = qr/(?:logic|bit|int|integer|byte|shortint|longint|reg|wire|genvar|[A-Za-z_]\w*_[te])/;
my $declaration = qr/^\s*(?:typedef|localparam|parameter)\b|^\s*(?:automatic\s+|static\s+|const\s+)?$type_word\b(?:\s+(?:un)?signed)?\s*(?:\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(?:\[[^\]]*\]\s*)*(?:=.*)?;\s*$/;

sub mutate {
  my ($code) = @_;
  for my $op (@operators) {
    my ($name, $pattern, $replacement) = @$op;
    next unless $code =~ $pattern;
    my @groups = map { defined $_ ? $_ : '' } @{^CAPTURE};
    my ($start, $end) = ($-[0], $+[0]);
    (my $text = $replacement) =~ s/\$(\d)/$1 <= @groups ? $groups[$1 - 1] : ''/ge;
    my $mutated = $code;
    substr($mutated, $start, $end - $start) = $text;
    return ($name, $mutated) if $mutated ne $code;
  }
  return;
}

sub paren_balance {
  my ($code) = @_;
  return ($code =~ tr/(//) - ($code =~ tr/)//);
}

for my $file (@files) {
  open my $in, '<', $file or die "candidates.pl: cannot read $file: $!\n";
  my @skip;
  my $in_block_comment = 0;
  my $region = '';
  my $depth = 0;
  my $header = 0;
  my $condition_parens = 0;

  while (my $raw = <$in>) {
    chomp $raw;
    my $number = $.;

    # Comments
    my $code = $raw;
    if ($in_block_comment) {
      if ($code =~ s/^.*?\*\///) { $in_block_comment = 0; } else { next; }
    }
    $code =~ s/\/\*.*?\*\///g;
    if ($code =~ s/\/\*.*$//) { $in_block_comment = 1; }
    $code =~ s/\/\/.*$//;

    # Conditional compilation
    if ($code =~ /^\s*`(ifdef|ifndef)\s+(\w+)/) {
      push @skip, ($1 eq 'ifndef' && $2 eq 'SYNTHESIS') ? 1 : 0;
      next;
    }
    if ($code =~ /^\s*`else\b/) {
      $skip[-1] = 0 if @skip;
      next;
    }
    if ($code =~ /^\s*`endif\b/) {
      pop @skip;
      next;
    }
    next if grep { $_ } @skip;
    next if $code =~ /^\s*$/;

    my $opens = () = $code =~ /\b(?:begin|case|casez|casex|fork)\b/g;
    my $closes = () = $code =~ /\b(?:end|endcase|join|join_any|join_none)\b/g;

    # Region headers
    if ($region eq '') {
      if ($code =~ /^\s*always(?:_comb|_ff|_latch)?\b/) {
        $region = 'always';
        $depth = $opens - $closes;
        $header = $depth > 0 ? 0 : 1;
        next;
      }
      if ($code =~ /^\s*function\b/) {
        $region = 'function';
        $header = $code =~ /;/ ? 0 : 1;
        next;
      }
      if ($code =~ /^\s*assign\b/) {
        $region = 'assign' unless $code =~ /;/;
      } else {
        next;
      }
    } elsif ($region eq 'function') {
      if ($code =~ /^\s*endfunction\b/) {
        $region = '';
        next;
      }
      if ($header) {
        $header = 0 if $code =~ /;/;
        next;
      }
    } elsif ($region eq 'assign') {
      $region = '' if $code =~ /;/;
    } else {
      $depth += $opens - $closes;
      if ($header) {
        $header = 0 if $depth > 0;
        $region = '' if $depth <= 0 && $code =~ /;/;
      } elsif ($depth <= 0) {
        $region = '';
      }
    }

    # Lines that are not logic
    next if $raw =~ /\t/;
    next if $code =~ $declaration;
    next if $code =~ /^\s*for\s*\(/;
    next if $code =~ /\$(?:display|write|error|fatal|warning|info|finish|stop)\b|\b(?:assert|assume|cover)\b/;

    # Kind: control words, if and case conditions and their continuation lines, selects
    my $control = $condition_parens > 0 || $code =~ $control_words || $code =~ $if_line
      || $code =~ $case_line || $code =~ /\?/;
    if ($condition_parens > 0) {
      $condition_parens += paren_balance($code);
    } elsif ($code =~ $if_line || $code =~ $case_line) {
      $condition_parens = paren_balance($code);
    }
    $condition_parens = 0 if $condition_parens < 0;

    my ($name, $mutated) = mutate($code);
    next unless defined $name;

    my $comment = substr($raw, length $code);
    $comment = '' unless substr($raw, 0, length $code) eq $code;
    my $old = $raw;
    my $new = $mutated . $comment;
    s/^\s+|\s+$//g for $old, $new;
    print join("\t", $file, $number, $control ? 'control' : 'data', $name, $old, $new), "\n";
  }
  close $in;
}
