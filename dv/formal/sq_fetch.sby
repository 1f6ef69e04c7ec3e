[tasks]
once prove
once_ids prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 30
reach: vcd off

[engines]
smtbmc bitwuzla

[script]
once_ids: read_slang mbo_pkg.sv mbo_fifo.sv mbo_ram_sp.sv mbo_sq_fetch.sv mbo_sq_fetch_fv_pkg.sv mbo_sq_fetch_fv_inv.sv mbo_sq_fetch_fv.sv --top mbo_sq_fetch_fv -G QUEUE_ID_W=1 -G FUNCS=2 -G RAM_FLOP_BITS=8192
once: read_slang mbo_pkg.sv mbo_fifo.sv mbo_ram_sp.sv mbo_sq_fetch.sv mbo_sq_fetch_fv_pkg.sv mbo_sq_fetch_fv_inv.sv mbo_sq_fetch_fv.sv --top mbo_sq_fetch_fv -G QUEUE_ID_W=1 -G FUNCS=2
reach: read_slang mbo_pkg.sv mbo_fifo.sv mbo_ram_sp.sv mbo_sq_fetch.sv mbo_sq_fetch_fv_pkg.sv mbo_sq_fetch_fv_inv.sv mbo_sq_fetch_fv.sv --top mbo_sq_fetch_fv -G QUEUE_ID_W=1 -G FUNCS=2 -G INVARIANTS=0 -G STALLS=0
prep -top mbo_sq_fetch_fv
memory_map
opt -fast
wreduce
simplemap
opt_clean
opt -fast

[files]
mbo_pkg.sv $MBO_FORMAL_PKG
$MBO_ROOT/rtl/common/mbo_fifo.sv
mbo_ram_sp.sv $MBO_FORMAL_RAM
$MBO_ROOT/rtl/sq_fetch/mbo_sq_fetch.sv
$MBO_ROOT/dv/formal/mbo_sq_fetch_fv_pkg.sv
$MBO_ROOT/dv/formal/mbo_sq_fetch_fv_inv.sv
$MBO_ROOT/dv/formal/mbo_sq_fetch_fv.sv
