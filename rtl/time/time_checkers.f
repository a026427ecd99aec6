arn_time_base_checker.sv
arn_time_bind.sv
