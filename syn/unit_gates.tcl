yosys -import

# READ
foreach liberty $::env(GATES_LIBERTY) {
  read_liberty -lib $liberty
}
read_slang --keep-hierarchy -D SYNTHESIS -DMLW_SYNTHESIS -f $::env(GATES_FILELIST) --top $::env(GATES_TOP) {*}$::env(GATES_ARGS)
hierarchy -check -top $::env(GATES_TOP)

# GENERIC GATES
# Technology mapping is left out, so this finishes in minutes where ABC takes an hour on the
# admission engine. Memories are mapped to flops exactly as the flow would.
synth -top $::env(GATES_TOP) -run :fine
memory_map
opt -fast
techmap
opt -fast
tee -o $::env(GATES_REPORT) stat
