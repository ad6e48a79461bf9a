-f rtl/common/common.f
-f rtl/frontend/frontend.f
-f rtl/codegen/codegen.f
-f rtl/acq/acq.f
-f rtl/dll/dll.f
-f rtl/carrier/carrier.f
-f rtl/symsync/symsync.f
-f rtl/supervisor/supervisor.f
-f rtl/hostif/hostif.f
rtl/apd_top.sv
