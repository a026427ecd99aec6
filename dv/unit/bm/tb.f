rtl/pkg/arn_pkg.sv
-F rtl/common/common.f
-F rtl/buffer/buffer.f
-F rtl/common/common_checkers.f
-F rtl/buffer/buffer_checkers.f
dv/unit/bm/tb_bm_pkg.sv
dv/unit/bm/tb_bm.sv
