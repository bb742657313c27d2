proc
flatten

# UNDRIVEN VARIABLES
# read_slang ties an undriven variable or output to x through a buffer, which
# check does not report, so such buffers are marked and listed here.
setundef -anyseq t:$buf
select -list t:$anyseq %co3 w:* %i
select -assert-none t:$anyseq

# LATCHES, LOOPS, UNDRIVEN AND MULTIPLY DRIVEN NETS
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_DLATCHSR_* t:$_SR_*
check -assert -noinit
