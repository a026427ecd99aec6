[tasks]
bmc
bmc_frames
cover_hold
cover_express

[options]
bmc: mode bmc
bmc: depth 29
bmc_frames: mode bmc
bmc_frames: depth 33
cover_hold: mode cover
cover_hold: depth 80
cover_express: mode cover
cover_express: depth 60
cover_hold: vcd off
cover_express: vcd off

[engines]
bmc: abc bmc3
bmc_frames: abc bmc3
cover_hold: smtbmc bitwuzla
cover_express: smtbmc bitwuzla

[script]
bmc: read_slang -D ARN_FORMAL_PROOF arn_pkg.sv arn_sch_pkg.sv arn_fifo.sv arn_sch_credit.sv arn_sch_select.sv arn_sch_hold.sv arn_sch_gate_contract.sv arn_egress_scheduler.sv tb_sch_gate_formal.sv --top tb_sch_gate_formal
bmc_frames: read_slang -D ARN_FORMAL_PROOF -D ARN_FORMAL_SHORT_FRAMES -D ARN_FORMAL_SMALL arn_pkg.sv arn_sch_pkg.sv arn_fifo.sv arn_sch_credit.sv arn_sch_select.sv arn_sch_hold.sv arn_sch_gate_contract.sv arn_egress_scheduler.sv tb_sch_gate_formal.sv --top tb_sch_gate_formal
cover_hold: read_slang -D ARN_FORMAL_COVER_HOLD arn_pkg.sv arn_sch_pkg.sv arn_fifo.sv arn_sch_credit.sv arn_sch_select.sv arn_sch_hold.sv arn_sch_gate_contract.sv arn_egress_scheduler.sv tb_sch_gate_formal.sv --top tb_sch_gate_formal
cover_express: read_slang -D ARN_FORMAL_COVER_EXPRESS arn_pkg.sv arn_sch_pkg.sv arn_fifo.sv arn_sch_credit.sv arn_sch_select.sv arn_sch_hold.sv arn_sch_gate_contract.sv arn_egress_scheduler.sv tb_sch_gate_formal.sv --top tb_sch_gate_formal
prep -top tb_sch_gate_formal
async2sync
bmc: flatten
bmc: memory_map
bmc: opt -full
bmc: techmap
bmc: opt -fast
bmc: setundef -anyseq
bmc_frames: flatten
bmc_frames: memory_map
bmc_frames: opt -full
bmc_frames: techmap
bmc_frames: opt -fast
bmc_frames: setundef -anyseq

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
