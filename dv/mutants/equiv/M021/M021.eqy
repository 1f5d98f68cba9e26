# The mutant adds a popcount instance whose input and output lie outside their arrays, which
# slang reports as an error unless told otherwise. Both sides are read with the same options.
[gold]
read_slang -DSYNTHESIS -Wno-range-oob -Wno-index-oob -f rtl/common/common.f rtl/ingest/ks_ingest_pkg.sv rtl/ingest/ks_ingest_syndrome.sv --top ks_ingest_syndrome
prep -top ks_ingest_syndrome

[gate]
read_slang -DSYNTHESIS -Wno-range-oob -Wno-index-oob -f rtl/common/common.f rtl/ingest/ks_ingest_pkg.sv build/equiv/M021/rtl/ingest/ks_ingest_syndrome.sv --top ks_ingest_syndrome
prep -top ks_ingest_syndrome

[strategy sat]
use sat
depth 5
