arn_edit_checker.sv
arn_edit_header_checker.sv
arn_edit_bind.sv
