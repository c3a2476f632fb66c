#!/usr/bin/env perl
# per-module line and branch coverage of rtl/ (checkers left out), exclusions and cover points from merged data
use strict;
use warnings;
use Getopt::Long;

my $min = 90;
my $exclusions = '';
my $uncovered_file = '';
GetOptions('min=f' => \$min, 'exclusions=s' => \$exclusions, 'uncovered=s' => \$uncovered_file)
  or die "usage: report.pl [--min P] [--exclusions FILE] [--uncovered FILE] DATA...\n";
die "report.pl: no coverage data given\n" unless @ARGV;

# coverage points
# one point per source position, so the builds and the parameterizations of a module add up
my %points;
my %covers;
for my $data (@ARGV) {
  open(my $in, '<', $data) or die "report.pl: cannot read $data: $!\n";
  while (my $text = <$in>) {
    next unless $text =~ /^C '(.*)' (\d+)\s*$/;
    my ($keys, $count) = ($1, $2);
    my %key;
    for my $pair (split /\001/, $keys) {
      next if $pair eq '';
      my ($name, $value) = split /\002/, $pair, 2;
      $key{$name} = $value // '';
    }
    my ($file, $line, $type) = ($key{f} // '', $key{l} // 0, $key{t} // '');
    if ($type eq 'user') {
      my $id = "$file:$line:" . ($key{o} // '');
      $covers{$id} //= { file => $file, line => $line, name => $key{o} // '', count => 0 };
      $covers{$id}{count} += $count;
      next;
    }
    next unless $type eq 'line' || $type eq 'branch';
    next unless $file =~ m{^rtl/} && $file !~ m{^rtl/chk/};
    my $id = join(':', $file, $line, $key{n} // '', $type, $key{o} // '');
    $points{$id} //= { file => $file, line => $line, type => $type, what => $key{o} // '', count => 0 };
    $points{$id}{count} += $count;
  }
  close($in);
}
die "report.pl: no rtl line or branch points in the data\n" unless %points;

# exclusions: file, line or first-last with an optional point kind (if, else, case, cond_then, ...), reason
my $errors = 0;
my @rules;
if ($exclusions ne '') {
  open(my $in, '<', $exclusions) or die "report.pl: cannot read $exclusions: $!\n";
  while (my $text = <$in>) {
    chomp $text;
    next if $text =~ /^\s*(#|$)/;
    my ($file, $range, $reason) = split ' ', $text, 3;
    my ($first, $last, $kind) = ($range // '') =~ /^(\d+)(?:-(\d+))?(?::(\w+))?$/;
    if (!defined $first || !defined $reason || $reason !~ /\S/) {
      print "exclusion without a file, line and reason at $exclusions:$.\n";
      ++$errors;
      next;
    }
    push @rules, { file => $file, first => $first, last => $last // $first, kind => $kind, at => $., used => 0,
      hit => 0 };
  }
  close($in);
}
for my $point (values %points) {
  for my $rule (@rules) {
    next unless $point->{file} eq $rule->{file} && $point->{line} >= $rule->{first} && $point->{line} <= $rule->{last};
    next if defined $rule->{kind} && $point->{what} ne $rule->{kind};
    $point->{excluded} = 1;
    ++$rule->{used};
    ++$rule->{hit} if $point->{count} > 0;
  }
}
# an exclusion that matches nothing or is reached no longer says what the code does
for my $rule (@rules) {
  my $where = "$exclusions:$rule->{at} ($rule->{file} $rule->{first})";
  if (!$rule->{used}) {
    print "exclusion at $where matches no coverage point\n";
    ++$errors;
  } elsif ($rule->{hit}) {
    print "exclusion at $where includes $rule->{hit} points that were hit\n";
    ++$errors;
  }
}

# per-module sums
my (%module, %total);
for my $point (values %points) {
  my ($name) = $point->{file} =~ m{([^/]+)\.sv$};
  $name //= $point->{file};
  my $sum = $module{$name} //= {};
  if ($point->{excluded}) {
    ++$sum->{excluded};
    ++$total{excluded};
    next;
  }
  my $hit = $point->{count} > 0 ? 1 : 0;
  $sum->{"$point->{type}_all"}++;
  $sum->{"$point->{type}_hit"} += $hit;
  $total{"$point->{type}_all"}++;
  $total{"$point->{type}_hit"} += $hit;
}

sub percent {
  my ($sum, $type) = @_;
  my $all = $sum->{"${type}_all"} // 0;
  return 100 if $all == 0;
  return 100 * ($sum->{"${type}_hit"} // 0) / $all;
}

sub row {
  my ($name, $sum) = @_;
  return sprintf "%-22s %6.1f%% %5d/%-5d %6.1f%% %5d/%-5d %5d\n", $name,
    percent($sum, 'line'),   $sum->{line_hit} // 0,   $sum->{line_all} // 0,
    percent($sum, 'branch'), $sum->{branch_hit} // 0, $sum->{branch_all} // 0, $sum->{excluded} // 0;
}

printf "%-22s %19s %19s %5s\n", 'module', 'lines', 'branches', 'excl';
print row($_, $module{$_}) for sort keys %module;
print row('total', \%total);

# worst modules
my @worst = sort { percent($module{$a}, 'line') + percent($module{$a}, 'branch') <=>
                   percent($module{$b}, 'line') + percent($module{$b}, 'branch') } keys %module;
splice(@worst, 3) if @worst > 3;
print "worst: ", join(', ', @worst), "\n";

# uncovered points with their source
my @open = sort { $a->{file} cmp $b->{file} || $a->{line} <=> $b->{line} || $a->{what} cmp $b->{what} }
  grep { !$_->{excluded} && $_->{count} == 0 } values %points;
if ($uncovered_file ne '') {
  my %source;
  open(my $out, '>', $uncovered_file) or die "report.pl: cannot write $uncovered_file: $!\n";
  for my $point (@open) {
    my $file = $point->{file};
    if (!$source{$file}) {
      $source{$file} = [];
      if (open(my $src, '<', $file)) { $source{$file} = [<$src>]; close($src); }
    }
    my $text = $source{$file}[$point->{line} - 1] // '';
    $text =~ s/^\s+|\s+$//g;
    printf $out "%s:%d %s %s  %s\n", $file, $point->{line}, $point->{type}, $point->{what}, $text;
  }
  close($out);
}
printf "%d uncovered points%s\n", scalar(@open), $uncovered_file ne '' ? " listed in $uncovered_file" : '';
printf "%d points excluded by %d exclusions\n", $total{excluded} // 0, scalar(@rules);

# cover properties of the checkers
my @cover = sort { $a->{file} cmp $b->{file} || $a->{line} <=> $b->{line} } values %covers;
my $missed = grep { $_->{count} == 0 } @cover;
printf "cover points: %d of %d hit\n", @cover - $missed, scalar(@cover);
printf "  %-20s %10d  %s:%d\n", $_->{name}, $_->{count}, $_->{file}, $_->{line} for @cover;

# verdict
my $fail = $errors > 0;
for my $type ('line', 'branch') {
  next if percent(\%total, $type) >= $min;
  printf "%s coverage %.1f%% is below %g%%\n", $type, percent(\%total, $type), $min;
  $fail = 1;
}
if ($missed) {
  print "cover points never hit: $missed\n";
  $fail = 1;
}
print $fail ? "coverage: FAIL\n" : "coverage: PASS\n";
exit($fail ? 1 : 0);
