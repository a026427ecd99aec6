arn_sch_pkg.sv
arn_sch_gate_pkg.sv
arn_sch_credit.sv
arn_sch_select.sv
arn_sch_search.sv
arn_sch_commit.sv
arn_sch_gate_cycle.sv
arn_sch_gate_entry.sv
arn_sch_gate_queue.sv
arn_sch_gate_open.sv
arn_sch_gate.sv
arn_sch_hold.sv
arn_egress_scheduler.sv
