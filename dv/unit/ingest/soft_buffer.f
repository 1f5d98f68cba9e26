-f rtl/common/common.f
-f rtl/ingest/ingest.f
dv/unit/ingest/tb_soft_buffer.sv
dv/unit/ingest/tb_soft_buffer_small.sv
