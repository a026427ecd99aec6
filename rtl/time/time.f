arn_time_clock.sv
arn_time_base.sv
