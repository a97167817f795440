# =============================================================================
# dsc_synth.sdc : constraints before placement
# =============================================================================

source [file join [file dirname [info script]] dsc_top.sdc]

# No reset exception. Both resets are synchronous, so every flop takes them
# through its data logic and no flop has a reset pin. rst_n and presetn are
# timed as data inputs with the port delays above, up to every register and
# every output that they gate.

# Synthesis of the whole engine has no placement, whose repair would buffer
# every net of large fan-out. This limit has synthesis build those trees, so
# that the timing before layout counts them and optimizes around them.
set_max_fanout 16 [current_design]
