[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 60

[engines]
bmc: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang arn_pkg.sv arn_sch_pkg.sv arn_fifo.sv arn_sch_credit.sv arn_sch_select.sv arn_sch_hold.sv arn_sch_gate_contract.sv arn_egress_scheduler.sv tb_sch_gate_formal.sv --top tb_sch_gate_formal
prep -top tb_sch_gate_formal
async2sync

[files]
../../../../rtl/pkg/arn_pkg.sv
../../../../rtl/common/arn_fifo.sv
../../../../rtl/egress/arn_sch_pkg.sv
../../../../rtl/egress/arn_sch_credit.sv
../../../../rtl/egress/arn_sch_select.sv
../../../../rtl/egress/arn_sch_hold.sv
../../../../rtl/egress/arn_egress_scheduler.sv
arn_sch_gate_contract.sv
tb_sch_gate_formal.sv
