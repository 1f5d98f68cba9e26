[gold]
read_slang -DSYNTHESIS -f rtl/common/common.f rtl/ingest/ks_ingest_pkg.sv rtl/ingest/ks_slot_alloc.sv --top ks_slot_alloc
prep -top ks_slot_alloc

[gate]
read_slang -DSYNTHESIS -f rtl/common/common.f rtl/ingest/ks_ingest_pkg.sv build/equiv/M020/rtl/ingest/ks_slot_alloc.sv --top ks_slot_alloc
prep -top ks_slot_alloc

[strategy sat]
use sat
depth 5
