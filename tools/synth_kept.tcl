# Synthesis with the units of SYNTH_KEEP_MODULES kept as modules of their own
# ports, so that the layout can keep them and each can be proved alone
set_keep_hierarchy -in_place $::env(SYNTH_KEEP_MODULES)
source [file join [file dirname [info script]] synth.tcl]
