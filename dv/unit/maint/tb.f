-f rtl/common/common.f
-f rtl/maint/maint.f
-f rtl/checkers/common_checkers.f
-f rtl/checkers/maint_checkers.f
+incdir+dv/unit/common
dv/unit/maint/tb_maint.sv
dv/unit/maint/tb.sv
