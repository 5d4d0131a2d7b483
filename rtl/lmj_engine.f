-f rtl/common/common.f
-f rtl/ingest/ingest.f
-f rtl/dwt/dwt.f
-f rtl/cube/cube.f
-f rtl/lane/lane.f
-f rtl/ctrl/ctrl.f
rtl/top/lmj_engine.sv
