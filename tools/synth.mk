# SYNTHESIS: gatesyn runs tools/synth.tcl on the settings that syn/synth.mk exports
SYNTH_CMD = gatesyn tools/synth.tcl
