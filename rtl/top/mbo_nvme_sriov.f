-F ../common/common.f
-F ../regs/regs.f
-F ../qctx/qctx.f
-F ../sq_arb/sq_arb.f
-F ../sq_fetch/sq_fetch.f
-F ../cmd_parse/cmd_parse.f
-F ../prp_walk/prp_walk.f
-F ../rd_mover/rd_mover.f
-F ../wr_mover/wr_mover.f
-F ../cpl/cpl.f
-F ../intr/intr.f
-F ../host_port/host_port.f
-F ../ctrl/ctrl.f
mbo_nvme.sv
mbo_nvme_sriov.sv
