arn_qm_pkg.sv
arn_qm_free_list.sv
arn_qm_expand.sv
arn_queue_manager.sv
