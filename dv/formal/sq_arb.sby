[tasks]
pf
sriov
ring
pf_reach pf reach
sriov_reach sriov reach
ring_reach ring reach

[options]
~reach: mode bmc
reach: mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
pf: read_slang mbo_pkg.sv mbo_fifo.sv mbo_rr_arb.sv mbo_sq_arb_class.sv mbo_sq_arb_claim.sv mbo_sq_arb_fn.sv mbo_sq_arb.sv mbo_sq_arb_fv.sv --top mbo_sq_arb_fv -G NUM_FUNCS=1 -G IOQ_PER_FUNC=4
ring: read_slang mbo_pkg.sv mbo_fifo.sv mbo_rr_arb.sv mbo_sq_arb_class.sv mbo_sq_arb_claim.sv mbo_sq_arb_fn.sv mbo_sq_arb.sv mbo_sq_arb_fv.sv --top mbo_sq_arb_fv -G NUM_FUNCS=1 -G IOQ_PER_FUNC=4 -G GROUP_SIZE=2
sriov: read_slang mbo_pkg.sv mbo_fifo.sv mbo_rr_arb.sv mbo_sq_arb_class.sv mbo_sq_arb_claim.sv mbo_sq_arb_fn.sv mbo_sq_arb.sv mbo_sq_arb_fv.sv --top mbo_sq_arb_fv -G NUM_FUNCS=2 -G IOQ_PER_FUNC=2
prep -top mbo_sq_arb_fv
memory_map
opt -fast
wreduce
simplemap
opt_clean
opt -fast

[files]
mbo_pkg.sv $MBO_FORMAL_PKG
$MBO_ROOT/rtl/common/mbo_fifo.sv
$MBO_ROOT/rtl/common/mbo_rr_arb.sv
$MBO_ROOT/rtl/sq_arb/mbo_sq_arb_class.sv
$MBO_ROOT/rtl/sq_arb/mbo_sq_arb_claim.sv
$MBO_ROOT/rtl/sq_arb/mbo_sq_arb_fn.sv
$MBO_ROOT/rtl/sq_arb/mbo_sq_arb.sv
$MBO_ROOT/dv/formal/mbo_sq_arb_fv.sv
