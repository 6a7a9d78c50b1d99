[tasks]
axi
engine
engine_always_ready
host

[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
axi: read_slang -D MPIM_FORMAL_VAULT_AXI -f @RTL_F@ @HARNESS@ --top mpim_vault_port_formal
engine: read_slang -D MPIM_FORMAL_VAULT_ENGINE -f @RTL_F@ @HARNESS@ --top mpim_vault_port_formal
engine_always_ready: read_slang -D MPIM_FORMAL_VAULT_ENGINE -D MPIM_FORMAL_FETCH_ALWAYS_READY -f @RTL_F@ @HARNESS@ --top mpim_vault_port_formal
host: read_slang -D MPIM_FORMAL_VAULT_HOST -f @RTL_F@ @HARNESS@ --top mpim_vault_port_formal
prep -flatten -top mpim_vault_port_formal
opt -full
opt_clean
