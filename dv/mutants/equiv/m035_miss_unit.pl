#!/usr/bin/env perl
# Miss unit copies for the m035 proof: m035_miss_unit.pl gold|gate RTL_DIR
use strict;
use warnings;

my ($side, $dir) = @ARGV;
die "usage: m035_miss_unit.pl gold|gate RTL_DIR\n" unless defined $dir && $side =~ /^(gold|gate)$/;

sub slurp {
  my ($file) = @_;
  local $/;
  open my $in, '<', $file or die "$file: $!\n";
  return <$in>;
}

sub spew {
  my ($file, $text) = @_;
  open my $out, '>', $file or die "$file: $!\n";
  print $out $text;
  close $out;
}

# Request seen only while queued, and a free ready for the gate while none is offered
my $unit = slurp("$dir/sp_miss_unit.sv");
$unit =~ s/(    input  logic\s+i_snoop_ready,\n)/$1    input  logic i_junk_ready,\n    output snoop_req_t o_snoop_seen,\n/
  or die "sp_miss_unit.sv: no snoop ready\n";
$unit =~ s/^\);\n/);\n  assign o_snoop_seen = o_snoop.queued ? o_snoop : '0;\n/m
  or die "sp_miss_unit.sv: no port list\n";
if ($side eq 'gate') {
  $unit =~ s/\.i_snoop_ready    \(i_snoop_ready\)/.i_snoop_ready    (o_snoop.valid ? i_snoop_ready : i_junk_ready)/
    or die "sp_miss_unit.sv: no snoop ready connection\n";
}
spew("$dir/sp_miss_unit.sv", $unit);

# Answer timing, and the line delay seen only where a snoop was taken
my $snoop = slurp("$dir/sp_miss_unit_snoop.sv");
my $extra = <<'SV';
  always_comb assume (i_snoop_rsp.valid == stage_valid_r[PIPE_STAGES-1]);

  (* keep *) line_addr_t [PIPE_STAGES-1:0] stage_line_seen;
  for (genvar k = 0; k < PIPE_STAGES; k++) begin : g_seen
    assign stage_line_seen[k] = stage_valid_r[k] ? stage_line_r[k] : '0;
  end

SV
$snoop =~ s/^(endmodule)/$extra$1/m or die "sp_miss_unit_snoop.sv: no endmodule\n";
spew("$dir/sp_miss_unit_snoop.sv", $snoop);

# Presented valid exactly when an entry is selected
my $queue = slurp("$dir/sp_miss_unit_snoop_queue.sv");
$queue =~ s/^(endmodule)/  always_comb assume (select_valid_r == (select_r != '0));\n\n$1/m
  or die "sp_miss_unit_snoop_queue.sv: no endmodule\n";
spew("$dir/sp_miss_unit_snoop_queue.sv", $queue);
