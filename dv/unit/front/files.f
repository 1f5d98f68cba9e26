-f rtl/common/common.f
-f rtl/front/front.f
dv/unit/front/tb_host_master.sv
dv/unit/front/tb_front_end.sv
dv/unit/front/tb_front_end_small.sv
