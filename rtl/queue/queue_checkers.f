arn_qm_checker.sv
arn_qm_expand_checker.sv
arn_qm_free_list_checker.sv
arn_qm_bind.sv
