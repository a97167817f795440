# =============================================================================
# dsc_synth.sdc : constraints before placement
# =============================================================================

source [file join [file dirname [info script]] dsc_top.sdc]

# No reset exception. Both resets are synchronous, so every flop takes them
# through its data logic and no flop has a reset pin. rst_n and presetn are
# timed as data inputs with the port delays above, up to every register and
# every output that they gate.
