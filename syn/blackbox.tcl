# Laid-out units become black boxes after elaboration, so only the wiring above them is synthesized. The
# flow's SYNTH_BLACKBOXES is not used because slang refuses it on instances with interface ports.
foreach module $::env(SCN_BLACKBOXES) {
  blackbox $module ${module}$*
}
hierarchy -top $::env(DESIGN_NAME)
