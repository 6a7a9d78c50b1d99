# @GOLD@ and @GATE@ are the roots of the unchanged tree and of the mutant copy

[gold]
read_slang --keep-hierarchy @GOLD@/rtl/mpim_pkg.sv @GOLD@/rtl/mpim_fifo.sv @GOLD@/rtl/mpim_vault_port_tags.sv @GOLD@/rtl/mpim_vault_port_ar.sv @GOLD@/rtl/mpim_vault_port.sv @GOLD@/dv/mutants/mpim_vault_port_reset_env.sv --top mpim_vault_port_reset_env
prep -top mpim_vault_port_reset_env
flatten
memory_map

[gate]
read_slang --keep-hierarchy @GOLD@/rtl/mpim_pkg.sv @GOLD@/rtl/mpim_fifo.sv @GATE@/rtl/mpim_vault_port_tags.sv @GOLD@/rtl/mpim_vault_port_ar.sv @GOLD@/rtl/mpim_vault_port.sv @GOLD@/dv/mutants/mpim_vault_port_reset_env.sv --top mpim_vault_port_reset_env
prep -top mpim_vault_port_reset_env
flatten
memory_map

# flops and the ports of the harness are cut points, except the two tag valid flops
# and the ar and aw state and harness signals around them, which stay inside one
# partition so that their reset values reach the proof
[match *]
nodefault
gold-nomatch env_*
gold-nomatch u_vault_port.u_ar.u_host_tags.next_valid_q
gold-nomatch u_vault_port.u_host_write_tags.next_valid_q
gold-nomatch u_vault_port.u_ar.u_host_tags.next_valid_o
gold-nomatch u_vault_port.u_host_write_tags.next_valid_o
gold-nomatch u_vault_port.host_vp_ar_valid_i
gold-nomatch u_vault_port.u_ar.host_vp_ar_valid_i
gold-nomatch u_vault_port.u_ar.ar_hold_q
gold-nomatch u_vault_port.u_ar.ar_hold_host_q
gold-nomatch u_vault_port.u_ar.ar_room_q
gold-nomatch u_vault_port.host_aw_valid_q
gold-match rst_ni
gold-match *_q
gold-match /.*_q\[[0-9]+\]/
gold-match /[^.]*_i/
gold-match /[^.]*_o/

[collect *]
join *

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
