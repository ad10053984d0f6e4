# Gossan-SGM timing constraints for the full-size synthesis of gsn_top

source [file join [file dirname [info script]] gsn.sdc]

# Margin
# Synthesis spends whatever time a path has to spare on area, so a build that
# meets the clock ends a few ps from it, and a 32-bit adder that it builds as
# a ripple chain can end past it. We hold the margin that we aim for back from
# it, and the report adds it to the slack again. GSN_SYNTH_MARGIN is in ps and
# set by make synth.
if {![info exists ::env(GSN_SYNTH_MARGIN)]} {
  error "gsn_synth.sdc: GSN_SYNTH_MARGIN is not set"
}
set_clock_uncertainty -setup $::env(GSN_SYNTH_MARGIN) [get_clocks clk]
