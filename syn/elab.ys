# Elaboration checks for one build, after read_slang and hierarchy
proc
flatten
opt_expr -mux_undef
opt_muxtree
opt_expr -mux_undef
opt_clean

# Loops, multiple drivers and latches
check -assert -nolatches

# read_slang ties undriven bits to x. Once don't-care mux inputs are gone, any x left outside
# the memory read ports marks an undriven net (Verilator lint names it).
setundef -anyseq t:$memrd* %n
select -assert-none t:$anyseq
