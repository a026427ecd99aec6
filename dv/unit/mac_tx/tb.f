-F rtl/pkg/pkg.f
-F rtl/common/common.f
-F rtl/mac/mac.f
-F rtl/common/common_checkers.f
-F rtl/mac/mac_checkers.f
dv/unit/mac_tx/tb_mac_tx.sv
