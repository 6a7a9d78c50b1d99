# @GOLD@ and @GATE@ are the roots of the unchanged tree and of the mutant copy

[gold]
read_slang --keep-hierarchy @GOLD@/rtl/mpim_pkg.sv @GOLD@/rtl/mpim_fifo.sv @GOLD@/rtl/mpim_vault_port.sv @GOLD@/dv/mutants/mpim_vault_port_reset_env.sv --top mpim_vault_port_reset_env
prep -top mpim_vault_port_reset_env
flatten
memory_map

[gate]
read_slang --keep-hierarchy @GOLD@/rtl/mpim_pkg.sv @GOLD@/rtl/mpim_fifo.sv @GATE@/rtl/mpim_vault_port.sv @GOLD@/dv/mutants/mpim_vault_port_reset_env.sv --top mpim_vault_port_reset_env
prep -top mpim_vault_port_reset_env
flatten
memory_map

# flops and ports are cut points, except the read tag flop and the ar state and
# harness signals around it, which stay inside one partition so that their
# reset values reach the proof
[match *]
nodefault
gold-nomatch env_*
gold-nomatch u_vault_port.host_rtag_next_valid_q
gold-nomatch u_vault_port.host_vp_ar_valid_i
gold-nomatch u_vault_port.ar_hold_q
gold-nomatch u_vault_port.ar_hold_host_q
gold-match rst_ni
gold-match *_q
gold-match /.*_q\[[0-9]+\]/
gold-match *_i
gold-match *_o

[collect *]
join *

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
