# Elaboration checks, run after read_slang and hierarchy -check -top

# processes to cells
proc

# latches
# An always_comb that misses a branch comes out of read_slang as a loop
# rather than a latch, and check reports it as such below.
select -list t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*

# one module, so loops through submodule ports are seen
flatten
stat

# read_slang drives a never-assigned variable or port from an x constant
# through a buffer, and check counts that as driven. We turn every x into an
# $anyseq cell, so a buffer fed by one is an undriven signal.
setundef -anyseq
select -list t:$anyseq %co2 t:$buf %i %co1:+[Y] w:* %i
select -assert-none t:$anyseq %co2 t:$buf %i

# loops, conflicting drivers, used undriven wires, init values, latches
check -assert -noinit -nolatches

