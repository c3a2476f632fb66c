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

# exclusions: file, line or first-last with an optional point kind (if, else, case, cond_then, ...), reason;
# or the word cover, a cover property's name or file:line, reason
my $errors = 0;
my @rules;
my @cover_rules;
if ($exclusions ne '') {
  open(my $in, '<', $exclusions) or die "report.pl: cannot read $exclusions: $!\n";
  while (my $text = <$in>) {
    chomp $text;
    next if $text =~ /^\s*(#|$)/;
    if ($text =~ /^\s*cover\s/) {
      my (undef, $which, $reason) = split ' ', $text, 3;
      if (!defined $reason || $reason !~ /\S/) {
        print "cover exclusion without a name and reason at $exclusions:$.\n";
        ++$errors;
        next;
      }
      push @cover_rules, { which => $which, reason => $reason, at => $., used => 0 };
      next;
    }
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

# cover properties of the checkers; one never hit must be listed with its reason, and a listed one must not be hit
my @cover = sort { $a->{file} cmp $b->{file} || $a->{line} <=> $b->{line} } values %covers;
for my $point (@cover) {
  for my $rule (@cover_rules) {
    next unless $rule->{which} eq $point->{name} || $rule->{which} eq "$point->{file}:$point->{line}";
    $point->{reason} = $rule->{reason};
    ++$rule->{used};
    if ($point->{count} > 0) {
      print "cover exclusion at $exclusions:$rule->{at} ($rule->{which}) was hit $point->{count} times\n";
      ++$errors;
    }
  }
}
for my $rule (@cover_rules) {
  next if $rule->{used};
  print "cover exclusion at $exclusions:$rule->{at} ($rule->{which}) matches no cover property\n";
  ++$errors;
}
my $missed = grep { $_->{count} == 0 && !defined $_->{reason} } @cover;
my $listed = grep { $_->{count} == 0 && defined $_->{reason} } @cover;
printf "cover points: %d of %d hit, %d listed with a reason\n", @cover - $missed - $listed, scalar(@cover), $listed;
for my $point (@cover) {
  my $note = $point->{count} > 0 ? '' : defined $point->{reason} ? '  (listed)' : '  (never hit)';
  printf "  %-28s %10d  %s:%d%s\n", $point->{name}, $point->{count}, $point->{file}, $point->{line}, $note;
}

# verdict
my $fail = $errors > 0;
for my $type ('line', 'branch') {
  next if percent(\%total, $type) >= $min;
  printf "%s coverage %.1f%% is below %g%%\n", $type, percent(\%total, $type), $min;
  $fail = 1;
}
if ($missed) {
  print "cover points never hit and not listed: $missed\n";
  $fail = 1;
}
print $fail ? "coverage: FAIL\n" : "coverage: PASS\n";
exit($fail ? 1 : 0);
