[tasks]
records
read_error
release
host_wait
fault
fault_no_clear
progress

[options]
mode bmc
~progress: depth 18
progress: depth 32

[engines]
smtbmc bitwuzla

[script]
records: read_slang -D MPIM_FORMAL_RECORDS -f @RTL_F@ @HARNESS@ --top mpim_sequencer_formal
read_error: read_slang -D MPIM_FORMAL_READ_ERROR -f @RTL_F@ @HARNESS@ --top mpim_sequencer_formal
release: read_slang -D MPIM_FORMAL_RELEASE -f @RTL_F@ @HARNESS@ --top mpim_sequencer_formal
host_wait: read_slang -D MPIM_FORMAL_HOST_WAIT -f @RTL_F@ @HARNESS@ --top mpim_sequencer_formal
fault: read_slang -D MPIM_FORMAL_FAULT -f @RTL_F@ @HARNESS@ --top mpim_sequencer_formal
fault_no_clear: read_slang -D MPIM_FORMAL_FAULT -D MPIM_FORMAL_NO_HALT_CLEAR -f @RTL_F@ @HARNESS@ --top mpim_sequencer_formal
progress: read_slang -D MPIM_FORMAL_PROGRESS -G RetireBound=30 -f @RTL_F@ @HARNESS@ --top mpim_sequencer_formal
prep -flatten -top mpim_sequencer_formal
opt -full
opt_clean
