[tasks]
bmc
bmc_small
cover_hold
cover_express
engine

[options]
bmc: mode bmc
bmc: depth 27
bmc_small: mode bmc
bmc_small: depth 34
cover_hold: mode cover
cover_hold: depth 80
cover_express: mode cover
cover_express: depth 60
cover_hold: vcd off
cover_express: vcd off
engine: mode bmc
engine: depth 90

[engines]
bmc: abc bmc3
bmc_small: abc bmc3
cover_hold: smtbmc bitwuzla
cover_express: smtbmc bitwuzla
engine: abc bmc3

[script]
bmc: read_slang -D ARN_FORMAL_PROOF arn_pkg.sv arn_sch_pkg.sv arn_fifo.sv arn_flop_array.sv arn_sch_credit.sv arn_sch_select.sv arn_sch_hold.sv arn_sch_gate_contract.sv arn_egress_scheduler.sv tb_sch_gate_formal.sv --top tb_sch_gate_formal
bmc_small: read_slang -D ARN_FORMAL_PROOF -D ARN_FORMAL_SHORT_FRAMES -D ARN_FORMAL_SMALL arn_pkg.sv arn_sch_pkg.sv arn_fifo.sv arn_flop_array.sv arn_sch_credit.sv arn_sch_select.sv arn_sch_hold.sv arn_sch_gate_contract.sv arn_egress_scheduler.sv tb_sch_gate_formal.sv --top tb_sch_gate_formal
cover_hold: read_slang -D ARN_FORMAL_COVER_HOLD -D ARN_FORMAL_SMALL arn_pkg.sv arn_sch_pkg.sv arn_fifo.sv arn_flop_array.sv arn_sch_credit.sv arn_sch_select.sv arn_sch_hold.sv arn_sch_gate_contract.sv arn_egress_scheduler.sv tb_sch_gate_formal.sv --top tb_sch_gate_formal
cover_express: read_slang -D ARN_FORMAL_COVER_EXPRESS -D ARN_FORMAL_SMALL arn_pkg.sv arn_sch_pkg.sv arn_fifo.sv arn_flop_array.sv arn_sch_credit.sv arn_sch_select.sv arn_sch_hold.sv arn_sch_gate_contract.sv arn_egress_scheduler.sv tb_sch_gate_formal.sv --top tb_sch_gate_formal
engine: read_slang -D ARN_FORMAL_PROOF arn_pkg.sv arn_sch_pkg.sv arn_sch_gate_pkg.sv arn_ram_1rw_formal.sv arn_sch_commit.sv arn_sch_search.sv arn_sch_gate_cycle.sv arn_sch_gate_entry.sv arn_sch_gate_queue.sv arn_sch_gate_open.sv arn_sch_gate.sv tb_sch_gate_engine_formal.sv --top tb_sch_gate_engine_formal
bmc: prep -top tb_sch_gate_formal
bmc_small: prep -top tb_sch_gate_formal
cover_hold: prep -top tb_sch_gate_formal
cover_express: prep -top tb_sch_gate_formal
engine: prep -top tb_sch_gate_engine_formal
async2sync
bmc: flatten
bmc_small: flatten
engine: flatten
bmc: memory_map
bmc_small: memory_map
engine: memory_map
bmc: opt -full
bmc_small: opt -full
engine: opt -full
bmc: techmap
bmc_small: techmap
engine: techmap
bmc: opt -fast
bmc_small: opt -fast
engine: opt -fast
bmc: setundef -anyseq
bmc_small: setundef -anyseq
engine: setundef -anyseq

[files]
../../../../rtl/pkg/arn_pkg.sv
../../../../rtl/common/arn_fifo.sv
../../../../rtl/common/arn_flop_array.sv
../../../../rtl/egress/arn_sch_pkg.sv
../../../../rtl/egress/arn_sch_credit.sv
../../../../rtl/egress/arn_sch_select.sv
../../../../rtl/egress/arn_sch_hold.sv
../../../../rtl/egress/arn_egress_scheduler.sv
../../../../rtl/egress/arn_sch_gate_pkg.sv
../../../../rtl/egress/arn_sch_commit.sv
../../../../rtl/egress/arn_sch_search.sv
../../../../rtl/egress/arn_sch_gate_cycle.sv
../../../../rtl/egress/arn_sch_gate_entry.sv
../../../../rtl/egress/arn_sch_gate_queue.sv
../../../../rtl/egress/arn_sch_gate_open.sv
../../../../rtl/egress/arn_sch_gate.sv
arn_ram_1rw_formal.sv
arn_sch_gate_contract.sv
tb_sch_gate_formal.sv
tb_sch_gate_engine_formal.sv
