+define+TB_REGS_MIN
-f dv/tb/tb_regs.f
