arn_edit_pkg.sv
arn_edit_regs.sv
arn_edit_header.sv
arn_edit_align.sv
arn_egress_editor.sv
