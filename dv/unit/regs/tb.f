-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/mem/mem.f
-f rtl/checkers/common_checkers.f
-f rtl/checkers/mem_checkers.f
+incdir+dv/unit/common
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb.sv
