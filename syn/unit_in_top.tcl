# One unit of the top (HBF_KEEP_UNIT) synthesized in the context of the whole
# elaborated top, so that its modules keep the names and ports of the black
# boxes of the shell run and the two netlists link. Every other unit is
# black-boxed and the shell logic is deleted.
set top $::env(DESIGN_NAME)
set keep $::env(HBF_KEEP_UNIT)

set kept {}
foreach unit $::env(HBF_UNITS) {
  foreach module [tee -q -s result.string select -list-mod ${unit}\$*] {
    if {$unit == $keep} {
      setattr -mod -set keep_hierarchy 1 $module
      lappend kept $module
    } else {
      blackbox $module
    }
  }
}
if {[llength $kept] == 0} {
  error "unit_in_top: no module of $keep under $top"
}

# The shell keeps only the instances of the unit, marked keep because their
# outputs now drive nothing. The nets that lose their driver are tied to zero,
# which the kept hierarchy does not propagate into the unit.
flatten $top
set others [list $top/c:*]
foreach module $kept {
  lappend others $top/t:$module %d
  setattr -set keep 1 $top/t:$module
}
delete {*}$others
setundef -undriven -zero $top
opt_clean $top
