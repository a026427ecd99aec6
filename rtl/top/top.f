arn_switch.sv
