[tasks]
once
reach

[options]
once: mode bmc
reach: mode cover
depth 16

[engines]
once: smtbmc yices
reach: smtbmc yices

[script]
read_slang mbo_pkg.sv mbo_fifo.sv mbo_ram_sp.sv mbo_sq_fetch.sv mbo_sq_fetch_fv.sv --top mbo_sq_fetch_fv -G QUEUE_ID_W=1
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
$MBO_ROOT/rtl/common/mbo_ram_sp.sv
$MBO_ROOT/rtl/sq_fetch/mbo_sq_fetch.sv
$MBO_ROOT/dv/formal/mbo_sq_fetch_fv.sv
