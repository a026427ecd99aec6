-F rtl/pkg/pkg.f
-F rtl/egress/scheduler.f
-F rtl/egress/scheduler_checkers.f
dv/unit/sched/tb_sched.sv
