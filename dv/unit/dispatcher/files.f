-f rtl/common/common.f
-f rtl/mapper/mapper.f
dv/unit/dispatcher/dispatcher_bench.sv
dv/unit/dispatcher/tb_dispatcher.sv
