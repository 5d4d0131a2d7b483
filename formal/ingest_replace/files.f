rtl/lmj_pkg.sv
rtl/ingest/lmj_ingest_pkg.sv
rtl/ingest/lmj_ingest_replace.sv
dv/common/tb_random.sv
formal/ingest_replace/lmj_ingest_replace_formal.sv
formal/ingest_replace/tb_ingest_replace_stim.sv
formal/ingest_replace/tb.sv
