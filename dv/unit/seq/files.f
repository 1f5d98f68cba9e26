-f rtl/common/common.f
-f rtl/seq/seq.f
dv/unit/seq/tb_seq.sv
