arn_bm_checker.sv
arn_bm_stack_checker.sv
arn_bm_reader_checker.sv
arn_bm_release_checker.sv
arn_bm_refcount_checker.sv
arn_bm_owner_checker.sv
arn_bm_bind.sv
