-f rtl/common/common.f
dv/unit/common/ks_common_lint.sv
