arn_sch_checker.sv
arn_sch_bind.sv
