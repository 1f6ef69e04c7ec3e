mbo_pkg.sv
mbo_rst_sync.sv
mbo_fifo.sv
mbo_skid.sv
mbo_reg_slice.sv
mbo_ram_sp.sv
mbo_ram_sp_macro.sv
mbo_ram_1r1w.sv
mbo_ram_1r1w_macro.sv
mbo_rr_arb.sv
mbo_err_merge.sv
mbo_fn_count.sv
