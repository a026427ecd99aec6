[tasks]
bmc
bmc_deep
cover_hold
cover_express
engine
engine_reach

[options]
bmc: mode bmc
bmc: depth 29
bmc_deep: mode bmc
bmc_deep: depth 80
cover_hold: mode cover
cover_hold: depth 80
cover_express: mode cover
cover_express: depth 60
cover_hold: vcd off
cover_express: vcd off
engine: mode bmc
engine: depth 120
engine_reach: mode bmc
engine_reach: depth 120
engine_reach: expect fail

[engines]
bmc: abc bmc3
bmc_deep: abc bmc3
cover_hold: smtbmc bitwuzla
cover_express: smtbmc bitwuzla
engine: abc bmc3
engine_reach: abc bmc3

[script]
bmc: read_slang -D ARN_FORMAL_PROOF arn_pkg.sv arn_sch_pkg.sv arn_fifo.sv arn_sch_credit.sv arn_sch_select.sv arn_sch_hold.sv arn_sch_gate_contract.sv arn_egress_scheduler.sv tb_sch_gate_formal.sv --top tb_sch_gate_formal
bmc_deep: read_slang -D ARN_FORMAL_PROOF -D ARN_FORMAL_SMALL -D ARN_FORMAL_FIXED_LAGS -D ARN_FORMAL_LEN_MAX=64 -D ARN_FORMAL_INTERVAL_MAX=8191 arn_pkg.sv arn_sch_pkg.sv arn_fifo.sv arn_sch_credit.sv arn_sch_select.sv arn_sch_hold.sv arn_sch_gate_contract.sv arn_egress_scheduler.sv tb_sch_gate_formal.sv --top tb_sch_gate_formal
cover_hold: read_slang -D ARN_FORMAL_COVER_HOLD -D ARN_FORMAL_SMALL arn_pkg.sv arn_sch_pkg.sv arn_fifo.sv arn_sch_credit.sv arn_sch_select.sv arn_sch_hold.sv arn_sch_gate_contract.sv arn_egress_scheduler.sv tb_sch_gate_formal.sv --top tb_sch_gate_formal
cover_express: read_slang -D ARN_FORMAL_COVER_EXPRESS -D ARN_FORMAL_SMALL arn_pkg.sv arn_sch_pkg.sv arn_fifo.sv arn_sch_credit.sv arn_sch_select.sv arn_sch_hold.sv arn_sch_gate_contract.sv arn_egress_scheduler.sv tb_sch_gate_formal.sv --top tb_sch_gate_formal
engine: read_slang -D ARN_FORMAL_PROOF arn_pkg.sv arn_sch_pkg.sv arn_sch_gate_pkg.sv arn_ram_1rw_formal.sv arn_sch_commit.sv arn_sch_search.sv arn_sch_gate_cycle.sv arn_sch_gate_entry.sv arn_sch_gate_queue.sv arn_sch_gate_open.sv arn_sch_gate.sv tb_sch_gate_engine_formal.sv --top tb_sch_gate_engine_formal
engine_reach: read_slang -D ARN_FORMAL_PROOF -D ARN_FORMAL_REACH arn_pkg.sv arn_sch_pkg.sv arn_sch_gate_pkg.sv arn_ram_1rw_formal.sv arn_sch_commit.sv arn_sch_search.sv arn_sch_gate_cycle.sv arn_sch_gate_entry.sv arn_sch_gate_queue.sv arn_sch_gate_open.sv arn_sch_gate.sv tb_sch_gate_engine_formal.sv --top tb_sch_gate_engine_formal
bmc: prep -top tb_sch_gate_formal
bmc_deep: prep -top tb_sch_gate_formal
cover_hold: prep -top tb_sch_gate_formal
cover_express: prep -top tb_sch_gate_formal
engine: prep -top tb_sch_gate_engine_formal
engine_reach: prep -top tb_sch_gate_engine_formal
async2sync
bmc bmc_deep engine engine_reach: flatten
bmc bmc_deep engine engine_reach: memory_map
bmc bmc_deep engine engine_reach: opt -full
bmc bmc_deep engine engine_reach: techmap
bmc bmc_deep engine engine_reach: opt -fast
bmc bmc_deep engine engine_reach: setundef -anyseq

[files]
../../../../rtl/pkg/arn_pkg.sv
../../../../rtl/common/arn_fifo.sv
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
