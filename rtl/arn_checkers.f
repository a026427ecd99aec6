-F common/common_checkers.f
-F mac/mac_checkers.f
-F forward/forward_checkers.f
-F forward/stream_lag_checkers.f
-F frer/frer_checkers.f
-F buffer/buffer_checkers.f
-F queue/queue_checkers.f
-F egress/scheduler_checkers.f
-F egress/editor_checkers.f
-F mgmt/mgmt_checkers.f
-F psfp/psfp_checkers.f
