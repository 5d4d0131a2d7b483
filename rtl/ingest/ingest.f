rtl/ingest/lmj_ingest_pkg.sv
rtl/ingest/lmj_ingest_check.sv
rtl/ingest/lmj_ingest_assembly.sv
rtl/ingest/lmj_ingest_map.sv
rtl/ingest/lmj_ingest_replace.sv
rtl/ingest/lmj_ingest.sv
