# Elaboration checks, run after read_slang and hierarchy -check -top

# processes to cells
proc

# latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*

# one module, so loops through submodule ports are seen
flatten

# read_slang drives a never-assigned variable or port from an x constant
# through a buffer, and check counts that as driven. We turn every x into an
# $anyseq cell, so a buffer fed by one is an undriven signal.
setundef -anyseq
select -assert-none t:$anyseq %co2 t:$buf %i

# loops, conflicting drivers, used undriven wires, init values, latches
check -assert -noinit -nolatches

stat
