-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/ingest/ingest.f
