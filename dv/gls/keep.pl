# Writes the testbench file list with unit netlists in place of their RTL.
# Usage: perl dv/gls/keep.pl <out folder> <netlist>...
use strict;
use warnings;
my ($out, @netlists) = @ARGV;
my $instance = qr/^\s*(thn_\w+)\s*(?:#\s*\(.*?\)\s*)?(u_\w+)\s*\(/ms;

# RTL HIERARCHY
# One module a file, named after the file. Instances are named u_<name>.
open my $list, '<', 'rtl/thn.f' or die "rtl/thn.f: $!\n";
chomp(my @files = grep { /\.sv$/ } <$list>);
my (%file, %children);
for my $path (@files) {
  (my $module = $path) =~ s{.*/|\.sv$}{}g;
  $file{$module} = $path;
  open my $source, '<', $path or die "$path: $!\n";
  my $text = do { local $/; <$source> };
  $children{$module}{$2} = $1 while $text =~ /$instance/g;
}

# NETLISTS
# A netlist keeps the RTL modules that it instantiates, the children of a
# parent synthesized with black boxes.
my %replaced;
for my $path (@netlists) {
  open my $netlist, '<', $path or die "$path: $!\n";
  my ($module, %kept);
  while (<$netlist>) {
    $module //= $1 if /^module\s+\\?(\w+)/;
    $kept{$2} = $1 if /^\s*\\?(thn_\w+)\s+\\?(\S+)\s*\(/ && exists $file{$1};
  }
  $module && exists $file{$module} or die "$path: no RTL module\n";
  $replaced{$module} = 1;
  $children{$module} = \%kept;
}

# KEPT RTL
my %used = (thn_pkg => 1);
my @walk = ('thn_top');
while (my $module = shift @walk) {
  next if $used{$module}++;
  push @walk, values %{$children{$module} // {}};
}
my @kept = grep { my ($m) = m{([^/]+)\.sv$}; $used{$m} && !$replaced{$m} } @files;

# COVERAGE PROBE
# A probe net inside a netlist is tied to zero. It feeds only the covergroups.
open my $probe, '<', 'dv/tb/tb_cover_if.sv' or die "tb_cover_if.sv: $!\n";
open my $tied, '>', "$out/tb_cover_if.sv" or die "$out: $!\n";
while (<$probe>) {
  if (/= tb_top\.u_dut\.([\w.]+);/) {
    my ($module, @path) = ('thn_top', split /\./, $1);
    pop @path;
    my $inside = $replaced{$module};
    for (@path) { $module = $children{$module}{$_} // ''; $inside ||= $replaced{$module} }
    s/= tb_top\.u_dut\.[\w.]+;/= '0;/ if $inside;
  }
  print $tied $_;
}

# TESTBENCH FILE LIST
open my $testbench, '<', 'dv/tb/tb.f' or die "dv/tb/tb.f: $!\n";
while (<$testbench>) {
  if    (m{^-f rtl/thn\.f}) { print "$_\n" for @kept }
  elsif (/tb_cover_if/)     { print "$out/tb_cover_if.sv\n" }
  else                      { print }
}
