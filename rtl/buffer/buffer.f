arn_bm_pkg.sv
arn_bm_free_stack.sv
arn_bm_write.sv
arn_bm_admission.sv
arn_bm_refcount.sv
arn_bm_release.sv
arn_bm_reader.sv
arn_bm_regs.sv
arn_buffer_manager.sv
