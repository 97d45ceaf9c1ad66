+define+TB_REGS_MAX
-f dv/tb/tb_regs.f
