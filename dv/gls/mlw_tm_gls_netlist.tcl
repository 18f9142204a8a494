yosys -import

# READ
foreach liberty $::env(GLS_LIBERTY) {
  read_liberty -lib $liberty
}
read_verilog $::env(GLS_NETLIST)

# ROUTED UNITS
# Slang names a module after its instance path, so each routed netlist takes the name of the
# synthesized module that it replaces. Hierarchy then fails on any port that does not match.
foreach {unit netlist} $::env(GLS_LAYOUTS) {
  set module "mlw_${unit}\$mlw_tm.u_${unit}"
  if {[llength [tee -q -s result.string select -list-mod $module]] != 1} {
    error "no module $module in $::env(GLS_NETLIST)"
  }
  delete $module
  read_verilog $netlist
  yosys rename mlw_$unit $module
}
hierarchy -check -top mlw_tm
check -assert

# WRITE
write_verilog -noattr $::env(GLS_OUTPUT)
