[gold]
read_slang -D @DEFINE@ @GOLD@/rtl/rn_pkg.sv @GOLD@/rtl/rn_dispatch_pkg.sv @GOLD@/rtl/rn_prefix_pick.sv @GOLD@/rtl/rn_dispatch_steer.sv @GOLD@/rtl/rn_dispatch_pick.sv @GOLD@/rtl/rn_dispatch.sv @SETUP@/rn_dispatch_legal.sv --top rn_dispatch_legal --unroll-limit=1000000
prep -top rn_dispatch_legal
# The case tables become ROMs, which the SAT strategy would skip
memory_map
opt_clean
async2sync

[gate]
read_slang -D @DEFINE@ @GATE@/rtl/rn_pkg.sv @GATE@/rtl/rn_dispatch_pkg.sv @GATE@/rtl/rn_prefix_pick.sv @GATE@/rtl/rn_dispatch_steer.sv @GATE@/rtl/rn_dispatch_pick.sv @GATE@/rtl/rn_dispatch.sv @SETUP@/rn_dispatch_legal.sv --top rn_dispatch_legal --unroll-limit=1000000
prep -top rn_dispatch_legal
memory_map
opt_clean
async2sync

# The producer of a source is only read when the source names a register, and
# the mutant changes it only for sources of tag 0, so these nets differ while
# every output agrees. Left unmatched, they are proved through their readers.
[match *]
gold-nomatch u_dispatch.u_steer.*producer*
gold-nomatch u_dispatch.u_steer.src_outside_part
gold-nomatch u_dispatch.u_steer.*in_ds2*

# One partition per signal instead of one per bit, so that the unit gives a few
# hundred proofs instead of some 35,000
[partition *]
merge * \0

# A wide partition that plain SAT does not finish in a minute goes to PDR, which
# merges the identical logic of both sides before it searches
[strategy sat]
use sat
depth 2
timeout 60

[strategy pdr]
use sby
engine abc pdr
xprop off
