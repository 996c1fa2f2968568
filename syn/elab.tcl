set top $::env(ELAB_TOP)
set params {}
if {[info exists ::env(ELAB_PARAMS)]} { set params $::env(ELAB_PARAMS) }
yosys read_slang -D SYNTHESIS -f $::env(ELAB_FLIST) {*}$::env(ELAB_FILES) {*}$params --top $top
yosys hierarchy -check -top $top
yosys proc

# Undriven bits, which read_slang drives with x
set buffers [yosys tee -q -s result.string dump t:\$buf]
set undriven [regexp -all -inline {connect \\A [^\n]*[0-9]+'[01xz]*x[^\n]*\n\s*connect \\Y [^\n]*} $buffers]
if {[llength $undriven] > 0} {
  puts [join $undriven "\n"]
  error "undriven nets in $top"
}

# Latches, loops and multiply driven nets
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH* t:\$_SR_*
yosys check -assert
