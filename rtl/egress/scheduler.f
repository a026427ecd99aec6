arn_sch_pkg.sv
arn_sch_credit.sv
arn_sch_select.sv
arn_egress_scheduler.sv
