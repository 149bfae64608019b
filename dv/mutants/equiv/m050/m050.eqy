[gold]
read_slang -D @DEFINE@ @GOLD@/rtl/rn_pkg.sv @GOLD@/rtl/rn_dispatch_pkg.sv @GOLD@/rtl/rn_prefix_pick.sv @GOLD@/rtl/rn_dispatch_steer.sv @GOLD@/rtl/rn_dispatch_pick.sv @GOLD@/rtl/rn_dispatch.sv --top rn_dispatch --unroll-limit=1000000
prep -top rn_dispatch
# The case tables become ROMs, which the SAT strategy would skip
memory_map
opt_clean
async2sync

[gate]
read_slang -D @DEFINE@ @GATE@/rtl/rn_pkg.sv @GATE@/rtl/rn_dispatch_pkg.sv @GATE@/rtl/rn_prefix_pick.sv @GATE@/rtl/rn_dispatch_steer.sv @GATE@/rtl/rn_dispatch_pick.sv @GATE@/rtl/rn_dispatch.sv --top rn_dispatch --unroll-limit=1000000
prep -top rn_dispatch
memory_map
opt_clean
async2sync

# These are formed again from the turn flop and the waiting flags in every
# partition that reads them. As free cut points they would lose the tie between
# the choice and the turn flop that the turn rule relies on. The flattened pick
# module and the choice record name the same nets again.
[match *]
gold-nomatch ds1_thread
gold-nomatch choice_valid
gold-nomatch choice_thread
gold-nomatch other_first
gold-nomatch ds1_choice
gold-nomatch u_pick.ds1_choice
gold-nomatch u_pick.ds1_thread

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
