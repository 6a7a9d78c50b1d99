[tasks]
reach
safety
progress

[options]
mode bmc
reach: depth 80
reach: expect fail
safety: depth 64
progress: depth 96

[engines]
abc bmc3

[script]
reach: read_slang -D MPIM_FORMAL_REACH -D MPIM_FORMAL_EAGER -f @RTL_F@ @HARNESS@ --top mpim_engine_formal
safety: read_slang -D MPIM_FORMAL_ONCE -D MPIM_FORMAL_FAULT -f @RTL_F@ @HARNESS@ --top mpim_engine_formal
progress: read_slang -D MPIM_FORMAL_PROGRESS -G RetireBound=80 -f @RTL_F@ @HARNESS@ --top mpim_engine_formal
prep -flatten -top mpim_engine_formal
memory_map
setundef -init -zero
opt -full
opt_clean
