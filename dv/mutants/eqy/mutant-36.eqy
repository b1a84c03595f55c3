# =============================================================================
# mutant-36.eqy : pk_voq with the message room flag reset to one
# =============================================================================

# pk_voq as synthesized, with the register-file macros as black boxes, so
# that their ports are compared instead of their storage
[gold]
read_slang -DSYNTHESIS --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_64x25 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 @GOLD@/rtl/pkg/pk_pkg.sv @GOLD@/rtl/lib/*.sv @GOLD@/rtl/pk_voq/*.sv @GOLD@/syn/asap7/models/*.sv --top pk_voq
hierarchy -top pk_voq
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_64x25 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 @GATE@/rtl/pkg/pk_pkg.sv @GATE@/rtl/lib/*.sv @GATE@/rtl/pk_voq/*.sv @GATE@/syn/asap7/models/*.sv --top pk_voq
hierarchy -top pk_voq
memory_map
opt_clean

# The flag differs only in the cycle after a reset, when the table clear
# holds the issue stage that reads it. Its names and those of the clear
# flag are left unmatched, so that both flops fall into the partition of
# the issue condition that combines them.
[match pk_voq]
gold-nomatch u_credit.msg_room_r
gold-nomatch u_credit.o_msg_room
gold-nomatch cr_msg_room
gold-nomatch u_cin.i_msg_room
gold-nomatch init_r
gold-nomatch *.i_init_valid

[strategy sat]
use sat
depth 5

# The sat strategy passes a partition whose flop takes another next state,
# so the partition that holds the changed flop is proved by PDR only
[strategy pdr]
use sby
engine abc pdr
pin pk_voq.u_cin.send_ok
