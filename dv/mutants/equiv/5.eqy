# Row 5 sets a default that every read of counter_word overrides: the value
# is used only under counter_hit, where it is loaded from the counters.
[gold]
read_slang @PACKAGE@ @INTERFACES@ @GOLD@ --top dsc_pm --allow-toplevel-iface-ports
prep -top dsc_pm
flatten

[gate]
read_slang @PACKAGE@ @INTERFACES@ @GATE@ --top dsc_pm --allow-toplevel-iface-ports
prep -top dsc_pm
flatten

[match dsc_pm]
gold-nomatch counter_word
gate-nomatch counter_word

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
