-F rtl/pkg/pkg.f
-F rtl/egress/editor.f
-F rtl/egress/editor_checkers.f
dv/unit/edit/tb_edit.sv
