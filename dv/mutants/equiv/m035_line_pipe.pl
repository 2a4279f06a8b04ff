#!/usr/bin/env perl
# Line pipe copies for the m035 proof: m035_line_pipe.pl gold|gate FILE
use strict;
use warnings;

my ($side, $file) = @ARGV;
die "usage: m035_line_pipe.pl gold|gate FILE\n" unless defined $file && $side =~ /^(gold|gate)$/;
my $text = do { local $/; open my $in, '<', $file or die "$file: $!\n"; <$in> };
my ($head, $body) = $text =~ /\A(.*?^\);\n)(.*)\z/ms or die "$file: no port list\n";

# The gate sees what the fault sends while no snoop is queued
if ($side eq 'gate') {
  $body =~ s/(?<!\.)\bi_snoop\b/snoop_seen/g;
  $body =~ s/(?<!\.)\bi_bq_snoop_match\b/bq_snoop_match_seen/g;
  $body = "  snoop_req_t snoop_seen;\n"
    . "  logic [BANKS-1:0] bq_snoop_match_seen;\n"
    . "  assign snoop_seen = i_snoop.queued || i_snoop.valid ? i_snoop\n"
    . "      : '{valid: 1'b0, queued: 1'b0, line: '1, invalidate: 1'b1};\n"
    . "  assign bq_snoop_match_seen = i_snoop.queued || i_snoop.valid ? i_bq_snoop_match\n"
    . "      : i_junk_match;\n"
    . $body;
}
$head =~ s/(    input  snoop_req_t\s+i_snoop,\n)/$1    input  logic [BANKS-1:0] i_junk_match,\n/
  or die "$file: no snoop input\n";
$head =~ s/(    output logic\s+o_snoop_ready,\n)/$1    output logic o_snoop_ready_seen,\n/
  or die "$file: no snoop ready\n";
$body = "  assign o_snoop_ready_seen = i_snoop.valid && o_snoop_ready;\n" . $body;

open my $out, '>', $file or die "$file: $!\n";
print $out $head, $body;
close $out;
