yosys -import

set top $::env(ELAB_TOP)
set macro_libraries [expr {[info exists ::env(ELAB_LIBERTY)] ? $::env(ELAB_LIBERTY) : ""}]

# READ
foreach liberty $macro_libraries {
  read_liberty -lib $liberty
}
read_slang -f $::env(ELAB_FILELIST) --top $top {*}$::env(ELAB_ARGS)
hierarchy -check -top $top
yosys proc

# LATCHES
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr} {t:$_DLATCH*} {t:$_SR_*}

# INITIAL VALUES
select -assert-none a:init {t:$meminit*}

# Read_slang drives an unassigned variable or port with x, which check does not see. The x constants
# are therefore turned into cells and must not exist. The behavioral RAM models return x on purpose,
# so this runs only on the builds with the macros.
if {[info exists ::env(ELAB_X_CHECK)]} {
  setundef -anyseq
  opt_clean
  select -assert-none {t:$anyseq %co w:* %i}
}

# LOOPS AND DRIVERS
flatten
check -assert
