# processes to netlists, then the structural checks
proc
stat

# no latch cell; read_slang turns an incomplete always_comb into a mux loop instead,
# which the loop check below reports
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_DLATCHSR_* t:$_SR_*

# the frontend drives a variable that is never assigned from an x buffer, so list and refuse those
setundef -anyseq t:$buf
select -list t:$anyseq %x3:+[A,Y] w:* %i
select -assert-none t:$anyseq

# no combinational loop, undriven or multiply driven net
check -assert
