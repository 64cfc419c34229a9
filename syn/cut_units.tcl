# Cut the black-box units out of a top. Their pins become ports of the top, so the glue
# gets the same port budgets in cgf.sdc as the units. Clock pins are left out, because
# a clock leaving through an output would be timed as data.
if {[env_var_exists_and_non_empty SYNTH_BLACKBOXES]} {
  set top $::env(DESIGN_NAME)
  yosys proc
  flatten
  select -module $top
  expose -evert {*}[lmap module $::env(SYNTH_BLACKBOXES) {string cat t: $module}]
  select -clear
  delete -port $top/w:*.clk
  select -assert-none {*}[lmap module $::env(SYNTH_BLACKBOXES) {string cat $top/t: $module}]
}
