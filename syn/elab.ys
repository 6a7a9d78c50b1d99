read_slang --keep-hierarchy -f $(FILELIST) dv/models/fakeram7_64x256.sv --top $(TOP) $(PARAMS)
hierarchy -check -top $(TOP)
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat -top $(TOP)
