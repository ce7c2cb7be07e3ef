#!/usr/bin/env perl
# ============================================================================
# mutate.pl : apply one mutation operator to one line of text
# ============================================================================
use strict;
use warnings;

my ($op, $text) = @ARGV;
my %compare = ('<' => '>=', '>=' => '<', '>' => '<=');
my %bitwise = ('&' => '|', '|' => '&', '^' => '&');

for ($text) {
    if    ($op eq 'invert')   { s/if \((.*)\)( begin)?\s*$/if (!($1))@{[defined $2 ? $2 : '']}/ }
    elsif ($op eq 'equal')    { s/ (==|!=) / ' ' . ($1 eq '==' ? '!=' : '==') . ' ' /e }
    elsif ($op eq 'logic')    { s/ (&&|\|\|) / ' ' . ($1 eq '&&' ? '||' : '&&') . ' ' /e }
    elsif ($op eq 'compare')  { s/ (<|>=|>) / ' ' . $compare{$1} . ' ' /e }
    elsif ($op eq 'flag')     { s/<= 1'b([01]);/ "<= 1'b" . (1 - $1) . ';' /e }
    elsif ($op eq 'sign')     { s/ (\+|-) / ' ' . ($1 eq '+' ? '-' : '+') . ' ' /e }
    elsif ($op eq 'constant') { s/([0-9]+)'d([0-9]+)/ "$1'd" . ($2 + 1 < 2**$1 ? $2 + 1 : $2 - 1) /e }
    elsif ($op eq 'bitwise')  { s/ (&|\||\^) / ' ' . $bitwise{$1} . ' ' /e }
    elsif ($op eq 'shift')    { s/(>>>|>>|<<) ([0-9]+)/ "$1 " . ($2 + 1) /e }
    elsif ($op eq 'drop')     { s/ \+ [A-Za-z_][A-Za-z0-9_]*(\[[^\]]*\])?(?=[;)])// }
    else                      { die "unknown operator $op\n" }
}
print "$text\n";
