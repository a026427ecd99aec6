+define+ARN_ASAP7
-F rtl/common/asap7/asap7.f
-f dv/unit/ram/tb.f
