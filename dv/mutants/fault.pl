# One-line fault for a mutant

use strict;
use warnings;

my $text = $ENV{TEXT};
my ($code, $comment) = $text =~ m{^(.*?)(\s*//.*)?$};
$comment //= '';
my $forced = $ENV{PARITY} ? "1'b1" : "1'b0";
my $balanced = qr/(\((?:[^()]++|(?-1))*\))/;

# Each operator changes the first place on the line where it applies
my %change = (
  equal     => sub { $_[0] =~ s/(?<![=!<>])==(?!=)/!=/ },
  not_equal => sub { $_[0] =~ s/!=(?!=)/==/ },
  compare   => sub { $_[0] =~ s/ < / <= / || $_[0] =~ s/ > / >= / || $_[0] =~ s/ >= / > / },
  logic     => sub { $_[0] =~ s/ && / || / || $_[0] =~ s/ \|\| / && / },
  step      => sub { $_[0] =~ s/ ([+-]) (1'b1|'d1|1)(?![\w'.])/' ' . ($1 eq '+' ? '-' : '+') . " $2"/e },
  constant  => sub { $_[0] =~ s/1'b([01])/"1'b" . (1 - $1)/e || $_[0] =~ s/(?<![\w'])'([01])(?!\w)/"'" . (1 - $1)/e },
  invert    => sub { $_[0] =~ s/[~!](?=[\w(])// },
  condition => sub { $_[0] =~ s/\bif $balanced/if ($forced)/ },
  reset     => sub {
    $ENV{RESET} && ($_[0] =~ s/<= '([01]);/"<= '" . (1 - $1) . ";"/e || $_[0] =~ s/<= 1'b([01]);/"<= 1'b" . (1 - $1) . ";"/e)
  },
  index => sub {
    $_[0] =~ s/\[(\w+)\]/my $at = $1; $at =~ m{^\d+$} ? '[' . ($at + 1) . ']' : "[$at + 1]"/e
  },
);

# Take the first operator that applies, starting at the rotation point
my @names = @ARGV;
for my $step (0 .. $#names) {
  my $name = $names[($ENV{START} + $step) % @names];
  my $mutated = $code;
  if ($change{$name}->($mutated) && $mutated ne $code) {
    $name = 'reset' if $name eq 'constant' && $ENV{RESET};
    print "$name\t$mutated$comment\n";
    last;
  }
}
