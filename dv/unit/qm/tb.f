-F rtl/pkg/pkg.f
-F rtl/common/common.f
-F rtl/queue/queue.f
-F rtl/common/common_checkers.f
-F rtl/queue/queue_checkers.f
dv/unit/qm/tb_qm.sv
