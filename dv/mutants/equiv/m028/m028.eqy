[gold]
read_slang -D @DEFINE@ @GOLD@/rtl/rn_pkg.sv @GOLD@/rtl/rn_regstat.sv --top rn_regstat
prep -top rn_regstat
async2sync

[gate]
read_slang -D @DEFINE@ @GATE@/rtl/rn_pkg.sv @GATE@/rtl/rn_regstat.sv --top rn_regstat
prep -top rn_regstat
async2sync

[strategy sat]
use sat
depth 2
