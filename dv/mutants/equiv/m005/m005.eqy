[gold]
read_slang -D @DEFINE@ @GOLD@/rtl/rn_pkg.sv @GOLD@/rtl/rn_dispatch_pkg.sv @GOLD@/rtl/rn_dispatch_steer.sv @SETUP@/rn_dispatch_steer_legal.sv --top rn_dispatch_steer_legal --unroll-limit=1000000
prep -top rn_dispatch_steer_legal
opt_clean

[gate]
read_slang -D @DEFINE@ @GATE@/rtl/rn_pkg.sv @GATE@/rtl/rn_dispatch_pkg.sv @GATE@/rtl/rn_dispatch_steer.sv @SETUP@/rn_dispatch_steer_legal.sv --top rn_dispatch_steer_legal --unroll-limit=1000000
prep -top rn_dispatch_steer_legal
opt_clean

# The proof is of the steering alone, because the DS2 tags reach it from stage
# registers, which would cut them off from the file limit of the wrapper. The
# limited tags and the steering's own copy of them stay unmatched for the same
# reason.
[match *]
gold-nomatch ds2_dest_legal
gold-nomatch u_steer.ds2_dest_tag

# The mutant changes the producer of a source only for sources of tag 0, so the
# producer nets differ while every output agrees.
gold-nomatch u_steer.*producer*
gold-nomatch u_steer.src_outside_part

# One partition per signal instead of one per bit
[partition *]
merge * \0

# The own partition reads the producer only for a source that is outside the
# group or follows a writer, which a source of tag 0 never does. As free cut
# points these flags would lose that tie to the tags, so the own partition
# takes their gold logic, which their own partitions prove equal.
amend u_steer.src_outside u_steer.own_part
amend u_steer.src_follow u_steer.own_part
amend u_steer.op_affinity u_steer.own_part
amend u_steer.*in_group* u_steer.own_part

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
