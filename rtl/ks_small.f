-f rtl/common/common.f
-f rtl/front/front.f
-f rtl/seq/seq.f
-f rtl/ingest/ingest.f
-f rtl/mapper/mapper.f
-f rtl/dec/dec.f
-f rtl/wb/wb.f
-f rtl/calib/calib.f
-f rtl/top/top.f
