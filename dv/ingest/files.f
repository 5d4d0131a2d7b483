-f dv/ingest/rtl.f
dv/common/tb_random.sv
dv/ingest/tb_ingest.sv
