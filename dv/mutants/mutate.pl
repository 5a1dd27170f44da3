#!/usr/bin/env perl
use strict;
use warnings;

# FAULT OPERATORS
# Each one replaces the first match in the code part of a line.
my @order = qw(eq ne land lor lt gt inc dec one zero not inv ternary index and or xor);
my %rule = (
  eq   => [qr/(?<![=!])==(?!=)/,         "!="],
  ne   => [qr/!=(?!=)/,                  "=="],
  land => [qr/&&/,                       "||"],
  lor  => [qr/\|\|/,                     "&&"],
  lt   => [qr/(?<![<=!])<(?![<=])/,      "<="],
  gt   => [qr/(?<![-=>|])>(?![>=])/,     ">="],
  inc  => [qr/\+ 1\b/,                   "- 1"],
  dec  => [qr/- 1'b1\b/,                 "+ 1'b1"],
  one  => [qr/1'b1\b/,                   "1'b0"],
  zero => [qr/1'b0\b/,                   "1'b1"],
  not  => [qr/!(?!=)/,                   ""],
  inv  => [qr/(?<!\^)~(?![&|^])/,        ""],
  and  => [qr/(?<![&~])&(?!&)/,          "|"],
  or   => [qr/(?<![|~])\|(?![|=-])/,     "&"],
  xor  => [qr/(?<!~)\^(?!~)/,            "|"],
);
my $simple = qr/[\w'.]+(?:\[[\w+\- ]*\])?/;

# A line is control when one of its names has a part below (valid, rd_en,
# wr_ptr_r, grants) or ends in state_r or state_nxt.
my %control_part = map { $_ => 1 } qw(valid vld ready rdy grant gnt count cnt ptr enable en busy
  full empty pend pending credit stall push pop req ack sel psel penable head tail);

sub is_control {
  my ($code) = @_;
  for my $name ($code =~ /\b([A-Za-z_]\w*)/g) {
    return 1 if $name =~ /state_(r|nxt)$/;
    for my $part (split /_/, lc $name) {
      $part =~ s/s$//;
      return 1 if $control_part{$part};
    }
  }
  return 0;
}

sub mutate_code {
  my ($code, $op) = @_;
  if ($op eq "ternary") {
    return "" if ($code =~ tr/?//) != 1;
    return "" unless $code =~ /\?\s*$simple\s*:\s*$simple\s*[;,)]/;
    return $code =~ s/\?\s*($simple)\s*:\s*($simple)(\s*[;,)])/? $2 : $1$3/r;
  }
  if ($op eq "index") {
    return "" unless $code =~ /\w\[([A-Za-z_]\w*|\d+)\]/;
    my $index = $1;
    my $next = $index =~ /^\d+$/ ? $index + 1 : "$index + 1";
    return $code =~ s/(\w)\[\Q$index\E\]/$1\[$next]/r;
  }
  my ($match, $new) = @{$rule{$op}};
  return $code =~ $match ? $code =~ s/$match/$new/r : "";
}

sub split_comment {
  my ($text) = @_;
  # A split at offset 0 leaves no empty field, so a comment in column 0 would pass for code
  my ($code, $comment) = $text =~ m{^((?:(?!//).)*)(.*)$};
  return ($code, $comment);
}

my $mode = shift @ARGV // "";

# CANDIDATES
if ($mode eq "scan") {
  for my $file (@ARGV) {
    open my $in, "<", $file or die "$file: $!";
    my $number = 0;
    my $depth  = 0;
    while (my $text = <$in>) {
      chomp $text;
      $number++;
      last if $text =~ m{^\s*//\s*ASSERTIONS};

      # Conditional code is either simulation only or left out of the benches
      $depth++ if $text =~ /^\s*`if(n?def)\b/;
      $depth-- if $text =~ /^\s*`endif\b/;
      next if $depth > 0 || $text =~ /^\s*`/;

      my ($code) = split_comment($text);
      next if $code !~ /\S/;
      next if $code =~ /^\s*(input|output|inout|logic|wire|bit|byte|int|integer|localparam|parameter|typedef|import|module|package|function|task|genvar|\w+_t\s)/;
      next if $code =~ /\b(assert|assume|cover|property)\b|\$(error|fatal|display)/;
      my @fit = grep { mutate_code($code, $_) ne "" } @order;
      next unless @fit;
      printf "%s\t%d\t%s\t%s\n", $file, $number, (is_control($code) ? "control" : "data"), join(",", @fit);
    }
  }

# ONE LINE
} elsif ($mode eq "apply") {
  my $op = shift @ARGV;
  my $text = <STDIN>;
  chomp $text;
  my ($code, $comment) = split_comment($text);
  my $new = mutate_code($code, $op);
  die "operator $op does not fit\n" if $new eq "";
  print "$new$comment\n";

} else {
  die "usage: mutate.pl scan FILE... | mutate.pl apply OPERATOR <LINE\n";
}
