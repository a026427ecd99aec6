arn_sch_checker.sv
arn_sch_gate_checker.sv
arn_sch_gate_entry_checker.sv
arn_sch_gate_queue_checker.sv
arn_sch_hold_checker.sv
arn_sch_gate_compliance_checker.sv
arn_sch_bind.sv
