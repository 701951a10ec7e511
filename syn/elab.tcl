# Elaboration check: no latch, logic loop, undriven or multiply driven net.
set top $::env(TOP)
set list $::env(LIST)
set libdir $::env(LIBDIR)
set defines [expr {[info exists ::env(DEFINES)] ? $::env(DEFINES) : ""}]

foreach lib [glob $libdir/fakeram*.lib $libdir/fakeregfile*.lib] {
  yosys read_liberty -lib $lib
}
yosys read_slang {*}$defines -f $list --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# A latch is never intended in this design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert
